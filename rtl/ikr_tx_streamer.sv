// Transmit payload streamer.
// It works through the arbiter's payload orders in turn, reading one 64-byte slot a cycle from the
// posted or completion buffer into a four-beat FIFO, or skipping the slots of a dropped TLP in one
// cycle. Beats go to the packer only after the header of their TLP has been taken. The next header
// may be taken together with the final beat of the current TLP, once the first beat of the next
// one waits behind that final beat, so TLPs leave back to back.
module ikr_tx_streamer
  import ikr_pkg::*;
  import ikr_order_pkg::*;
#(
    parameter int unsigned PostedSlots = 128,
    parameter int unsigned CplSlots = 512,
    parameter int unsigned PostedSlotWidth = $clog2(PostedSlots),
    parameter int unsigned CplSlotWidth = $clog2(CplSlots)
) (
    input logic clk,
    input logic rst_n,
    input logic contained,

    // orders from the arbiter
    input  logic        job_valid,
    output logic        job_ready,
    input  ikr_tx_job_t job,

    // payload buffers
    output logic                       posted_read_enable,
    output logic [PostedSlotWidth-1:0] posted_read_slot,
    input  logic [      BeatWidth-1:0] posted_read_data,
    output logic                       cpl_read_enable,
    output logic [   CplSlotWidth-1:0] cpl_read_slot,
    input  logic [      BeatWidth-1:0] cpl_read_data,
    output logic [ SlotBeatsWidth-1:0] posted_slots_freed,
    output logic [ SlotBeatsWidth-1:0] cpl_slots_freed,

    // header handed over
    input  logic                      payload_start,
    input  logic [SlotBeatsWidth-1:0] payload_beats,
    output logic                      header_open,
    output logic                      first_beat_stored,

    // to the flit packer
    output logic      tx_tlp_beat_valid,
    input  logic      tx_tlp_beat_ready,
    output ikr_beat_t tx_tlp_beat
);

  localparam int unsigned JobDepth = 4;
  localparam int unsigned BeatDepth = 4;
  localparam int unsigned BeatCountWidth = $clog2(BeatDepth + 1);

  function automatic logic [PostedSlotWidth-1:0] posted_advance(logic [PostedSlotWidth-1:0] slot,
                                                                logic [SlotBeatsWidth-1:0] beats);
    logic [PostedSlotWidth:0] sum;
    sum = {1'b0, slot} + (PostedSlotWidth + 1)'(beats);
    if (sum >= (PostedSlotWidth + 1)'(PostedSlots)) begin
      sum = sum - (PostedSlotWidth + 1)'(PostedSlots);
    end
    return sum[PostedSlotWidth-1:0];
  endfunction

  function automatic logic [CplSlotWidth-1:0] cpl_advance(logic [CplSlotWidth-1:0] slot,
                                                          logic [SlotBeatsWidth-1:0] beats);
    logic [CplSlotWidth:0] sum;
    sum = {1'b0, slot} + (CplSlotWidth + 1)'(beats);
    if (sum >= (CplSlotWidth + 1)'(CplSlots)) begin
      sum = sum - (CplSlotWidth + 1)'(CplSlots);
    end
    return sum[CplSlotWidth-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Order FIFO
  // ---------------------------------------------------------------------------
  logic head_valid;
  logic head_pop;
  ikr_tx_job_t head;
  logic [$clog2(JobDepth+1)-1:0] job_count;

  ikr_fifo #(
      .item_t(ikr_tx_job_t),
      .Depth (JobDepth)
  ) u_jobs (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(job_valid),
      .push_ready(job_ready),
      .push_item (job),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_item  (head),
      .count     (job_count)
  );

  // ---------------------------------------------------------------------------
  // Slot reads
  // ---------------------------------------------------------------------------
  logic [SlotBeatsWidth-1:0] beat_index;
  logic [PayloadBytesWidth-1:0] byte_offset;
  logic [PayloadBytesWidth-1:0] bytes_left;
  logic [BeatCountWidth-1:0] beat_count;
  logic read_valid;
  ikr_class_e read_source;
  logic [$clog2(BeatBytes):0] read_bytes;
  logic read_first;
  logic read_last;
  logic [31:0] read_word;
  logic space;
  logic issue;
  logic skip;
  logic last_of_job;

  assign space = (beat_count + BeatCountWidth'(read_valid)) < BeatCountWidth'(BeatDepth);
  assign skip = head_valid && head.discard;
  assign issue = head_valid && !head.discard && space;
  assign last_of_job = (beat_index == head.beats - 1'b1);
  assign head_pop = skip || (issue && last_of_job);
  assign bytes_left = head.bytes - byte_offset;

  assign posted_read_enable = issue && (head.source == ClassPosted);
  assign cpl_read_enable = issue && (head.source == ClassCpl);

  assign posted_slots_freed = (skip && (head.source == ClassPosted)) ? head.beats :
      SlotBeatsWidth'(posted_read_enable);
  assign cpl_slots_freed = (skip && (head.source == ClassCpl)) ? head.beats :
      SlotBeatsWidth'(cpl_read_enable);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_read_slot <= '0;
      cpl_read_slot    <= '0;
      beat_index       <= '0;
      byte_offset      <= '0;
      read_valid       <= 1'b0;
      read_source      <= ClassNone;
      read_bytes       <= '0;
      read_first       <= 1'b0;
      read_last        <= 1'b0;
      read_word        <= '0;
    end else begin
      if (skip && (head.source == ClassPosted)) begin
        posted_read_slot <= posted_advance(posted_read_slot, head.beats);
      end else if (posted_read_enable) begin
        posted_read_slot <= posted_advance(posted_read_slot, SlotBeatsWidth'(1));
      end
      if (skip && (head.source == ClassCpl)) begin
        cpl_read_slot <= cpl_advance(cpl_read_slot, head.beats);
      end else if (cpl_read_enable) begin
        cpl_read_slot <= cpl_advance(cpl_read_slot, SlotBeatsWidth'(1));
      end

      if (head_pop) begin
        beat_index  <= '0;
        byte_offset <= '0;
      end else if (issue) begin
        beat_index  <= beat_index + 1'b1;
        byte_offset <= byte_offset + PayloadBytesWidth'(BeatBytes);
      end

      read_valid <= issue;
      read_source <= head.source;
      read_word <= head.data;
      read_bytes <= (bytes_left > PayloadBytesWidth'(BeatBytes)) ? ($clog2(
          BeatBytes
      ) + 1)'(BeatBytes) : ($clog2(
          BeatBytes
      ) + 1)'(bytes_left);
      read_first <= (beat_index == '0);
      read_last <= last_of_job;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat FIFO
  // ---------------------------------------------------------------------------
  ikr_beat_t stored_beat;
  logic beat_push_ready;
  logic out_valid;
  logic out_pop;
  logic discard_beat;
  ikr_beat_t out_beat;
  logic payload_phase;
  logic [SlotBeatsWidth-1:0] beats_remaining;

  always_comb begin
    stored_beat.bytes = read_bytes;
    stored_beat.first = read_first;
    stored_beat.last  = read_last;
    unique case (read_source)
      ClassPosted: stored_beat.data = posted_read_data;
      ClassCpl: stored_beat.data = cpl_read_data;
      default: stored_beat.data = BeatWidth'(read_word);
    endcase
  end

  ikr_fifo #(
      .item_t(ikr_beat_t),
      .Depth (BeatDepth)
  ) u_beats (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(read_valid),
      .push_ready(beat_push_ready),
      .push_item (stored_beat),
      .pop_valid (out_valid),
      .pop_ready (out_pop),
      .pop_item  (out_beat),
      .count     (beat_count)
  );

  // Beats of a TLP dropped before hand-over are read and thrown away
  assign discard_beat = contained && !payload_phase && out_valid;
  assign out_pop = (tx_tlp_beat_valid && tx_tlp_beat_ready) || discard_beat;

  assign tx_tlp_beat_valid = payload_phase && out_valid;
  assign tx_tlp_beat = out_beat;

  // ---------------------------------------------------------------------------
  // Header look-ahead
  // ---------------------------------------------------------------------------
  // The packer takes a header on its own or with the final beat of the TLP before, so the next
  // header is open once that final beat is offered. Its first beat is then the FIFO entry behind
  // the final beat, or the head entry outside a payload phase.
  logic final_beat_offered;
  logic [BeatCountWidth-1:0] beats_ahead;

  assign final_beat_offered = payload_phase && out_valid && (beats_remaining == SlotBeatsWidth'(1));
  assign header_open = !payload_phase || final_beat_offered;
  assign beats_ahead = BeatCountWidth'(payload_phase);
  assign first_beat_stored = header_open && (beat_count > beats_ahead);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_phase   <= 1'b0;
      beats_remaining <= '0;
    end else if (payload_start) begin
      payload_phase   <= (payload_beats != '0);
      beats_remaining <= payload_beats;
    end else if (tx_tlp_beat_valid && tx_tlp_beat_ready) begin
      beats_remaining <= beats_remaining - 1'b1;
      if (beats_remaining == SlotBeatsWidth'(1)) begin
        payload_phase <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  beat_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_tlp_beat_valid && !tx_tlp_beat_ready |=> tx_tlp_beat_valid && $stable(
      tx_tlp_beat
  ));
  beat_fifo_never_full_on_push :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> beat_push_ready);
  job_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) job_count <= 3'(JobDepth));
  start_with_final_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      payload_start && payload_phase |-> final_beat_offered && tx_tlp_beat_ready);
  start_only_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) payload_start |-> header_open);
  idle_head_is_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      !payload_phase && out_valid && !contained |-> out_beat.first);
  beat_follows_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      payload_start && (payload_beats != '0) |=> tx_tlp_beat_valid);
  last_flag_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_tlp_beat_valid |-> tx_tlp_beat.last == (beats_remaining == SlotBeatsWidth'(1)));
  first_flag_matches :
  assert property (@(posedge clk) disable iff (!rst_n) tx_tlp_beat_valid && $past(
      payload_start
  ) |-> tx_tlp_beat.first);
  job_beats_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head.beats != '0);
`endif

endmodule
