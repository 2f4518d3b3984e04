// Return side of the completion buffer. Finished requests are fetched in grant order, wait for
// the B counts their stamps name, and stream out of the chunk banks one beat a cycle, shifted
// back from their address offset so that each read arrives packed from its first DW.
module ikr_cpl_return
  import ikr_pkg::*;
  import ikr_tag_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic contained,

    // grants, in order
    input logic                          grant_valid,
    input logic          [SlotWidth-1:0] grant_slot,
    input return_entry_t                 grant_entry,

    // finished requests from the writer
    input logic                         finish_valid,
    input logic         [SlotWidth-1:0] finish_slot,
    input done_record_t                 finish_record,

    // fetch position for the timeout walker
    output logic                 fetch,
    output logic [SlotWidth-1:0] fetch_slot,
    output logic [  SlotWidth:0] pending,

    // ordering counts from the master bridge
    input logic [ StampWidth-1:0]                 b_count_total,
    input logic [BucketCount-1:0][StampWidth-1:0] b_count_bucket,

    // chunk banks
    output logic [                1:0]                 bank_read_enable,
    output logic [                1:0][ChunkWidth-2:0] bank_read_address,
    input  logic [                1:0][ BeatWidth-1:0] bank_read_data,
    output logic                                       chunks_free_valid,
    output logic [ChunkCountWidth-1:0]                 chunks_free,

    // host bridge
    output logic             host_return_valid,
    input  logic             host_return_ready,
    output ikr_host_return_t host_return,

    output logic                release_valid,
    output logic [TagWidth-1:0] release_tag,
    output logic                release_quarantine,

    output logic idle
);

  localparam int unsigned SlotCount = Cfg.tag_count;
  localparam int unsigned SlotIndexWidth = $clog2(SlotCount);
  localparam int unsigned FetchDepth = 4;
  localparam int unsigned OutputDepth = 4;
  localparam int unsigned BeatIndexWidth = 4;

  typedef struct packed {
    return_entry_t entry;
    done_record_t  record;
    logic          flushed;
  } fetched_t;

  typedef struct packed {
    ikr_host_return_t ret;
    logic             release_tag;
    logic             quarantine;
  } output_t;

  // ---------------------------------------------------------------------------
  // Grant-order ring, records and done flags
  // ---------------------------------------------------------------------------
  logic          [           SlotWidth-1:0] fetch_pointer;
  logic          [           SlotCount-1:0] done;
  return_entry_t                            ring_entry;
  done_record_t                             ring_record;
  logic                                     fetch_returning;
  logic                                     fetch_flushed;
  logic                                     fetched_push_ready;
  logic          [$clog2(FetchDepth+1)-1:0] fetched_count;

  // Slots count over the whole tag space, and a ring of fewer tags takes their low bits
  logic          [      SlotIndexWidth-1:0] grant_index;
  logic          [      SlotIndexWidth-1:0] finish_index;
  logic          [      SlotIndexWidth-1:0] fetch_index;

  assign grant_index  = grant_slot[SlotIndexWidth-1:0];
  assign finish_index = finish_slot[SlotIndexWidth-1:0];
  assign fetch_index  = fetch_pointer[SlotIndexWidth-1:0];

  if (SlotIndexWidth < SlotWidth) begin : g_short_ring
    logic unused_slot_bits;
    assign unused_slot_bits = ^{grant_slot[SlotWidth-1:SlotIndexWidth],
        finish_slot[SlotWidth-1:SlotIndexWidth]};
  end

  ikr_ram_1r1w #(
      .Width($bits(return_entry_t)),
      .Depth(SlotCount)
  ) u_ring (
      .clk          (clk),
      .write_enable (grant_valid),
      .write_address(grant_index),
      .write_data   (grant_entry),
      .read_enable  (fetch),
      .read_address (fetch_index),
      .read_data    (ring_entry)
  );

  ikr_ram_1r1w #(
      .Width($bits(done_record_t)),
      .Depth(SlotCount)
  ) u_records (
      .clk          (clk),
      .write_enable (finish_valid),
      .write_address(finish_index),
      .write_data   (finish_record),
      .read_enable  (fetch),
      .read_address (fetch_index),
      .read_data    (ring_record)
  );

  // Fetch only when the fetched queue has room for everything already in flight
  assign fetch = (pending != '0) && (done[fetch_index] || contained)
      && (32'(fetched_count) + 32'(fetch_returning) < FetchDepth);
  assign fetch_slot = fetch_pointer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pointer <= '0;
      pending <= '0;
      done <= '0;
      fetch_returning <= 1'b0;
      fetch_flushed <= 1'b0;
    end else begin
      fetch_returning <= fetch;
      fetch_flushed   <= !done[fetch_index];
      if (fetch) begin
        fetch_pointer <= fetch_pointer + 1'b1;
      end
      pending <= pending + (SlotWidth + 1)'(grant_valid) - (SlotWidth + 1)'(fetch);
      if (grant_valid) begin
        done[grant_index] <= 1'b0;
      end
      if (finish_valid) begin
        done[finish_index] <= 1'b1;
      end
      if (fetch) begin
        done[fetch_index] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fetched requests
  // ---------------------------------------------------------------------------
  fetched_t fetched_in;
  logic     fetched_valid;
  logic     fetched_pop;
  fetched_t fetched;

  assign fetched_in = '{entry: ring_entry, record: ring_record, flushed: fetch_flushed};

  ikr_fifo #(
      .item_t(fetched_t),
      .Depth (FetchDepth)
  ) u_fetched (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(fetch_returning),
      .push_ready(fetched_push_ready),
      .push_item (fetched_in),
      .pop_valid (fetched_valid),
      .pop_ready (fetched_pop),
      .pop_item  (fetched),
      .count     (fetched_count)
  );

  // ---------------------------------------------------------------------------
  // Release order
  // ---------------------------------------------------------------------------
  logic [StampWidth-1:0] total_margin;
  logic [StampWidth-1:0] bucket_margin;
  logic                  order_met;

  assign total_margin = b_count_total - fetched.record.stamp.total;
  assign bucket_margin = b_count_bucket[fetched.record.stamp.bucket]
      - fetched.record.stamp.bucket_count;

  always_comb begin
    unique case (fetched.record.order)
      OrderTotal: order_met = !total_margin[StampWidth-1];
      OrderBucket: order_met = !bucket_margin[StampWidth-1];
      default: order_met = 1'b1;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Beat stream
  // ---------------------------------------------------------------------------
  logic                             emit_pending;
  logic                             error_latched;
  logic [       BeatIndexWidth-1:0] step;
  logic [       BeatIndexWidth-1:0] beats;
  logic [       BeatIndexWidth-1:0] last_step;
  logic                             request_error;
  logic                             current_error;
  logic                             shifted;
  logic                             start_ok;
  logic                             issue;
  logic                             read_real;
  logic                             emit;
  logic [       BeatIndexWidth-1:0] beat_index;
  logic [           ChunkWidth-1:0] read_chunk;
  logic [$clog2(OutputDepth+1)-1:0] output_count;
  logic                             output_push_ready;

  assign request_error = fetched.record.error || fetched.flushed || contained;
  assign beats = (fetched.entry.length == '0) ? BeatIndexWidth'(1)
      : BeatIndexWidth'((fetched.entry.length + LengthWidth'(15)) >> 4);
  assign shifted = (fetched.entry.offset != '0) && !current_error;
  assign last_step = shifted ? beats : beats - 1'b1;
  assign start_ok = (step != '0) || request_error || order_met;
  assign issue = fetched_valid && start_ok && (32'(output_count) + 32'(emit_pending) < OutputDepth);
  assign read_real = !current_error && (32'(step) < 32'(fetched.entry.chunks));
  assign emit = !shifted || (step != '0);
  assign beat_index = shifted ? step - 1'b1 : step;
  assign read_chunk = fetched.entry.chunk_base + ChunkWidth'(step);
  assign fetched_pop = issue && (step == last_step);

  // The error decision is taken at the first step and kept, so that a request whose beats
  // have started finishes as it began when containment arrives.
  always_comb begin
    current_error = request_error;
    if (step != '0) begin
      current_error = error_latched;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= '0;
      error_latched <= 1'b0;
    end else if (issue) begin
      if (step == '0) begin
        error_latched <= request_error;
      end
      step <= fetched_pop ? '0 : step + 1'b1;
    end
  end

  always_comb begin
    bank_read_enable = '0;
    bank_read_address = '0;
    bank_read_enable[read_chunk[0]] = issue && read_real;
    bank_read_address[read_chunk[0]] = read_chunk[ChunkWidth-1:1];
  end

  assign chunks_free_valid = fetched_pop;
  assign chunks_free = fetched.entry.chunks;

  // ---------------------------------------------------------------------------
  // Read data and shift
  // ---------------------------------------------------------------------------
  logic                      data_real;
  logic                      data_bank;
  logic    [            3:0] data_offset;
  logic                      data_shifted;
  output_t                   data_item;
  logic    [  BeatWidth-1:0] previous_chunk;
  logic    [  BeatWidth-1:0] chunk_data;
  logic    [2*BeatWidth-1:0] chunk_pair;
  logic    [  BeatWidth-1:0] beat_data;
  logic    [LengthWidth+1:0] beat_end;
  logic    [LengthWidth+1:0] request_bytes;

  assign request_bytes = {fetched.entry.length, 2'b00};
  assign beat_end = (LengthWidth + 2)'(beat_index) * (LengthWidth + 2)'(BeatBytes);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_pending <= 1'b0;
      data_real <= 1'b0;
    end else begin
      emit_pending <= issue && emit;
      data_real <= issue && read_real;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      data_bank <= read_chunk[0];
      data_offset <= fetched.entry.offset;
      data_shifted <= shifted;
      data_item.ret.tag <= fetched.entry.tag;
      data_item.ret.error <= current_error;
      data_item.ret.beat.first <= (beat_index == '0);
      data_item.ret.beat.last <= (beat_index == beats - 1'b1);
      data_item.ret.beat.bytes <= (request_bytes - beat_end >= (LengthWidth + 2)'(BeatBytes))
          ? ($clog2(
          BeatBytes
      ) + 1)'(BeatBytes) : ($clog2(
          BeatBytes
      ) + 1)'(request_bytes - beat_end);
      data_item.ret.beat.data <= '0;
      data_item.release_tag <= (beat_index == beats - 1'b1);
      // A request ended by a link loss can still be answered after the link retrains
      data_item.quarantine <= fetched.record.quarantine || fetched.flushed;
    end
    if (data_real) begin
      previous_chunk <= chunk_data;
    end
  end

  assign chunk_data = bank_read_data[data_bank];
  assign chunk_pair = {data_real ? chunk_data : previous_chunk, previous_chunk};

  // Shift by whole DW: beat k holds chunk k from the offset on, then chunk k+1
  always_comb begin
    if (data_item.ret.error) begin
      beat_data = '0;
    end else if (data_shifted) begin
      beat_data = chunk_pair[32*data_offset+:BeatWidth];
    end else begin
      beat_data = chunk_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  output_t output_item;
  output_t pushed_item;

  always_comb begin
    pushed_item = data_item;
    pushed_item.ret.beat.data = beat_data;
  end

  ikr_fifo #(
      .item_t(output_t),
      .Depth (OutputDepth)
  ) u_output (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(emit_pending),
      .push_ready(output_push_ready),
      .push_item (pushed_item),
      .pop_valid (host_return_valid),
      .pop_ready (host_return_ready),
      .pop_item  (output_item),
      .count     (output_count)
  );

  assign host_return = output_item.ret;
  assign release_valid = host_return_valid && host_return_ready && output_item.release_tag;
  assign release_tag = output_item.ret.tag;
  assign release_quarantine = output_item.quarantine;

  assign idle = (pending == '0) && !fetched_valid && !fetch_returning && !emit_pending
      && !host_return_valid;

`ifndef SYNTHESIS
  fetched_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_returning |-> fetched_push_ready);
  output_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) emit_pending |-> output_push_ready);
  ring_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) pending <= (SlotWidth + 1)'(SlotCount));
  return_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_return_valid && !host_return_ready |=> host_return_valid && $stable(
      host_return
  ));
  chunks_cover_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetched_valid |-> fetched.entry.chunks == chunks_needed(
      fetched.entry.offset, fetched.entry.length
  ));
`endif

endmodule
