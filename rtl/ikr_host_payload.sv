// MWr headers and payload toward the links' posted queues.
// Headers wait in a queue per link. Payload jobs read the beat ring in order and rotate the data
// so that each TLP's payload starts at byte 0; a job starts only once its header has left, so a
// link never sees payload ahead of its header. A link's port reset discards every TLP whose header
// was offered before the reset, and the write then ends with SLVERR.
module ikr_host_payload
  import ikr_pkg::*;
  import ikr_host_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [LinkTargetCount-1:0] port_contained,
    input logic [LinkTargetCount-1:0] port_in_reset,

    // From the write splitter
    input  logic          [LinkTargetCount-1:0] header_valid,
    output logic          [LinkTargetCount-1:0] header_ready,
    input  ikr_tlp_hdr_t                        header,
    input  logic                                job_valid,
    output logic                                job_ready,
    input  ikr_host_job_t                       job,

    // Beat ring
    input  logic                        ring_write_enable,
    input  logic [  RingIndexWidth-1:0] ring_write_address,
    input  logic [       BeatWidth-1:0] ring_write_data,
    output logic [RingPointerWidth-1:0] ring_free_pointer,

    // Posted queues
    output logic         [LinkTargetCount-1:0] host_p_hdr_valid,
    input  logic         [LinkTargetCount-1:0] host_p_hdr_ready,
    output ikr_tlp_hdr_t [LinkTargetCount-1:0] host_p_hdr,
    output logic         [LinkTargetCount-1:0] host_p_beat_valid,
    input  logic         [LinkTargetCount-1:0] host_p_beat_ready,
    output ikr_beat_t    [LinkTargetCount-1:0] host_p_beat,

    // Finished posted writes
    output logic        [LinkTargetCount-1:0] posted_b_valid,
    input  logic        [LinkTargetCount-1:0] posted_b_ready,
    output ikr_host_b_t                       posted_b
);

  localparam int unsigned HeaderDepth = 4;
  localparam int unsigned OutcomeDepth = 8;
  localparam int unsigned JobDepth = 8;
  localparam int unsigned OutputDepth = 4;
  localparam int unsigned GenerationWidth = 4;
  localparam int unsigned DwordCount = BeatDwords;
  localparam int unsigned BytesWidth = $clog2(BeatBytes) + 1;
  localparam int unsigned RemainWidth = LengthWidth + 2;
  localparam int unsigned OutputCountWidth = $clog2(OutputDepth + 1) + 1;

  typedef struct packed {
    logic dropped;
    logic [GenerationWidth-1:0] generation;
  } outcome_t;

  typedef struct packed {
    ikr_beat_t beat;
    logic has_beat;
    logic [TargetWidth-1:0] target;
    logic dropped;
    logic [GenerationWidth-1:0] generation;
    logic write_done;
    logic [AxiIdWidth-1:0] id;
    logic [TicketWidth-1:0] ticket;
  } output_t;

  logic [LinkTargetCount-1:0][GenerationWidth-1:0] generation;
  logic [LinkTargetCount-1:0] in_reset_previous;

  // Generation advances as a link leaves reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generation <= '0;
      in_reset_previous <= '0;
    end else begin
      in_reset_previous <= port_in_reset;
      for (int link = 0; link < LinkTargetCount; link++) begin
        if (in_reset_previous[link] && !port_in_reset[link]) begin
          generation[link] <= generation[link] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Headers
  // ---------------------------------------------------------------------------
  logic [LinkTargetCount-1:0] outcome_push_ready;
  logic [LinkTargetCount-1:0] outcome_valid;
  logic [LinkTargetCount-1:0] outcome_pop;
  outcome_t [LinkTargetCount-1:0] outcome;

  for (genvar link = 0; link < LinkTargetCount; link++) begin : g_header
    logic queued_valid;
    logic queued_pop;
    ikr_tlp_hdr_t queued;
    logic [$clog2(HeaderDepth+1)-1:0] header_count_unused;
    logic [$clog2(OutcomeDepth+1)-1:0] outcome_count_unused;

    ikr_fifo #(
        .item_t(ikr_tlp_hdr_t),
        .Depth (HeaderDepth)
    ) u_header_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (1'b0),
        .push_valid(header_valid[link]),
        .push_ready(header_ready[link]),
        .push_item (header),
        .pop_valid (queued_valid),
        .pop_ready (queued_pop),
        .pop_item  (queued),
        .count     (header_count_unused)
    );

    // Headers offered to a link in reset are dropped
    assign host_p_hdr_valid[link] = queued_valid && outcome_push_ready[link]
        && !port_in_reset[link];
    assign host_p_hdr[link] = queued;
    assign queued_pop = queued_valid && outcome_push_ready[link]
        && (port_in_reset[link] || host_p_hdr_ready[link]);

    ikr_fifo #(
        .item_t(outcome_t),
        .Depth (OutcomeDepth)
    ) u_outcome_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (1'b0),
        .push_valid(queued_pop),
        .push_ready(outcome_push_ready[link]),
        .push_item ('{dropped: port_in_reset[link], generation: generation[link]}),
        .pop_valid (outcome_valid[link]),
        .pop_ready (outcome_pop[link]),
        .pop_item  (outcome[link]),
        .count     (outcome_count_unused)
    );
  end

  // ---------------------------------------------------------------------------
  // Payload jobs
  // ---------------------------------------------------------------------------
  logic queued_job_valid;
  logic queued_job_pop;
  ikr_host_job_t queued_job;
  logic [$clog2(JobDepth+1)-1:0] job_count_unused;

  ikr_fifo #(
      .item_t(ikr_host_job_t),
      .Depth (JobDepth)
  ) u_job_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(job_valid),
      .push_ready(job_ready),
      .push_item (job),
      .pop_valid (queued_job_valid),
      .pop_ready (queued_job_pop),
      .pop_item  (queued_job),
      .count     (job_count_unused)
  );

  logic current_valid;
  ikr_host_job_t current;
  outcome_t current_outcome;
  logic [3:0] current_step;
  logic [3:0] current_steps;
  logic [3:0] current_out_beats;
  logic step;
  logic last_step;
  logic load;
  logic job_loadable;
  logic [$clog2(OutputDepth+1)-1:0] output_count;
  logic stage_valid;
  logic stage_read;
  logic stage_output;
  output_t stage_item;
  logic [DwordIndexWidth-1:0] stage_offset;

  assign job_loadable = queued_job_valid && (queued_job.marker || outcome_valid[queued_job.target]);
  assign step = current_valid
      && (OutputCountWidth'(output_count) + 1'b1 + OutputCountWidth'(stage_valid)
      <= OutputCountWidth'(OutputDepth));
  assign last_step = current_step == current_steps - 1'b1;
  assign load = job_loadable && (!current_valid || (step && last_step));
  assign queued_job_pop = load;

  always_comb begin
    outcome_pop = '0;
    if (load && !queued_job.marker) begin
      outcome_pop[queued_job.target] = 1'b1;
    end
  end

  // Steps of a job: one per ring read, plus one to prime the rotation
  always_comb begin
    current_out_beats = 4'((current.length + LengthWidth'(DwordCount - 1)) >> DwordIndexWidth);
    if (current.marker) begin
      current_steps = 4'd1;
    end else if (current.dword_offset == '0) begin
      current_steps = current.ring_beats;
    end else begin
      current_steps = current_out_beats + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid <= 1'b0;
      current_step <= '0;
      ring_free_pointer <= '0;
    end else begin
      if (load) begin
        current_valid <= 1'b1;
        current_step  <= '0;
      end else if (step && last_step) begin
        current_valid <= 1'b0;
      end else if (step) begin
        current_step <= current_step + 1'b1;
      end
      if (step && last_step) begin
        ring_free_pointer <= current.free_before;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      current <= queued_job;
      current_outcome <= queued_job.marker ? '0 : outcome[queued_job.target];
    end
  end

  // Ring read
  logic ring_read;
  logic [RingIndexWidth-1:0] ring_read_address;
  logic [BeatWidth-1:0] ring_read_data;
  output_t step_item;
  logic step_output;

  always_comb begin
    logic [LengthWidth-1:0] out_index;
    logic [RemainWidth-1:0] remaining;
    ring_read = step && !current.marker && current_step < current.ring_beats;
    ring_read_address = RingIndexWidth'(current.ring_start + current_step);
    step_output = !current.marker && (current.dword_offset == '0 || current_step != '0);
    out_index = LengthWidth'(current_step) - LengthWidth'(current.dword_offset != '0);
    remaining = {current.length, 2'b00} - RemainWidth'({out_index, 6'b0});

    step_item = '0;
    step_item.has_beat = step_output;
    step_item.target = current.target;
    step_item.dropped = current_outcome.dropped;
    step_item.generation = current_outcome.generation;
    step_item.write_done = current.write_done && last_step;
    step_item.id = current.id;
    step_item.ticket = current.ticket;
    step_item.beat.bytes = (remaining >= RemainWidth'(BeatBytes)) ? BytesWidth'(BeatBytes)
        : BytesWidth'(remaining);
    step_item.beat.first = out_index == '0;
    step_item.beat.last = last_step;
  end

  ikr_ram_1r1w #(
      .Width(BeatWidth),
      .Depth(RingDepth)
  ) u_ring (
      .clk          (clk),
      .write_enable (ring_write_enable),
      .write_address(ring_write_address),
      .write_data   (ring_write_data),
      .read_enable  (ring_read),
      .read_address (ring_read_address),
      .read_data    (ring_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= step;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      stage_item   <= step_item;
      stage_read   <= ring_read;
      stage_output <= step_output;
      stage_offset <= current.dword_offset;
    end
  end

  // Rotation to byte 0
  logic [BeatWidth-1:0] previous_data;
  output_t rotated;

  always_ff @(posedge clk) begin
    if (stage_valid && stage_read) begin
      previous_data <= ring_read_data;
    end
  end

  always_comb begin
    logic [BeatWidth-1:0] low_part;
    logic [BeatWidth-1:0] high_part;
    low_part = previous_data >> (32 * stage_offset);
    high_part = stage_read ? ring_read_data << (BeatWidth - 32 * stage_offset) : '0;
    rotated = stage_item;
    rotated.beat.data = (stage_offset == '0) ? ring_read_data : (low_part | high_part);
  end

  // ---------------------------------------------------------------------------
  // Output toward the ports
  // ---------------------------------------------------------------------------
  logic head_valid;
  logic head_pop;
  output_t head;
  logic head_discard;
  logic head_error;
  logic [LinkTargetCount-1:0] error_sticky;
  logic output_push_ready_unused;

  ikr_fifo #(
      .item_t(output_t),
      .Depth (OutputDepth)
  ) u_output_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(stage_valid && (stage_output || stage_item.write_done)),
      .push_ready(output_push_ready_unused),
      .push_item (rotated),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_item  (head),
      .count     (output_count)
  );

  assign head_discard = head.dropped || head.generation != generation[head.target]
      || port_in_reset[head.target];
  assign head_error = head.has_beat && (head_discard || port_contained[head.target]);

  always_comb begin
    logic delivered;
    delivered = !head.has_beat || head_discard || host_p_beat_ready[head.target];
    head_pop  = head_valid && delivered && (!head.write_done || posted_b_ready[head.target]);
    for (int link = 0; link < LinkTargetCount; link++) begin
      host_p_beat_valid[link] = head_valid && head.has_beat && !head_discard
          && head.target == TargetWidth'(link) && (!head.write_done || posted_b_ready[link]);
      host_p_beat[link] = head.beat;
      posted_b_valid[link] = head_pop && head.write_done && head.target == TargetWidth'(link);
    end
    posted_b.id = head.id;
    posted_b.ticket = head.ticket;
    posted_b.resp = (error_sticky[head.target] || head_error) ? AxiRespSlverr : AxiRespOkay;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_sticky <= '0;
    end else if (head_pop) begin
      if (head.write_done) begin
        error_sticky[head.target] <= 1'b0;
      end else if (head_error) begin
        error_sticky[head.target] <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar link = 0; link < LinkTargetCount; link++) begin : g_check
    beat_stable :
    assert property (@(posedge clk) disable iff (!rst_n || port_in_reset[link])
        host_p_beat_valid[link] && !host_p_beat_ready[link]
        |=> host_p_beat_valid[link] && $stable(
        host_p_beat[link]
    ));
    header_stable :
    assert property (@(posedge clk) disable iff (!rst_n || port_in_reset[link])
        host_p_hdr_valid[link] && !host_p_hdr_ready[link]
        |=> host_p_hdr_valid[link] && $stable(
        host_p_hdr[link]
    ));
  end
  output_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      OutputCountWidth'(output_count) + OutputCountWidth'(stage_valid)
      <= OutputCountWidth'(OutputDepth));
  steps_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      current_valid |-> current_steps != '0 && current_steps <= 4'd9);
`endif

endmodule
