// Inbound read requests on the DMA master.
// An MRd waits in one stage until the B counts cover its ordering stamp, then reserves its
// completion payload slots in the transmit queue and goes out on AR with read ID 0. Its
// descriptor goes to the completion assembler, which finds R data in the same order. The limit on
// outstanding reads also reserves the read's record in the assembler, which carries all of its
// completion headers.
module ikr_dma_read
  import ikr_pkg::*;
  import ikr_order_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic [2:0] max_payload,
    input logic contained,

    // from the receive non-posted queue
    input logic dma_np_valid,
    output logic dma_np_ready,
    // Completer ID and completion fields of a request are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input ikr_tlp_hdr_t dma_np_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input ikr_stamp_t dma_np_stamp,

    input logic [StampWidth-1:0] b_count_total,
    input logic [BucketCount-1:0][StampWidth-1:0] b_count_bucket,

    // completion space
    output logic                                       cpl_reserve_valid,
    input  logic                                       cpl_reserve_ready,
    output logic [$clog2(MaxPayloadBytes/BeatBytes):0] cpl_reserve_beats,

    // AXI read address
    output logic        ar_valid,
    input  logic        ar_ready,
    output ikr_axi_ax_t ar,

    // reads to the completion assembler
    output logic          read_valid,
    input  logic          read_ready,
    output ikr_dma_read_t read,
    input  logic          read_done,

    output logic idle
);

  localparam int unsigned OutstandingWidth = $clog2(Cfg.dma_reads + 1);
  localparam logic [AxiIdWidth-1:0] ReadId = '0;
  localparam logic [3:0] CacheNonBufferable = 4'b0010;
  localparam logic [2:0] DmaProt = 3'b010;  // unprivileged, non-secure, data
  localparam logic [2:0] LargestPayloadCode = 3'd2;

  typedef struct packed {
    ikr_axi_ax_t   ar;
    ikr_dma_read_t read;
  } read_entry_t;

  function automatic logic covered(logic [StampWidth-1:0] count, logic [StampWidth-1:0] stamp);
    logic [StampWidth-1:0] difference;
    difference = count - stamp;
    return !difference[StampWidth-1];
  endfunction

  function automatic logic stamp_covered(logic ido, ikr_stamp_t stamp, logic [StampWidth-1:0] total,
                                         logic [BucketCount-1:0][StampWidth-1:0] buckets);
    return ido ? covered(buckets[stamp.bucket], stamp.bucket_count) : covered(total, stamp.total);
  endfunction

  // Disabled bytes below the first enabled one, and above the last
  function automatic logic [1:0] low_zeros(logic [3:0] enables);
    return enables[0] ? 2'd0 : enables[1] ? 2'd1 : enables[2] ? 2'd2 : enables[3] ? 2'd3 : 2'd0;
  endfunction

  function automatic logic [1:0] high_zeros(logic [3:0] enables);
    return enables[3] ? 2'd0 : enables[2] ? 2'd1 : enables[1] ? 2'd2 : enables[0] ? 2'd3 : 2'd0;
  endfunction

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
  // Descriptor of an arriving read
  // ---------------------------------------------------------------------------
  read_entry_t incoming;

  always_comb begin
    logic [2:0] payload_code;
    logic [ReadDwordsWidth-1:0] length;
    logic [ReadDwordsWidth-1:0] first_limit;
    logic [ReadDwordsWidth-1:0] rest;
    logic [LengthWidth+1:0] burst_end;
    logic [3:0] shift;

    payload_code = (max_payload > LargestPayloadCode) ? LargestPayloadCode : max_payload;
    length = ReadDwordsWidth'(dma_np_hdr.length);
    shift = dma_np_hdr.address[5:2];
    burst_end = (LengthWidth + 2)'(dma_np_hdr.address[5:0])
        + (LengthWidth + 2)'({dma_np_hdr.length, 2'b00}) - 1'b1;

    incoming = '0;
    incoming.read.requester_id = dma_np_hdr.requester_id;
    incoming.read.tag = dma_np_hdr.tag;
    incoming.read.ro = dma_np_hdr.ro;
    incoming.read.ido = dma_np_hdr.ido;
    incoming.read.ns = dma_np_hdr.ns;
    incoming.read.address_dword = dma_np_hdr.address[6:2];
    incoming.read.length = length;
    incoming.read.max_dwords = ReadDwordsWidth'(32) << payload_code;
    first_limit = incoming.read.max_dwords - ReadDwordsWidth'(shift);
    incoming.read.first_dwords = (length < first_limit) ? length : first_limit;
    rest = length - incoming.read.first_dwords;
    incoming.read.payload_beats = SlotBeatsWidth'((incoming.read.first_dwords + 8'd15) >> 4)
        + SlotBeatsWidth'((rest + 8'd15) >> 4);
    incoming.read.read_beats = SlotBeatsWidth'(burst_end >> 6) + 1'b1;

    // Byte count from the byte enables; a zero-length read returns one byte
    if (length == ReadDwordsWidth'(1)) begin
      incoming.read.lead = low_zeros(dma_np_hdr.first_be);
      incoming.read.end_offset = (dma_np_hdr.first_be == '0) ? ReadBytesWidth'(1) :
          ReadBytesWidth'(4) - ReadBytesWidth'(high_zeros(dma_np_hdr.first_be));
    end else begin
      incoming.read.lead = low_zeros(dma_np_hdr.first_be);
      incoming.read.end_offset = ReadBytesWidth'({length, 2'b00}) -
          ReadBytesWidth'(high_zeros(dma_np_hdr.last_be));
    end

    incoming.ar.id = ReadId;
    incoming.ar.addr = {dma_np_hdr.address[AddrWidth-1:2], 2'b00};
    incoming.ar.len = AxiLenWidth'(burst_end >> 6);
    incoming.ar.size = 3'($clog2(BeatBytes));
    incoming.ar.burst = AxiBurstIncr;
    incoming.ar.cache = CacheNonBufferable;
    incoming.ar.prot = DmaProt;
  end

  // ---------------------------------------------------------------------------
  // Ordering wait and reservation
  // ---------------------------------------------------------------------------
  logic waiting_valid;
  read_entry_t waiting;
  logic waiting_ido;
  ikr_stamp_t waiting_stamp;
  logic stamp_met;
  logic reserve;
  logic [OutstandingWidth-1:0] outstanding;
  logic ar_push_ready;
  logic read_push_ready;
  logic [1:0] ar_count;
  logic [$clog2(Cfg.dma_reads+1)-1:0] read_count;

  assign cpl_reserve_valid = waiting_valid && stamp_met && !contained && ar_push_ready
      && (outstanding < OutstandingWidth'(Cfg.dma_reads));
  assign cpl_reserve_beats = waiting.read.payload_beats;
  assign reserve = cpl_reserve_valid && cpl_reserve_ready;
  assign dma_np_ready = active && (!waiting_valid || reserve || contained);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_valid <= 1'b0;
      waiting       <= '0;
      waiting_ido   <= 1'b0;
      waiting_stamp <= '0;
      stamp_met     <= 1'b0;
    end else if (dma_np_valid && dma_np_ready) begin
      waiting_valid <= 1'b1;
      waiting       <= incoming;
      waiting_ido   <= dma_np_hdr.ido;
      waiting_stamp <= dma_np_stamp;
      stamp_met     <= stamp_covered(dma_np_hdr.ido, dma_np_stamp, b_count_total, b_count_bucket);
    end else if (reserve || contained) begin
      // A read that has not reserved its space is discarded on containment
      waiting_valid <= 1'b0;
      stamp_met     <= 1'b0;
    end else if (waiting_valid) begin
      stamp_met <= stamp_met ||
          stamp_covered(waiting_ido, waiting_stamp, b_count_total, b_count_bucket);
    end
  end

  // ---------------------------------------------------------------------------
  // AR and descriptors
  // ---------------------------------------------------------------------------
  ikr_fifo #(
      .item_t(ikr_axi_ax_t),
      .Depth (2)
  ) u_ar (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(reserve),
      .push_ready(ar_push_ready),
      .push_item (waiting.ar),
      .pop_valid (ar_valid),
      .pop_ready (ar_ready),
      .pop_item  (ar),
      .count     (ar_count)
  );

  ikr_order_ram_fifo #(
      .item_t(ikr_dma_read_t),
      .Depth (Cfg.dma_reads)
  ) u_reads (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(reserve),
      .push_ready(read_push_ready),
      .push_item (waiting.read),
      .pop_valid (read_valid),
      .pop_ready (read_ready),
      .pop_item  (read),
      .count     (read_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OutstandingWidth'(reserve) - OutstandingWidth'(read_done);
    end
  end

  assign idle = !waiting_valid && (outstanding == '0) && !ar_valid;

`ifndef SYNTHESIS
  ar_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid && !ar_ready |=> ar_valid && $stable(
      ar
  ));
  reserve_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_reserve_valid && !cpl_reserve_ready |=> cpl_reserve_valid || contained);
  reserve_after_stamp :
  assert property (@(posedge clk) disable iff (!rst_n) reserve |-> stamp_met);
  descriptor_room :
  assert property (@(posedge clk) disable iff (!rst_n) reserve |-> read_push_ready);
  outstanding_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding <= OutstandingWidth'(Cfg.dma_reads)
      && OutstandingWidth'(read_count) <= outstanding && ar_count <= 2'd2);
  done_matches_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_done |-> outstanding != '0);
  memory_read_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_np_valid |-> dma_np_hdr.kind == KindMemRead && dma_np_hdr.length <= 10'd128
      && dma_np_hdr.length != '0);
`endif

endmodule
