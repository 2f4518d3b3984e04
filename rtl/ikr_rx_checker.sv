// Receive TLP checker of one port. A header is registered, decoded and checked in the next
// stage, and routed with its ordering stamp in the third; payload beats wait in a short queue
// until their header's route is known. Each header's credits are reported as it enters, ahead of
// the queues that AXI can stall. Malformed TLPs are reported and dropped, and unsupported
// requests are dropped or answered with a UR completion.
module ikr_rx_checker
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input ikr_port_control_t control,
    input logic contained,
    input logic tlp_hdr_valid,
    output logic tlp_hdr_ready,
    input logic [HeaderWidth-1:0] tlp_hdr,
    input logic tlp_beat_valid,
    output logic tlp_beat_ready,
    input ikr_wide_beat_t tlp_beat,
    output logic rx_p_hdr_valid,
    input logic rx_p_hdr_ready,
    output ikr_tlp_hdr_t rx_p_hdr,
    output logic rx_p_beat_valid,
    input logic rx_p_beat_ready,
    output ikr_wide_beat_t rx_p_beat,
    output logic rx_np_valid,
    input logic rx_np_ready,
    output ikr_tlp_hdr_t rx_np_hdr,
    output ikr_stamp_t rx_np_stamp,
    output logic cpl_hdr_valid,
    input logic cpl_hdr_ready,
    output ikr_tlp_hdr_t cpl_hdr,
    output ikr_stamp_t cpl_stamp,
    output logic cpl_beat_valid,
    input logic cpl_beat_ready,
    output ikr_wide_beat_t cpl_beat,
    output logic ur_valid,
    input logic ur_ready,
    output ikr_tlp_hdr_t ur_hdr,
    output logic rx_consume_valid,
    output ikr_class_e rx_consume_class,
    output logic [DataCreditWidth-1:0] rx_consume_data,
    output logic [HeaderWidth-1:0] rx_consume_hdr,
    output logic rx_drop_valid,
    output ikr_class_e rx_drop_class,
    output logic [DataCreditWidth-1:0] rx_drop_data,
    output ikr_error_report_t report
);

  // Three wide beats stay under the 4,096-bit limit for flop arrays. A beat that arrives with
  // its header waits three cycles for the route, so a TLP that follows its predecessor's last
  // beat closely can lose one cycle here, well inside the unpacker's margin over the link rate.
  localparam int unsigned BeatDepth = 3;
  localparam int unsigned RouteDepth = 4;
  localparam int unsigned MaxLength = MaxPayloadBytes / 4;
  localparam int unsigned DwordsPer4k = 1024;

  typedef enum logic [1:0] {
    RouteDrop       = 2'd0,
    RoutePosted     = 2'd1,
    RouteCompletion = 2'd2
  } route_e;

  typedef enum logic [2:0] {
    TargetDrop        = 3'd0,
    TargetPosted      = 3'd1,
    TargetNonPosted   = 3'd2,
    TargetCompletion  = 3'd3,
    TargetUnsupported = 3'd4
  } target_e;

  typedef struct packed {
    ikr_tlp_hdr_t               header;
    logic [HeaderWidth-1:0]     raw;
    logic                       malformed;
    logic                       config_request;
    logic                       memory_request;
    logic                       start_in_window;
    logic [AddrWidth-1:0]       end_address;
    logic                       payload;
    ikr_class_e                 tlp_class;
    logic [DataCreditWidth-1:0] data_units;
  } decoded_t;

  function automatic ikr_class_e class_of(logic [7:0] type_byte);
    unique case (type_byte)
      TlpMwr32, TlpMwr64: return ClassPosted;
      TlpMrd32, TlpMrd64, TlpCfgRd, TlpCfgWr: return ClassNonPosted;
      TlpCpl, TlpCplD: return ClassCpl;
      default: return ClassNone;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1, raw header and its credits
  // ---------------------------------------------------------------------------
  logic                             raw_valid;
  logic       [    HeaderWidth-1:0] raw;
  ikr_class_e                       raw_class;
  logic       [DataCreditWidth-1:0] raw_units;
  logic                             raw_advance;
  logic                             decoded_valid;
  logic                             decoded_advance;
  logic       [                7:0] arriving_type;
  logic       [    LengthWidth-1:0] arriving_length;
  logic                             arriving;

  assign raw_advance = raw_valid && (!decoded_valid || decoded_advance);
  assign tlp_hdr_ready = !raw_valid || raw_advance;
  assign arriving = tlp_hdr_valid && tlp_hdr_ready;
  assign arriving_type = tlp_hdr[HeaderWidth-1-:8];
  assign arriving_length = tlp_hdr[HeaderWidth-32+:LengthWidth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_valid <= 1'b0;
      rx_consume_valid <= 1'b0;
    end else begin
      if (tlp_hdr_ready) begin
        raw_valid <= tlp_hdr_valid;
      end
      rx_consume_valid <= arriving;
    end
  end

  // The length of a type without payload is not counted, even when it is malformed
  always_ff @(posedge clk) begin
    if (arriving) begin
      raw <= tlp_hdr;
      raw_class <= class_of(arriving_type);
      raw_units <= arriving_type[6] ? DataCreditWidth'(((LengthWidth + 2)'(arriving_length)
          + (LengthWidth + 2)'(3)) >> 2) : '0;
    end
  end

  // The credit count takes each header in the cycle after it enters
  assign rx_consume_class = raw_class;
  assign rx_consume_data  = raw_units;
  assign rx_consume_hdr   = raw;

  // ---------------------------------------------------------------------------
  // Stage 2, decode and check
  // ---------------------------------------------------------------------------
  logic     [            31:0] dword0;
  logic     [            31:0] dword1;
  logic     [            31:0] dword2;
  logic     [            31:0] dword3;
  logic     [             7:0] type_byte;
  logic     [ LengthWidth-1:0] length;
  logic                        known_type;
  logic                        memory_request;
  logic                        long_header;
  logic                        config_request;
  logic                        completion;
  logic                        payload;
  logic     [             3:0] first_be;
  logic     [             3:0] last_be;
  logic                        bad_reserved;
  logic                        bad_length;
  logic                        bad_config_length;
  logic                        bad_long_address;
  logic                        bad_boundary;
  logic                        bad_enables;
  logic                        bad_status;
  logic                        bad_completion_length;
  logic     [ByteCountWidth:0] byte_count;
  logic     [ByteCountWidth:0] needed_dwords;
  logic     [   AddrWidth-1:0] address;
  decoded_t                    decode;
  decoded_t                    decoded;

  assign {dword0, dword1, dword2, dword3} = raw;
  assign type_byte = dword0[31:24];
  assign length = dword0[9:0];
  assign known_type = type_byte inside {TlpMrd32, TlpMrd64, TlpCfgRd, TlpCpl, TlpMwr32, TlpMwr64,
      TlpCfgWr, TlpCplD};
  assign memory_request = type_byte inside {TlpMrd32, TlpMrd64, TlpMwr32, TlpMwr64};
  assign long_header = type_byte inside {TlpMrd64, TlpMwr64};
  assign config_request = type_byte inside {TlpCfgRd, TlpCfgWr};
  assign completion = type_byte inside {TlpCpl, TlpCplD};
  assign payload = type_byte[6];
  assign first_be = dword1[3:0];
  assign last_be = dword1[7:4];

  always_comb begin
    address = '0;
    if (long_header) begin
      address = {dword2, dword3[31:2], 2'b00};
    end else if (config_request) begin
      address[27:20] = dword2[31:24];
      address[19:15] = dword2[23:19];
      address[14:12] = dword2[18:16];
      address[11:2]  = dword2[11:2];
    end else begin
      address[31:0] = {dword2[31:2], 2'b00};
    end
  end

  // M2 reserved fields
  always_comb begin
    bad_reserved = (dword0[23:19] != '0) || (dword0[15:10] != '0);
    if (memory_request) begin
      bad_reserved = bad_reserved || (long_header ? (dword3[1:0] != '0) : (dword2[1:0] != '0));
    end
    if (config_request) begin
      bad_reserved = bad_reserved || (dword2[15:12] != '0) || (dword2[1:0] != '0);
    end
    if (completion) begin
      bad_reserved = bad_reserved || dword1[12] || dword2[7];
    end
  end

  // M3 to M6 lengths and addresses
  assign bad_length = (type_byte == TlpCpl) ? (length != '0)
      : ((length == '0) || (length > LengthWidth'(MaxLength)));
  assign bad_config_length = config_request && (length != LengthWidth'(1));
  assign bad_long_address = long_header && (dword2 == '0);
  assign bad_boundary = memory_request
      && ((LengthWidth + 1)'(address[11:2]) + (LengthWidth + 1)'(length)
      > (LengthWidth + 1)'(DwordsPer4k));

  // M7 byte enables
  always_comb begin
    bad_enables = 1'b0;
    if (memory_request || config_request) begin
      if (length == LengthWidth'(1)) begin
        bad_enables = (last_be != '0);
      end else if (length == LengthWidth'(2)) begin
        bad_enables = (first_be == '0) || (last_be == '0);
      end else begin
        bad_enables = !(first_be inside {4'b1111, 4'b1110, 4'b1100, 4'b1000})
            || !(last_be inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});
      end
    end
  end

  // M8 and M9 completions
  assign bad_status = completion && (!(dword1[15:13] inside {CplSuccess, CplUnsupported, CplAbort})
      || (payload && dword1[15:13] != CplSuccess));
  assign byte_count = (dword1[11:0] == '0) ? (ByteCountWidth + 1)'(1 << ByteCountWidth)
      : (ByteCountWidth + 1)'(dword1[11:0]);
  assign needed_dwords = (byte_count + (ByteCountWidth + 1)'(dword2[1:0]) + (ByteCountWidth + 1)'(3)) >> 2;
  assign bad_completion_length = (type_byte == TlpCplD)
      && (((ByteCountWidth + 1)'(length) > needed_dwords)
      || (((ByteCountWidth + 1)'(length) < needed_dwords)
      && ((dword2[5:2] + length[3:0]) != 4'd0)));

  always_comb begin
    decode = '0;
    decode.raw = raw;
    decode.malformed = !known_type || bad_reserved || bad_length || bad_config_length
        || bad_long_address || bad_boundary || bad_enables || bad_status || bad_completion_length;
    decode.config_request = config_request;
    decode.memory_request = memory_request;
    decode.start_in_window = (address >= control.dma_base);
    decode.end_address = address + AddrWidth'({length, 2'b00}) - AddrWidth'(1);
    decode.payload = payload;
    decode.data_units = raw_units;
    decode.tlp_class = raw_class;

    unique case (type_byte)
      TlpMrd32, TlpMrd64: decode.header.kind = KindMemRead;
      TlpMwr32, TlpMwr64: decode.header.kind = KindMemWrite;
      TlpCfgRd: decode.header.kind = KindCfgRead;
      TlpCfgWr: decode.header.kind = KindCfgWrite;
      TlpCpl: decode.header.kind = KindCpl;
      default: decode.header.kind = KindCplData;
    endcase
    decode.header.ido = dword0[18];
    decode.header.ro = dword0[17];
    decode.header.ns = dword0[16];
    decode.header.length = length;
    if (completion) begin
      decode.header.completer_id = dword1[31:16];
      decode.header.status = ikr_cpl_status_e'(dword1[15:13]);
      decode.header.byte_count = dword1[11:0];
      decode.header.requester_id = dword2[31:16];
      decode.header.tag = dword2[15:8];
      decode.header.lower_address = dword2[6:0];
    end else begin
      decode.header.requester_id = dword1[31:16];
      decode.header.tag = dword1[15:8];
      decode.header.last_be = last_be;
      decode.header.first_be = first_be;
      decode.header.address = address;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decoded_valid <= 1'b0;
    end else if (!decoded_valid || decoded_advance) begin
      decoded_valid <= raw_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (raw_advance) begin
      decoded <= decode;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3, route and stamp
  // ---------------------------------------------------------------------------
  logic                                                    unsupported;
  target_e                                                 target;
  logic                                                    target_free;
  logic                                                    route_push;
  logic                                                    route_push_ready;
  logic         [$clog2(RouteDepth+1)-1:0]                 route_count;
  route_e                                                  route_in;
  logic         [          StampWidth-1:0]                 posted_total;
  logic         [         BucketCount-1:0][StampWidth-1:0] posted_bucket;
  logic         [         BucketWidth-1:0]                 stamp_bucket;
  ikr_stamp_t                                              stamp;
  ikr_tlp_hdr_t                                            unsupported_completion;

  assign unsupported = decoded.config_request || (decoded.memory_request
      && (!decoded.start_in_window || decoded.end_address > control.dma_limit));

  always_comb begin
    if (contained || decoded.malformed) begin
      target = TargetDrop;
    end else if (unsupported) begin
      target = (decoded.tlp_class == ClassNonPosted) ? TargetUnsupported : TargetDrop;
    end else begin
      unique case (decoded.tlp_class)
        ClassPosted: target = TargetPosted;
        ClassNonPosted: target = TargetNonPosted;
        ClassCpl: target = TargetCompletion;
        default: target = TargetDrop;
      endcase
    end
  end

  always_comb begin
    unique case (target)
      TargetPosted: target_free = !rx_p_hdr_valid || rx_p_hdr_ready;
      TargetNonPosted: target_free = !rx_np_valid || rx_np_ready;
      TargetCompletion: target_free = !cpl_hdr_valid || cpl_hdr_ready;
      TargetUnsupported: target_free = !ur_valid || ur_ready;
      default: target_free = 1'b1;
    endcase
  end

  always_comb begin
    unique case (target)
      TargetPosted: route_in = RoutePosted;
      TargetCompletion: route_in = RouteCompletion;
      default: route_in = RouteDrop;
    endcase
  end

  // Room in the route queue for every TLP with payload
  assign decoded_advance = decoded_valid && target_free
      && (!decoded.payload || (32'(route_count) < RouteDepth));
  assign route_push = decoded_advance && decoded.payload;

  assign stamp_bucket = (decoded.tlp_class == ClassCpl)
      ? decoded.header.completer_id[BucketWidth-1:0] : decoded.header.requester_id[BucketWidth-1:0];
  assign stamp = '{
          total: posted_total,
          bucket_count: posted_bucket[stamp_bucket],
          bucket: stamp_bucket
      };

  always_comb begin
    unsupported_completion = '0;
    unsupported_completion.kind = KindCpl;
    unsupported_completion.ro = decoded.header.ro;
    unsupported_completion.ido = decoded.header.ido;
    unsupported_completion.ns = decoded.header.ns;
    unsupported_completion.requester_id = decoded.header.requester_id;
    unsupported_completion.completer_id = control.requester_id;
    unsupported_completion.tag = decoded.header.tag;
    unsupported_completion.status = CplUnsupported;
    if (decoded.config_request) begin
      unsupported_completion.byte_count = ByteCountWidth'(4);
    end else begin
      unsupported_completion.byte_count = ByteCountWidth'({decoded.header.length, 2'b00});
      unsupported_completion.lower_address = {decoded.header.address[6:2], 2'b00};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_p_hdr_valid <= 1'b0;
      rx_np_valid <= 1'b0;
      cpl_hdr_valid <= 1'b0;
      ur_valid <= 1'b0;
      posted_total <= '0;
      posted_bucket <= '0;
      rx_drop_valid <= 1'b0;
      rx_drop_class <= ClassNone;
      rx_drop_data <= '0;
      report <= '0;
    end else begin
      if (rx_p_hdr_ready) rx_p_hdr_valid <= 1'b0;
      if (rx_np_ready) rx_np_valid <= 1'b0;
      if (cpl_hdr_ready) cpl_hdr_valid <= 1'b0;
      if (ur_ready) ur_valid <= 1'b0;

      if (decoded_advance) begin
        unique case (target)
          TargetPosted: begin
            rx_p_hdr_valid <= 1'b1;
            posted_total <= posted_total + 1'b1;
            posted_bucket[decoded.header.requester_id[BucketWidth-1:0]]
                <= posted_bucket[decoded.header.requester_id[BucketWidth-1:0]] + 1'b1;
          end
          TargetNonPosted:   rx_np_valid <= 1'b1;
          TargetCompletion:  cpl_hdr_valid <= 1'b1;
          TargetUnsupported: ur_valid <= 1'b1;
          default: begin
          end
        endcase
      end

      // A dropped request never reaches a queue, so its credits come back at once
      rx_drop_valid <= decoded_advance && target inside {TargetDrop, TargetUnsupported}
          && decoded.tlp_class inside {ClassPosted, ClassNonPosted};
      rx_drop_class <= decoded.tlp_class;
      rx_drop_data <= decoded.data_units;

      report <= '0;
      if (decoded_advance && !contained) begin
        report.events[ErrMalformed] <= decoded.malformed;
        report.events[ErrUnsupportedRequest] <= !decoded.malformed && unsupported;
        report.header_valid <= decoded.malformed || unsupported;
        report.header <= decoded.raw;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (decoded_advance) begin
      unique case (target)
        TargetPosted: rx_p_hdr <= decoded.header;
        TargetNonPosted: begin
          rx_np_hdr   <= decoded.header;
          rx_np_stamp <= stamp;
        end
        TargetCompletion: begin
          cpl_hdr   <= decoded.header;
          cpl_stamp <= stamp;
        end
        TargetUnsupported: ur_hdr <= unsupported_completion;
        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Payload beats
  // ---------------------------------------------------------------------------
  logic                                     beat_valid;
  logic           [$clog2(BeatDepth+1)-1:0] beat_count;
  logic                                     beat_pop;
  ikr_wide_beat_t                           beat;
  logic                                     route_valid;
  route_e                                   route;

  ikr_fifo #(
      .item_t(route_e),
      .Depth (RouteDepth)
  ) u_routes (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(route_push),
      .push_ready(route_push_ready),
      .push_item (route_in),
      .pop_valid (route_valid),
      .pop_ready (beat_pop && beat.last),
      .pop_item  (route),
      .count     (route_count)
  );

  ikr_fifo #(
      .item_t(ikr_wide_beat_t),
      .Depth (BeatDepth)
  ) u_beats (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(tlp_beat_valid),
      .push_ready(tlp_beat_ready),
      .push_item (tlp_beat),
      .pop_valid (beat_valid),
      .pop_ready (beat_pop),
      .pop_item  (beat),
      .count     (beat_count)
  );

  assign rx_p_beat_valid = beat_valid && route_valid && (route == RoutePosted);
  assign cpl_beat_valid = beat_valid && route_valid && (route == RouteCompletion);
  assign rx_p_beat = beat;
  assign cpl_beat = beat;

  always_comb begin
    unique case (route)
      RoutePosted: beat_pop = rx_p_beat_valid && rx_p_beat_ready;
      RouteCompletion: beat_pop = cpl_beat_valid && cpl_beat_ready;
      default: beat_pop = beat_valid && route_valid;
    endcase
  end

`ifndef SYNTHESIS
  route_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) route_push |-> route_push_ready);
  posted_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_p_hdr_valid && !rx_p_hdr_ready |=> rx_p_hdr_valid && $stable(
      rx_p_hdr
  ));
  non_posted_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_np_valid && !rx_np_ready |=> rx_np_valid && $stable(
      rx_np_hdr
  ) && $stable(
      rx_np_stamp
  ));
  completion_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_hdr_valid && !cpl_hdr_ready |=> cpl_hdr_valid && $stable(
      cpl_hdr
  ) && $stable(
      cpl_stamp
  ));
  unsupported_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      ur_valid && !ur_ready |=> ur_valid && $stable(
      ur_hdr
  ));
  beats_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(beat_count) <= BeatDepth);
  beats_follow_headers :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_p_beat_valid || cpl_beat_valid) |-> route_valid);
  nothing_forwarded_when_contained :
  assert property (@(posedge clk) disable iff (!rst_n)
      contained && decoded_advance |-> target == TargetDrop);
`endif

endmodule
