// Non-posted requests of one link: MRd, CfgRd and CfgWr.
// The read being split stays in a context register while each MRd of at most the maximum read
// request size is computed into a request register. The request asks the tag tracker for a tag and
// is queued toward the link with the granted tag in the same cycle. The return order entry of a
// read is written when its last MRd is granted, or earlier when containment or a port reset cuts
// the read short.
module ikr_host_issue
  import ikr_pkg::*;
  import ikr_host_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic [IdWidth-1:0] requester_id,
    input logic [2:0] max_read_request,
    input logic port_contained,
    input logic port_in_reset,

    input  logic           read_valid,
    output logic           read_ready,
    input  ikr_host_read_t read,

    input  logic                cfg_write_valid,
    output logic                cfg_write_ready,
    input  ikr_host_cfg_write_t cfg_write,

    output logic                            tag_request_valid,
    input  logic                            tag_request_ready,
    output ikr_tag_request_t                tag_request,
    input  logic             [TagWidth-1:0] tag_grant,

    output logic                host_np_valid,
    input  logic                host_np_ready,
    output ikr_tlp_hdr_t        host_np_hdr,
    output logic         [31:0] host_np_data,

    output logic                   order_valid,
    input  logic                   order_ready,
    output ikr_host_return_order_t order,

    output logic                       granted_valid,
    output logic [ChunkCountWidth-1:0] granted_beats,

    output logic busy
);

  // Every read slot and error entry of the link fits, so an admitted read never holds AR
  localparam int unsigned ReadDepth = Cfg.host_reads_per_port + ErrorReadsPerLink;
  localparam int unsigned CfgDepth = 2;
  localparam int unsigned RequestDepth = 4;
  localparam int unsigned MaxReadRequestCode = 4;
  localparam int unsigned ConfigByteCount = 4;

  typedef struct packed {
    ikr_tlp_hdr_t header;
    logic [31:0]  data;
  } np_t;

  typedef struct packed {
    ikr_tlp_hdr_t header;
    logic [31:0] data;
    ikr_tag_request_t tag;
    logic no_tag;
    logic first;
    logic final_request;
    logic [ChunkCountWidth-1:0] beats;
    logic [ChunkCountWidth-1:0] chunks;
    ikr_host_return_order_t order;
  } request_t;

  // ---------------------------------------------------------------------------
  // Input queues
  // ---------------------------------------------------------------------------
  logic queued_read_valid;
  logic queued_read_pop;
  ikr_host_read_t queued_read;
  logic queued_cfg_valid;
  logic queued_cfg_pop;
  ikr_host_cfg_write_t queued_cfg;
  logic [$clog2(ReadDepth+1)-1:0] read_count;
  logic [$clog2(CfgDepth+1)-1:0] cfg_count;

  ikr_fifo #(
      .item_t(ikr_host_read_t),
      .Depth (ReadDepth)
  ) u_read_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(read_valid),
      .push_ready(read_ready),
      .push_item (read),
      .pop_valid (queued_read_valid),
      .pop_ready (queued_read_pop),
      .pop_item  (queued_read),
      .count     (read_count)
  );

  ikr_fifo #(
      .item_t(ikr_host_cfg_write_t),
      .Depth (CfgDepth)
  ) u_cfg_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(cfg_write_valid),
      .push_ready(cfg_write_ready),
      .push_item (cfg_write),
      .pop_valid (queued_cfg_valid),
      .pop_ready (queued_cfg_pop),
      .pop_item  (queued_cfg),
      .count     (cfg_count)
  );

  // ---------------------------------------------------------------------------
  // Context of the request being split
  // ---------------------------------------------------------------------------
  logic context_valid;
  logic context_is_cfg;
  logic context_first;
  ikr_host_read_t context_read;
  ikr_host_cfg_write_t context_cfg;
  logic [PageWidth-1:0] context_next;

  logic [PageWidth-1:0] next_start;
  logic request_valid;
  request_t request;
  request_t computed;
  logic request_load;
  logic request_done;
  logic context_load;
  logic cut;
  logic granted;

  assign cut = port_contained || port_in_reset;

  // Next request from the context
  always_comb begin
    logic [PageWidth-1:0] request_mask;
    logic [PageWidth-1:0] start;
    logic [PageWidth-1:0] bound;
    logic [PageWidth-1:0] last;
    logic [PageWidth-1:0] finish;
    logic [LengthWidth-1:0] dwords;
    logic [2:0] read_request;
    read_request = (max_read_request > 3'(MaxReadRequestCode))
        ? 3'(MaxReadRequestCode) : max_read_request;
    request_mask = (PageWidth'(128) << read_request) - 1'b1;
    start = context_first ? context_read.addr[PageWidth-1:0] : context_next;
    bound = start | request_mask;
    last = context_read.last_offset;
    finish = (last <= bound) ? last : bound;
    dwords = LengthWidth'(finish[PageWidth-1:2] - start[PageWidth-1:2]) + 1'b1;
    next_start = bound + 1'b1;

    computed = '0;
    computed.first = context_first;
    computed.order.id = context_read.id;
    computed.order.offset = context_read.addr[ChunkOffsetWidth-1:0];
    computed.order.size = context_read.size;
    computed.order.len = context_read.len;
    computed.order.chunks = ChunkCountWidth'(last[PageWidth-1:ChunkOffsetWidth]
        - context_read.addr[PageWidth-1:ChunkOffsetWidth]) + 1'b1;
    computed.order.error_only = context_read.error_only;
    computed.no_tag = context_read.error_only;
    computed.header.length = dwords;
    computed.header.first_be = 4'b1111 << start[1:0];
    computed.header.last_be = 4'b1111 >> (2'd3 - finish[1:0]);
    if (dwords == LengthWidth'(1)) begin
      computed.header.first_be = computed.header.first_be & computed.header.last_be;
      computed.header.last_be  = 4'b0000;
    end
    computed.beats = ChunkCountWidth'((dwords + LengthWidth'(BeatDwords - 1)) >> DwordIndexWidth);
    computed.chunks = ChunkCountWidth'(finish[PageWidth-1:ChunkOffsetWidth]
        - start[PageWidth-1:ChunkOffsetWidth]) + 1'b1;
    computed.final_request = context_read.configuration || context_read.error_only
        || (last <= bound);

    if (context_is_cfg) begin
      computed.header.kind = KindCfgWrite;
      computed.header.length = LengthWidth'(1);
      computed.header.address = AddrWidth'(context_cfg.offset);
      computed.header.first_be = context_cfg.byte_enable;
      computed.header.last_be = 4'b0000;
      computed.data = context_cfg.data;
      computed.tag = '{
          kind: WaitCfgWrite,
          length: '0,
          byte_count: ByteCountWidth'(ConfigByteCount),
          lower_address: '0,
          ro: 1'b0,
          ido: 1'b0
      };
      computed.no_tag = 1'b0;
      computed.first = 1'b1;
      computed.final_request = 1'b1;
      computed.beats = ChunkCountWidth'(1);
      computed.chunks = ChunkCountWidth'(1);
      computed.order = '0;
      computed.order.cfg_write = 1'b1;
      computed.order.id = context_cfg.id;
      computed.order.ticket = context_cfg.ticket;
      computed.order.chunks = ChunkCountWidth'(1);
    end else if (context_read.configuration) begin
      computed.header.kind = KindCfgRead;
      computed.header.address = AddrWidth'({context_read.addr[27:2], 2'b00});
      computed.tag = '{
          kind: WaitCfgRead,
          length: LengthWidth'(1),
          byte_count: ByteCountWidth'(ConfigByteCount),
          lower_address: '0,
          ro: 1'b0,
          ido: 1'b0
      };
    end else begin
      computed.header.kind = KindMemRead;
      computed.header.address = {
        context_read.addr[AddrWidth-1:PageWidth], start[PageWidth-1:2], 2'b00
      };
      computed.tag = '{
          kind: WaitMemRead,
          length: dwords,
          byte_count: ByteCountWidth'(finish - start + 1'b1),
          lower_address: start[6:0],
          ro: 1'b0,
          ido: 1'b0
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Request register and tag
  // ---------------------------------------------------------------------------
  logic np_room;
  logic [ChunkCountWidth-1:0] granted_total;
  logic [ChunkCountWidth-1:0] first_beats;
  logic [ChunkCountWidth-1:0] first_chunks;
  ikr_host_return_order_t finished;
  logic finish_order;

  assign tag_request_valid = request_valid && !request.no_tag && !cut && np_room && order_ready;
  assign tag_request = request.tag;
  assign granted = tag_request_valid && tag_request_ready;

  // The request leaves when granted, when it needs no tag, or when the read is cut
  assign finish_order = request_valid && order_ready
      && (request.no_tag || cut || (granted && request.final_request));
  assign request_done = granted || (request_valid && order_ready && (request.no_tag || cut));

  always_comb begin
    finished = request.order;
    if (request.first) begin
      finished.first_beats  = granted ? request.beats : ChunkCountWidth'(1);
      finished.first_chunks = granted ? request.chunks : ChunkCountWidth'(1);
      finished.real_beats   = granted ? request.beats : '0;
    end else begin
      finished.first_beats  = first_beats;
      finished.first_chunks = first_chunks;
      finished.real_beats   = granted_total + (granted ? request.beats : '0);
    end
  end

  assign order_valid = finish_order;
  assign order = finished;
  assign granted_valid = granted;
  assign granted_beats = request.beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_total <= '0;
      first_beats   <= '0;
      first_chunks  <= '0;
    end else if (granted) begin
      if (request.first) begin
        granted_total <= request.beats;
        first_beats   <= request.beats;
        first_chunks  <= request.chunks;
      end else begin
        granted_total <= granted_total + request.beats;
      end
    end
  end

  // The rest of a cut read is dropped with it
  assign request_load = context_valid && !(request_done && cut && !request.final_request)
      && (!request_valid || request_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
    end else if (request_load) begin
      request_valid <= 1'b1;
    end else if (request_done) begin
      request_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (request_load) begin
      request <= computed;
    end
  end

  // ---------------------------------------------------------------------------
  // Context load
  // ---------------------------------------------------------------------------
  localparam int unsigned QueueCount = 2;  // reads, then configuration writes
  localparam int unsigned CfgQueue = 1;

  logic context_drop;
  logic queued_valid;
  logic queued_pick;
  logic take_cfg;

  assign context_drop = request_valid && request_done && cut && !request.final_request;
  assign context_load = !context_valid || (request_load && computed.final_request) || context_drop;

  // Reads and configuration writes in turn
  ikr_round_robin_pick #(
      .Count(QueueCount)
  ) u_queue_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .eligible  ({queued_cfg_valid, queued_read_valid}),
      .advance   (context_load && queued_valid),
      .pick_valid(queued_valid),
      .pick      (queued_pick)
  );

  assign take_cfg = (queued_pick == 1'(CfgQueue));
  assign queued_cfg_pop = context_load && take_cfg;
  assign queued_read_pop = context_load && !take_cfg && queued_read_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_valid  <= 1'b0;
      context_is_cfg <= 1'b0;
      context_first  <= 1'b0;
      context_next   <= '0;
    end else begin
      if (context_load) begin
        context_valid  <= queued_cfg_pop || queued_read_pop;
        context_is_cfg <= take_cfg;
        context_first  <= 1'b1;
      end else if (request_load) begin
        context_first <= 1'b0;
        context_next  <= next_start;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queued_cfg_pop) begin
      context_cfg <= queued_cfg;
    end
    if (queued_read_pop) begin
      context_read <= queued_read;
    end
  end

  // ---------------------------------------------------------------------------
  // Queue toward the port
  // ---------------------------------------------------------------------------
  np_t granted_np;
  np_t queued_np;
  logic np_valid;
  logic [$clog2(RequestDepth+1)-1:0] np_count;

  always_comb begin
    granted_np.header = request.header;
    granted_np.header.tag = tag_grant;

    // The tag tracker keeps the ID of the grant cycle, so a presetn that clears it while the
    // request waits for its grant must not leave the two different.
    granted_np.header.requester_id = requester_id;
    granted_np.data = request.data;
  end

  ikr_fifo #(
      .item_t(np_t),
      .Depth (RequestDepth)
  ) u_np_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (port_in_reset),
      .push_valid(granted),
      .push_ready(np_room),
      .push_item (granted_np),
      .pop_valid (np_valid),
      .pop_ready (host_np_ready && !port_in_reset),
      .pop_item  (queued_np),
      .count     (np_count)
  );

  assign host_np_valid = np_valid && !port_in_reset;
  assign host_np_hdr = queued_np.header;
  assign host_np_data = queued_np.data;

  assign busy = context_valid || request_valid || (read_count != '0) || (cfg_count != '0)
      || (np_count != '0);

`ifndef SYNTHESIS
  tag_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n || port_contained || port_in_reset)
      tag_request_valid && !tag_request_ready |=> tag_request_valid && $stable(
      tag_request
  ));
  np_stable :
  assert property (@(posedge clk) disable iff (!rst_n || port_in_reset)
      host_np_valid && !host_np_ready |=> host_np_valid && $stable(
      host_np_hdr
  ));
  no_tag_while_cut :
  assert property (@(posedge clk) disable iff (!rst_n) cut |-> !tag_request_valid);
  read_length_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid && !request.no_tag |-> request.header.length != '0
      && request.header.length <= LengthWidth'(512));
`endif

endmodule
