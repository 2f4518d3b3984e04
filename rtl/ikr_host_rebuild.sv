// Read data and CfgWr answers of one link, in tag grant order.
// Return beats are turned back into 64-byte address chunks: the first MRd of a read is rotated by
// the DW offset of its address, every later MRd starts on a chunk boundary. Each chunk then serves
// every R beat whose address falls inside it, so narrow bursts repeat a chunk. Beats of MRds that
// were never granted, and beats whose tags a port reset forgot, are made up here as error beats.
module ikr_host_rebuild
  import ikr_pkg::*;
  import ikr_host_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic port_in_reset,

    input  logic                   order_valid,
    output logic                   order_ready,
    input  ikr_host_return_order_t order,

    input logic                       granted_valid,
    input logic [ChunkCountWidth-1:0] granted_beats,

    input  logic             host_return_valid,
    output logic             host_return_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ikr_host_return_t host_return,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic        cfg_b_valid,
    input  logic        cfg_b_ready,
    output ikr_host_b_t cfg_b,

    output logic        r_valid,
    input  logic        r_ready,
    output ikr_host_r_t r,

    output logic                 read_done,
    output logic                 read_done_error_only,
    output logic [AxiLenWidth:0] read_done_beats,

    output logic returns_pending
);

  localparam int unsigned OrderDepth = Cfg.host_reads_per_port + ErrorReadsPerLink
      + CfgWritesPerLink;
  localparam int unsigned PendingWidth = 12;
  localparam int unsigned ChunkDepth = 2;
  localparam int unsigned OutputDepth = 2;

  // ---------------------------------------------------------------------------
  // Return order
  // ---------------------------------------------------------------------------
  logic head_valid;
  logic head_pop;
  ikr_host_return_order_t head;
  logic [$clog2(OrderDepth+1)-1:0] order_count_unused;

  ikr_fifo #(
      .item_t(ikr_host_return_order_t),
      .Depth (OrderDepth)
  ) u_order_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(order_valid),
      .push_ready(order_ready),
      .push_item (order),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_item  (head),
      .count     (order_count_unused)
  );

  // ---------------------------------------------------------------------------
  // Beat source
  // ---------------------------------------------------------------------------
  logic [PendingWidth-1:0] pending;
  logic [PendingWidth-1:0] lost;
  logic [ChunkCountWidth-1:0] chunk_index;
  logic [ChunkCountWidth-1:0] beat_index;
  logic need_beat;
  logic real_beat;
  logic take_return;
  logic make_error;
  logic room;
  logic advance;
  logic last_chunk;
  logic chunk_push_ready;

  assign need_beat = head.cfg_write || (chunk_index < head.first_beats)
      || (chunk_index >= head.first_chunks);
  assign real_beat = beat_index < head.real_beats;
  assign take_return = need_beat && real_beat && lost == '0;
  assign make_error = need_beat && !take_return;
  assign room = head.cfg_write ? cfg_b_ready : chunk_push_ready;
  assign host_return_ready = head_valid && take_return && room;
  assign advance = head_valid && room && (!take_return || host_return_valid);
  assign last_chunk = head.cfg_write || chunk_index == head.chunks - 1'b1;
  assign head_pop = advance && last_chunk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_index <= '0;
      beat_index  <= '0;
    end else if (advance) begin
      chunk_index <= last_chunk ? '0 : chunk_index + 1'b1;
      beat_index  <= last_chunk ? '0 : beat_index + ChunkCountWidth'(need_beat);
    end
  end

  // Beats still owed by the port, and beats a port reset forgot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
      lost <= '0;
    end else begin
      logic [PendingWidth-1:0] pending_next;
      logic [PendingWidth-1:0] lost_next;
      pending_next = pending + (granted_valid ? PendingWidth'(granted_beats) : '0)
          - PendingWidth'(host_return_valid && host_return_ready);
      lost_next = lost - PendingWidth'(advance && need_beat && real_beat && lost != '0);
      if (port_in_reset) begin
        lost_next = lost_next + pending_next;
        pending_next = '0;
      end
      pending <= pending_next;
      lost <= lost_next;
    end
  end

  assign returns_pending = pending != '0 || lost != '0;

  // ---------------------------------------------------------------------------
  // Chunks
  // ---------------------------------------------------------------------------
  logic [BeatWidth-1:0] previous_data;
  logic previous_error;
  logic [BeatWidth-1:0] beat_data;
  logic beat_error;
  ikr_host_chunk_t chunk;

  assign beat_data  = host_return.beat.data;
  assign beat_error = make_error || host_return.error;

  always_comb begin
    logic [DwordIndexWidth-1:0] rotation;
    logic rotate;
    logic [BeatWidth-1:0] carried;
    rotation = head.offset[ChunkOffsetWidth-1:2];
    rotate = (chunk_index < head.first_chunks) && rotation != '0;
    carried = previous_data >> (BeatWidth - 32 * rotation);
    chunk = '0;
    chunk.first = chunk_index == '0;
    chunk.error_only = head.error_only;
    chunk.id = head.id;
    chunk.offset = head.offset;
    chunk.size = head.size;
    chunk.len = head.len;
    if (!need_beat) begin
      chunk.data  = carried;
      chunk.error = previous_error;
    end else if (rotate) begin
      chunk.data  = (beat_data << (32 * rotation)) | carried;
      chunk.error = beat_error;
    end else begin
      chunk.data  = beat_data;
      chunk.error = beat_error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_error <= 1'b0;
    end else if (advance && need_beat) begin
      previous_error <= beat_error;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && need_beat) begin
      previous_data <= beat_data;
    end
  end

  assign cfg_b_valid = advance && head.cfg_write;
  assign cfg_b = '{
          id: head.id,
          ticket: head.ticket,
          resp: beat_error ? AxiRespSlverr : AxiRespOkay
      };

  logic chunk_valid;
  logic chunk_pop;
  ikr_host_chunk_t queued_chunk;
  logic [$clog2(ChunkDepth+1)-1:0] chunk_count_unused;

  ikr_fifo #(
      .item_t(ikr_host_chunk_t),
      .Depth (ChunkDepth)
  ) u_chunk_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(advance && !head.cfg_write),
      .push_ready(chunk_push_ready),
      .push_item (chunk),
      .pop_valid (chunk_valid),
      .pop_ready (chunk_pop),
      .pop_item  (queued_chunk),
      .count     (chunk_count_unused)
  );

  // ---------------------------------------------------------------------------
  // R beats
  // ---------------------------------------------------------------------------
  logic started;
  logic [ChunkOffsetWidth-1:0] beat_offset;
  logic [AxiLenWidth-1:0] beats_left;
  logic output_ready;
  logic emit;
  logic final_beat;
  logic [ChunkOffsetWidth:0] next_offset;
  ikr_host_r_t beat;
  logic [$clog2(OutputDepth+1)-1:0] output_count_unused;

  always_comb begin
    logic [ChunkOffsetWidth-1:0] offset;
    logic [AxiLenWidth-1:0] remaining;
    logic [ChunkOffsetWidth:0] size_bytes;
    offset = started ? beat_offset : queued_chunk.offset;
    remaining = started ? beats_left : queued_chunk.len;
    size_bytes = (ChunkOffsetWidth + 1)'(1) << queued_chunk.size;
    next_offset = ({1'b0, offset} & ~(size_bytes - 1'b1)) + size_bytes;
    final_beat = remaining == '0;
    beat.id = queued_chunk.id;
    beat.data = queued_chunk.data;
    beat.resp = queued_chunk.error ? AxiRespSlverr : AxiRespOkay;
    beat.last = final_beat;
  end

  assign emit = chunk_valid && output_ready;
  assign chunk_pop = emit && (final_beat || next_offset[ChunkOffsetWidth]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      beat_offset <= '0;
      beats_left <= '0;
    end else if (emit) begin
      started <= !final_beat;
      beat_offset <= next_offset[ChunkOffsetWidth-1:0];
      beats_left <= (started ? beats_left : queued_chunk.len) - 1'b1;
    end
  end

  assign read_done = emit && final_beat;
  assign read_done_error_only = queued_chunk.error_only;
  assign read_done_beats = {1'b0, queued_chunk.len} + 1'b1;

  ikr_fifo #(
      .item_t(ikr_host_r_t),
      .Depth (OutputDepth)
  ) u_output_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(emit),
      .push_ready(output_ready),
      .push_item (beat),
      .pop_valid (r_valid),
      .pop_ready (r_ready),
      .pop_item  (r),
      .count     (output_count_unused)
  );

`ifndef SYNTHESIS
  return_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_return_valid && host_return_ready |-> pending != '0);
  chunk_starts_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_valid && !started |-> queued_chunk.first);
  rotation_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid |-> head.first_chunks <= head.first_beats + 1'b1
      && head.first_beats <= head.first_chunks);
  cfg_return_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_return_valid && host_return_ready && head.cfg_write |-> host_return.beat.bytes == '0
      || host_return.error);
`endif

endmodule
