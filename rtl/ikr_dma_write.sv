// Inbound posted writes on the DMA master.
// Each MWr from the receive posted queue becomes one AW and its W beats on write ID 0, strictly in
// arrival order. W beats are formatted ahead of their AW, and the AW goes out no earlier than its
// first beat's formatting. The receive queue offers a header only with its payload stored and
// sends a payload without a gap once its first beat is out, so W then follows at one beat a cycle.
// A write into the MSI window, or any write without RO in write-fence mode, waits until every
// earlier write has its B. B responses are counted in total and per requester bucket.
module ikr_dma_write
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic [AddrWidth-1:0] msi_base,
    input logic [AddrWidth-1:0] msi_limit,
    input logic write_fence,

    // from the receive posted queue
    input  logic         dma_p_hdr_valid,
    output logic         dma_p_hdr_ready,
    // Kind, IDs, tag and completion fields of a posted write are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ikr_tlp_hdr_t dma_p_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         dma_p_beat_valid,
    output logic         dma_p_beat_ready,
    input  ikr_beat_t    dma_p_beat,

    // AXI write channels
    output logic        aw_valid,
    input  logic        aw_ready,
    output ikr_axi_ax_t aw,
    output logic        w_valid,
    input  logic        w_ready,
    output ikr_axi_w_t  w,
    input  logic        b_valid,
    output logic        b_ready,
    // A posted write has no completion, so BRESP is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  ikr_axi_b_t  b,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [StampWidth-1:0] b_count_total,
    output logic [BucketCount-1:0][StampWidth-1:0] b_count_bucket,
    output logic idle
);

  localparam int unsigned DwordsPerBeat = BeatBytes / 4;
  localparam int unsigned ShiftWidth = $clog2(DwordsPerBeat);
  localparam int unsigned BurstBeatsWidth = 4;  // at most 9 beats
  localparam int unsigned InFlightWidth = $clog2(Cfg.dma_writes + 1);
  localparam int unsigned JobDepth = 4;
  localparam int unsigned BufferBeats = 2;
  localparam int unsigned BufferCountWidth = $clog2(BufferBeats + 1);
  localparam int unsigned BurstCountWidth = $clog2(JobDepth + 1);
  localparam logic [AxiIdWidth-1:0] WriteId = '0;
  localparam logic [3:0] CacheNonBufferable = 4'b0010;
  localparam logic [2:0] DmaProt = 3'b010;  // unprivileged, non-secure, data

  typedef struct packed {
    logic [LengthWidth-1:0]     length;
    logic [ShiftWidth-1:0]      shift;        // DW position of the payload in the first beat
    logic [BurstBeatsWidth-1:0] burst_beats;
    logic [3:0]                 first_be;
    logic [3:0]                 last_be;
  } write_job_t;

  typedef struct packed {
    ikr_axi_ax_t            aw;
    write_job_t             job;
    logic [BucketWidth-1:0] bucket;
  } write_entry_t;

  typedef struct packed {
    ikr_axi_ax_t            aw;
    logic [BucketWidth-1:0] bucket;
  } aw_entry_t;

  // Ready outputs stay low in reset
  logic active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else begin
      active <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Header stage
  // ---------------------------------------------------------------------------
  logic header_valid;
  write_entry_t header_entry;
  logic header_fence;
  write_entry_t incoming;
  logic incoming_fence;
  logic [LengthWidth+1:0] burst_end;
  logic header_move;
  logic entry_push_ready;
  logic job_push_ready;
  logic [InFlightWidth-1:0] in_flight;

  assign burst_end = (LengthWidth + 2)'(dma_p_hdr.address[5:0])
      + (LengthWidth + 2)'({dma_p_hdr.length, 2'b00}) - 1'b1;

  always_comb begin
    incoming = '0;
    incoming.aw.id = WriteId;
    incoming.aw.addr = {dma_p_hdr.address[AddrWidth-1:2], 2'b00};
    incoming.aw.len = AxiLenWidth'(burst_end >> 6);
    incoming.aw.size = 3'($clog2(BeatBytes));
    incoming.aw.burst = AxiBurstIncr;
    incoming.aw.cache = CacheNonBufferable;
    incoming.aw.prot = DmaProt;
    incoming.job.length = dma_p_hdr.length;
    incoming.job.shift = dma_p_hdr.address[2+:ShiftWidth];
    incoming.job.burst_beats = BurstBeatsWidth'(burst_end >> 6) + 1'b1;
    incoming.job.first_be = dma_p_hdr.first_be;
    incoming.job.last_be = dma_p_hdr.last_be;
    incoming.bucket = dma_p_hdr.requester_id[BucketWidth-1:0];
  end

  // MSI and write fences
  assign incoming_fence = ((dma_p_hdr.address >= msi_base) && (dma_p_hdr.address <= msi_limit))
      || (write_fence && !dma_p_hdr.ro);

  assign header_move = header_valid && entry_push_ready && job_push_ready
      && (in_flight < InFlightWidth'(Cfg.dma_writes)) && (!header_fence || (in_flight == '0));
  assign dma_p_hdr_ready = active && (!header_valid || header_move);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_valid <= 1'b0;
      header_entry <= '0;
      header_fence <= 1'b0;
    end else if (dma_p_hdr_valid && dma_p_hdr_ready) begin
      header_valid <= 1'b1;
      header_entry <= incoming;
      header_fence <= incoming_fence;
    end else if (header_move) begin
      header_valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // AW issue, once the first beat of its burst waits in the W buffer
  // ---------------------------------------------------------------------------
  aw_entry_t aw_entry;
  logic entry_valid;
  logic aw_handshake;
  logic bucket_push_ready;
  logic [1:0] entry_count;
  logic [BurstCountWidth-1:0] bursts_started;  // first beat formatted, AW not yet out
  logic [BurstCountWidth-1:0] bursts_issued;  // AW out, W beats left
  logic burst_start;
  logic burst_sent;

  ikr_fifo #(
      .item_t(aw_entry_t),
      .Depth (2)
  ) u_aw (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(header_move),
      .push_ready(entry_push_ready),
      .push_item ('{aw: header_entry.aw, bucket: header_entry.bucket}),
      .pop_valid (entry_valid),
      .pop_ready (aw_handshake),
      .pop_item  (aw_entry),
      .count     (entry_count)
  );

  // The AW may go with its first beat's formatting, which reaches the buffer head in the next cycle
  assign aw_valid = entry_valid && ((bursts_started != '0) || burst_start);
  assign aw = aw_entry.aw;
  assign aw_handshake = aw_valid && aw_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_started <= '0;
      bursts_issued  <= '0;
    end else begin
      bursts_started <= bursts_started + BurstCountWidth'(burst_start)
          - BurstCountWidth'(aw_handshake);
      bursts_issued <= bursts_issued + BurstCountWidth'(aw_handshake)
          - BurstCountWidth'(burst_sent);
    end
  end

  // ---------------------------------------------------------------------------
  // W beats, rotated to the byte lanes of the address, into the buffer
  // ---------------------------------------------------------------------------
  logic job_valid;
  write_job_t job;
  logic job_pop;
  logic [BurstBeatsWidth-1:0] w_index;
  logic [BurstBeatsWidth-1:0] payload_beats;
  logic need_payload;
  logic w_step;
  logic [BeatWidth-1:0] previous;
  logic [BeatWidth-1:0] current;
  logic [BeatWidth-1:0] window;
  logic [BeatBytes-1:0] strobe;
  logic [$clog2(JobDepth+1)-1:0] job_count;
  ikr_axi_w_t formatted;
  logic buffer_push_ready;
  logic buffer_valid;
  ikr_axi_w_t buffer_head;
  logic [BufferCountWidth-1:0] buffer_count_unused;

  ikr_fifo #(
      .item_t(write_job_t),
      .Depth (JobDepth)
  ) u_jobs (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(header_move),
      .push_ready(job_push_ready),
      .push_item (header_entry.job),
      .pop_valid (job_valid),
      .pop_ready (job_pop),
      .pop_item  (job),
      .count     (job_count)
  );

  assign payload_beats = BurstBeatsWidth'(({1'b0, job.length} + 11'd15) >> 4);
  assign need_payload = (w_index < payload_beats);
  assign w_step = job_valid && buffer_push_ready && (!need_payload || dma_p_beat_valid);
  assign dma_p_beat_ready = job_valid && buffer_push_ready && need_payload;
  assign job_pop = w_step && (w_index == job.burst_beats - 1'b1);
  assign burst_start = w_step && (w_index == '0);
  assign current = need_payload ? dma_p_beat.data : '0;
  assign window = BeatWidth'({current, previous} >> (32 * (DwordsPerBeat - int'(job.shift))));

  // Strobes from the byte enables, one DW at a time
  always_comb begin
    for (int unsigned dword = 0; dword < DwordsPerBeat; dword++) begin
      logic signed [LengthWidth+2:0] index;
      index = (LengthWidth + 3)'(DwordsPerBeat * w_index) + (LengthWidth + 3)'(dword)
          - (LengthWidth + 3)'(job.shift);
      if (index < 0 || index >= (LengthWidth + 3)'(job.length)) begin
        strobe[4*dword+:4] = '0;
      end else if (index == 0) begin
        strobe[4*dword+:4] = job.first_be;
      end else if (index == (LengthWidth + 3)'(job.length) - 1) begin
        strobe[4*dword+:4] = job.last_be;
      end else begin
        strobe[4*dword+:4] = 4'hF;
      end
    end
  end

  assign formatted.data = (job.shift == '0) ? current : window;
  assign formatted.strb = strobe;
  assign formatted.last = job_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_index  <= '0;
      previous <= '0;
    end else if (w_step) begin
      w_index  <= job_pop ? '0 : w_index + 1'b1;
      previous <= current;
    end
  end

  ikr_fifo #(
      .item_t(ikr_axi_w_t),
      .Depth (BufferBeats)
  ) u_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(w_step),
      .push_ready(buffer_push_ready),
      .push_item (formatted),
      .pop_valid (buffer_valid),
      .pop_ready (w_ready && w_valid),
      .pop_item  (buffer_head),
      .count     (buffer_count_unused)
  );

  // W follows its AW, never goes ahead of it
  assign w_valid = buffer_valid && (bursts_issued != '0);
  assign w = buffer_head;
  assign burst_sent = w_valid && w_ready && buffer_head.last;

  // ---------------------------------------------------------------------------
  // B responses
  // ---------------------------------------------------------------------------
  logic [BucketWidth-1:0] b_bucket;
  logic b_bucket_valid;
  logic b_handshake;
  logic [$clog2(Cfg.dma_writes+1)-1:0] bucket_count;

  ikr_fifo #(
      .item_t(logic [BucketWidth-1:0]),
      .Depth (Cfg.dma_writes)
  ) u_buckets (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(aw_handshake),
      .push_ready(bucket_push_ready),
      .push_item (aw_entry.bucket),
      .pop_valid (b_bucket_valid),
      .pop_ready (b_handshake),
      .pop_item  (b_bucket),
      .count     (bucket_count)
  );

  assign b_ready = active;
  assign b_handshake = b_valid && b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight      <= '0;
      b_count_total  <= '0;
      b_count_bucket <= '0;
    end else begin
      in_flight <= in_flight + InFlightWidth'(header_move) - InFlightWidth'(b_handshake);
      if (b_handshake) begin
        b_count_total <= b_count_total + 1'b1;
        b_count_bucket[b_bucket] <= b_count_bucket[b_bucket] + 1'b1;
      end
    end
  end

  assign idle = !header_valid && (in_flight == '0) && !job_valid && !buffer_valid;

`ifndef SYNTHESIS
  aw_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid && !aw_ready |=> aw_valid && $stable(
      aw
  ));
  w_holds :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready |=> w_valid && $stable(
      w
  ));
  b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> b_bucket_valid);
  b_on_write_id :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> b.id == WriteId);
  in_flight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= InFlightWidth'(Cfg.dma_writes));
  fence_respected :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_move && header_fence |-> in_flight == '0);
  buckets_track_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      InFlightWidth'(bucket_count) + InFlightWidth'(entry_count) == in_flight);
  bucket_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_handshake |-> bucket_push_ready);
  burst_within_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_p_hdr_valid && dma_p_hdr_ready
      |-> ({1'b0, dma_p_hdr.address[11:0]} + 13'({dma_p_hdr.length, 2'b00})) <= 13'd4096);
  payload_flags_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_p_beat_valid && dma_p_beat_ready
      |-> dma_p_beat.last == (w_index == payload_beats - 1'b1)
      && dma_p_beat.first == (w_index == '0)
      && (dma_p_beat.last || dma_p_beat.bytes == 7'(BeatBytes)));
  job_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) job_count <= 3'(JobDepth));
  b_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> b_ready);
  // What the receive queue promises: a started payload continues without a gap
  payload_without_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && need_payload && w_index != '0 |-> dma_p_beat_valid);
  w_follows_aw :
  assert property (@(posedge clk) disable iff (!rst_n) bursts_issued != '0 |-> w_valid);
  bursts_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(bursts_started) + 32'(bursts_issued) <= JobDepth + BufferBeats);
`endif

endmodule
