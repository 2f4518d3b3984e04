// Shared types, sizes and encodings of Ikaite-RC
package ikr_pkg;

  // ---------------------------------------------------------------------------
  // Fixed widths
  // ---------------------------------------------------------------------------
  localparam int unsigned PortCount = 2;
  localparam int unsigned BeatBytes = 64;
  localparam int unsigned BeatWidth = 8 * BeatBytes;
  localparam int unsigned WideBytes = 128;
  localparam int unsigned WideWidth = 8 * WideBytes;
  localparam int unsigned AddrWidth = 64;
  localparam int unsigned AxiIdWidth = 8;
  localparam int unsigned AxiLenWidth = 8;
  localparam int unsigned ApbAddrWidth = 16;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned CyclesPerMicrosecond = 400;

  // Bifurcation: link A on lanes 0 to 3 (the x8 core), link B on lanes 4 to 7 (the x4 core)
  localparam int unsigned LinkCount = 2;  // links per port
  localparam int unsigned LinkA = 0;
  localparam int unsigned LinkB = 1;
  localparam int unsigned LinkTargetCount = PortCount * LinkCount;  // index 2 * port + link
  localparam int unsigned DmaIdWidth = AxiIdWidth + 1;  // top bit names the core

  // Flit layout
  localparam int unsigned FlitBytes = 256;
  localparam int unsigned FlitBeats = FlitBytes / BeatBytes;
  localparam int unsigned FlitTlpBytes = 236;
  localparam int unsigned FlitTlpDwords = FlitTlpBytes / 4;
  localparam int unsigned FlitControlOffset = 236;
  localparam int unsigned FlitControlBytes = 6;
  localparam int unsigned FlitCrcOffset = 242;
  localparam int unsigned FlitCrcBytes = 8;
  localparam int unsigned FlitFecOffset = 250;
  localparam int unsigned FlitFecBytes = 6;
  localparam int unsigned FlitTlpWidth = 8 * FlitTlpBytes;
  localparam int unsigned FlitWidth = 8 * FlitBytes;
  localparam int unsigned LaneCount = 8;
  localparam int unsigned LaneWidth = BeatWidth / LaneCount;
  localparam int unsigned LaneBytes = LaneWidth / 8;
  localparam int unsigned GroupCount = 2;  // four-lane PIPE groups of a port
  localparam int unsigned GroupLanes = LaneCount / GroupCount;

  // Lane test blocks, 32 bytes a lane every four cycles
  localparam int unsigned LaneBlockBytes = 32;
  localparam int unsigned LaneBlockCycles = LaneBlockBytes / LaneBytes;
  localparam int unsigned LaneBlockFieldBytes = 6;
  localparam int unsigned LaneBlockCrcOffset = 28;
  localparam logic [31:0] LaneCrcPolynomial = 32'h04C1_1DB7;
  localparam logic [31:0] LaneCrcInit = 32'hFFFF_FFFF;
  localparam int unsigned LaneGoodBlocks = 8;  // consecutive good blocks that make a lane good
  localparam int unsigned LaneLossCycles = 4;

  // CRC-64 over flit bytes 0..241, most significant bit of each byte first
  localparam logic [63:0] CrcPolynomial = 64'h42F0_E1EB_A9EA_3693;
  localparam logic [63:0] CrcInit = 64'hFFFF_FFFF_FFFF_FFFF;

  // RS(255,253) over GF(2^8), roots alpha^0 and alpha^1, alpha = 2
  localparam logic [8:0] GfPolynomial = 9'h11D;
  localparam int unsigned FecCodewords = 3;

  // Sequence space and windows
  localparam int unsigned SeqWidth = 8;
  localparam int unsigned NakOffsetWidth = 5;
  localparam int unsigned HeaderCreditWidth = 8;
  localparam int unsigned DataCreditWidth = 12;
  localparam int unsigned CreditUnitBytes = 16;

  // TLP sizes
  localparam int unsigned MaxPayloadBytes = 512;
  localparam int unsigned LengthWidth = 10;
  localparam int unsigned ByteCountWidth = 12;
  localparam int unsigned TagWidth = 8;
  localparam int unsigned IdWidth = 16;
  localparam int unsigned HeaderBytes = 16;
  localparam int unsigned HeaderWidth = 8 * HeaderBytes;
  localparam int unsigned ReadCompletionBoundary = 64;

  // Inbound ordering buckets, indexed by the low bits of the requester ID
  localparam int unsigned BucketCount = 8;
  localparam int unsigned BucketWidth = $clog2(BucketCount);
  localparam int unsigned StampWidth = 16;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  typedef struct packed {
    bit          fec_enable;
    bit          selective_replay;
    int unsigned replay_depth;          // flits
    int unsigned hold_depth;            // flits, 0 in a build without selective replay
    int unsigned tag_count;
    int unsigned tx_p_headers;
    int unsigned tx_np_headers;
    int unsigned tx_cpl_headers;
    int unsigned rx_p_headers;
    int unsigned rx_np_headers;
    int unsigned tx_p_payload_bytes;
    int unsigned tx_cpl_payload_bytes;
    int unsigned rx_p_payload_bytes;
    int unsigned cpl_buffer_bytes;
    int unsigned host_reads;            // outstanding host reads, both ports
    int unsigned host_reads_per_port;
    int unsigned host_beats_per_port;
    int unsigned host_writes_per_port;
    int unsigned dma_reads;             // outstanding master reads per port
    int unsigned dma_writes;            // outstanding master writes per port
    logic [LaneCount-1:0] lanes_present;  // lanes the core has at all
  } ikr_cfg_t;

  localparam ikr_cfg_t IkrDefaultCfg = '{
      fec_enable: 1'b1,
      selective_replay: 1'b1,
      replay_depth: 128,
      hold_depth: 32,
      tag_count: 256,
      tx_p_headers: 32,
      tx_np_headers: 32,
      tx_cpl_headers: 64,
      rx_p_headers: 64,
      rx_np_headers: 32,
      tx_p_payload_bytes: 8192,
      tx_cpl_payload_bytes: 32768,
      rx_p_payload_bytes: 32768,
      cpl_buffer_bytes: 32768,
      host_reads: 64,
      host_reads_per_port: 32,
      host_beats_per_port: 512,
      host_writes_per_port: 64,
      dma_reads: 128,
      dma_writes: 64,
      lanes_present: 8'hFF
  };

  // FEC and selective replay left out; the hold buffer becomes a two-flit FIFO
  function automatic ikr_cfg_t ikr_lite_cfg(ikr_cfg_t base);
    ikr_cfg_t cfg = base;
    cfg.fec_enable = 1'b0;
    cfg.selective_replay = 1'b0;
    cfg.hold_depth = 2;
    return cfg;
  endfunction

  // Layout build: one port with a reduced replay depth
  function automatic ikr_cfg_t ikr_layout_cfg(ikr_cfg_t base);
    ikr_cfg_t cfg = base;
    cfg.replay_depth = 32;
    return cfg;
  endfunction

  // x4 core of a port: the link B stack, with half the replay depth, tags and buffers of the x8
  // core and the host figures a bifurcated port gives each link. The hold buffer keeps its depth.
  function automatic ikr_cfg_t ikr_x4_cfg(ikr_cfg_t base);
    ikr_cfg_t cfg = base;
    cfg.replay_depth = base.replay_depth / 2;
    cfg.tag_count = base.tag_count / 2;
    cfg.tx_p_payload_bytes = base.tx_p_payload_bytes / 2;
    cfg.tx_cpl_payload_bytes = base.tx_cpl_payload_bytes / 2;
    cfg.rx_p_payload_bytes = base.rx_p_payload_bytes / 2;
    cfg.cpl_buffer_bytes = base.cpl_buffer_bytes / 2;
    cfg.host_reads_per_port = base.host_reads_per_port / 2;
    cfg.host_beats_per_port = base.host_beats_per_port / 2;
    cfg.host_writes_per_port = base.host_writes_per_port / 2;
    cfg.lanes_present = base.lanes_present & 8'h0F;
    return cfg;
  endfunction

  localparam ikr_cfg_t IkrLiteCfg = ikr_lite_cfg(IkrDefaultCfg);
  localparam ikr_cfg_t IkrLayoutCfg = ikr_layout_cfg(IkrDefaultCfg);

  // ---------------------------------------------------------------------------
  // AXI4
  // ---------------------------------------------------------------------------
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExokay = 2'b01;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;
  localparam logic [1:0] AxiBurstFixed = 2'b00;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiBurstWrap = 2'b10;

  typedef struct packed {
    logic [AxiIdWidth-1:0]  id;
    logic [AddrWidth-1:0]   addr;
    logic [AxiLenWidth-1:0] len;
    logic [2:0]             size;
    logic [1:0]             burst;
    logic                   lock;
    logic [3:0]             cache;
    logic [2:0]             prot;
    logic [3:0]             qos;
    logic [3:0]             region;
  } ikr_axi_ax_t;

  typedef struct packed {
    logic [BeatWidth-1:0] data;
    logic [BeatBytes-1:0] strb;
    logic                 last;
  } ikr_axi_w_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [1:0]            resp;
  } ikr_axi_b_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [BeatWidth-1:0]  data;
    logic [1:0]            resp;
    logic                  last;
  } ikr_axi_r_t;

  typedef struct packed {
    ikr_axi_ax_t aw;
    logic        aw_valid;
    ikr_axi_w_t  w;
    logic        w_valid;
    logic        b_ready;
    ikr_axi_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } ikr_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    ikr_axi_b_t b;
    logic       b_valid;
    logic       ar_ready;
    ikr_axi_r_t r;
    logic       r_valid;
  } ikr_axi_resp_t;

  // Port DMA master, one ID bit wider than a core's master: the top bit names the core
  typedef struct packed {
    logic [DmaIdWidth-1:0]  id;
    logic [AddrWidth-1:0]   addr;
    logic [AxiLenWidth-1:0] len;
    logic [2:0]             size;
    logic [1:0]             burst;
    logic                   lock;
    logic [3:0]             cache;
    logic [2:0]             prot;
    logic [3:0]             qos;
    logic [3:0]             region;
  } ikr_dma_ax_t;

  typedef struct packed {
    logic [DmaIdWidth-1:0] id;
    logic [1:0]            resp;
  } ikr_dma_b_t;

  typedef struct packed {
    logic [DmaIdWidth-1:0] id;
    logic [BeatWidth-1:0]  data;
    logic [1:0]            resp;
    logic                  last;
  } ikr_dma_r_t;

  typedef struct packed {
    ikr_dma_ax_t aw;
    logic        aw_valid;
    ikr_axi_w_t  w;
    logic        w_valid;
    logic        b_ready;
    ikr_dma_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } ikr_dma_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    ikr_dma_b_t b;
    logic       b_valid;
    logic       ar_ready;
    ikr_dma_r_t r;
    logic       r_valid;
  } ikr_dma_resp_t;

  // ---------------------------------------------------------------------------
  // Link width and lane groups
  // ---------------------------------------------------------------------------
  // Code is log2 of the lane count; a group of w lanes starts at lane w * group
  typedef enum logic [1:0] {
    WidthNone = 2'd0,
    WidthX2   = 2'd1,
    WidthX4   = 2'd2,
    WidthX8   = 2'd3
  } ikr_width_e;

  localparam int unsigned GroupWidth = 2;
  localparam int unsigned LaneMaskWidth = LaneCount;

  typedef logic [LaneMaskWidth-1:0] ikr_lane_mask_t;

  typedef enum logic [7:0] {
    LaneBlockLt0 = 8'hC0,
    LaneBlockLt1 = 8'hC1,
    LaneBlockLt2 = 8'hC2
  } ikr_lane_block_kind_e;

  // Lane test block bytes 0..5; byte 0 is the most significant
  typedef struct packed {
    ikr_lane_block_kind_e kind;
    logic [7:0]           lane;
    logic [7:0]           link_number;
    ikr_lane_mask_t       mask;
    logic [7:0]           width_cap;  // lane count 8, 4 or 2
    logic [6:0]           reserved;
    logic                 long_test;
  } ikr_lane_block_t;

  typedef struct packed {
    ikr_width_e            width;
    logic [GroupWidth-1:0] group;
  } ikr_lane_choice_t;

  function automatic int unsigned ikr_width_lanes(ikr_width_e width);
    return (width == WidthNone) ? 0 : (1 << width);
  endfunction

  function automatic ikr_width_e ikr_lanes_width(logic [7:0] lanes);
    unique case (lanes)
      8'd8: return WidthX8;
      8'd4: return WidthX4;
      8'd2: return WidthX2;
      default: return WidthNone;
    endcase
  endfunction

  // Cycles of one flit at a width
  function automatic int unsigned ikr_flit_cycles(ikr_width_e width);
    unique case (width)
      WidthX4: return 2 * FlitBeats;
      WidthX2: return 4 * FlitBeats;
      default: return FlitBeats;
    endcase
  endfunction

  function automatic ikr_lane_mask_t ikr_group_mask(ikr_lane_choice_t choice);
    unique case (choice.width)
      WidthX8: return '1;
      WidthX4: return ikr_lane_mask_t'(8'h0F << (4 * choice.group[0]));
      WidthX2: return ikr_lane_mask_t'(8'h03 << (2 * choice.group));
      default: return '0;
    endcase
  endfunction

  // Widest group of lanes good in both frozen masks within both caps, lowest group among equals
  function automatic ikr_lane_choice_t ikr_width_decision(ikr_lane_mask_t own_mask,
                                                          ikr_width_e own_cap,
                                                          ikr_lane_mask_t partner_mask,
                                                          ikr_width_e partner_cap);
    ikr_lane_mask_t usable;
    ikr_width_e cap;
    ikr_lane_choice_t choice;
    usable = own_mask & partner_mask;
    cap = (own_cap < partner_cap) ? own_cap : partner_cap;
    choice = '{width: WidthNone, group: '0};
    for (int group = 3; group >= 0; group--) begin
      if (cap >= WidthX2 && (usable[2*group+:2] == 2'b11)) begin
        choice = '{width: WidthX2, group: 2'(group)};
      end
    end
    for (int group = 1; group >= 0; group--) begin
      if (cap >= WidthX4 && (usable[4*group+:4] == 4'hF)) begin
        choice = '{width: WidthX4, group: 2'(group)};
      end
    end
    if (cap >= WidthX8 && usable == '1) begin
      choice = '{width: WidthX8, group: '0};
    end
    return choice;
  endfunction

  // Corrected byte positions of one flit that passed its CRC, one per codeword
  typedef struct packed {
    logic [FecCodewords-1:0]      valid;
    logic [FecCodewords-1:0][7:0] position;  // flit byte 0..255
  } ikr_fec_fix_t;

  // ---------------------------------------------------------------------------
  // PIPE of one link core, one framing for all its lanes; at x8 flit byte i travels on lane
  // i mod 8
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [BeatWidth-1:0] data;
    logic                 data_valid;
    logic                 start_flit;
    logic                 elec_idle;
    logic [1:0]           power_down;
    logic                 phy_reset_n;
  } ikr_link_pipe_tx_t;

  typedef struct packed {
    logic [BeatWidth-1:0] data;
    logic                 data_valid;
    logic                 start_flit;
    logic [LaneCount-1:0] valid;       // per-lane lock
    logic [LaneCount-1:0] elec_idle;
    logic                 phy_status;
  } ikr_link_pipe_rx_t;

  // ---------------------------------------------------------------------------
  // PIPE of one port, framing and PHY control per four-lane group
  // ---------------------------------------------------------------------------
  typedef enum logic {
    ModeX8         = 1'b0,
    ModeBifurcated = 1'b1
  } ikr_port_mode_e;

  typedef struct packed {
    logic [BeatWidth-1:0]       data;
    logic [GroupCount-1:0]      data_valid;
    logic [GroupCount-1:0]      start_flit;
    logic [GroupCount-1:0]      elec_idle;
    logic [GroupCount-1:0][1:0] power_down;
    logic [GroupCount-1:0]      phy_reset_n;
    ikr_port_mode_e             mode;        // static while both links are disabled
  } ikr_pipe_tx_t;

  typedef struct packed {
    logic [BeatWidth-1:0]  data;
    logic [GroupCount-1:0] data_valid;
    logic [GroupCount-1:0] start_flit;
    logic [LaneCount-1:0]  valid;       // per-lane lock
    logic [LaneCount-1:0]  elec_idle;
    logic [GroupCount-1:0] phy_status;
  } ikr_pipe_rx_t;

  localparam logic [1:0] PipePowerOn = 2'd0;
  localparam logic [1:0] PipePowerOff = 2'd3;

  // ---------------------------------------------------------------------------
  // TLP header, decoded form used between transaction units
  // ---------------------------------------------------------------------------
  // Wire format and type byte (DW0 bits 31:24); bit 6 marks a payload
  typedef enum logic [7:0] {
    TlpNop   = 8'h00,
    TlpMrd32 = 8'h01,
    TlpMrd64 = 8'h02,
    TlpCfgRd = 8'h04,
    TlpCpl   = 8'h0A,
    TlpMwr32 = 8'h41,
    TlpMwr64 = 8'h42,
    TlpCfgWr = 8'h44,
    TlpCplD  = 8'h4A
  } ikr_tlp_type_e;

  typedef enum logic [2:0] {
    KindMemRead  = 3'd0,
    KindMemWrite = 3'd1,
    KindCfgRead  = 3'd2,
    KindCfgWrite = 3'd3,
    KindCpl      = 3'd4,
    KindCplData  = 3'd5
  } ikr_tlp_kind_e;

  typedef enum logic [1:0] {
    ClassPosted    = 2'd0,
    ClassNonPosted = 2'd1,
    ClassCpl       = 2'd2,
    ClassNone      = 2'd3
  } ikr_class_e;

  typedef enum logic [2:0] {
    CplSuccess     = 3'd0,
    CplUnsupported = 3'd1,
    CplAbort       = 3'd4
  } ikr_cpl_status_e;

  typedef struct packed {
    ikr_tlp_kind_e kind;
    logic ro;
    logic ido;
    logic ns;
    logic [LengthWidth-1:0] length;  // payload DW, 0 encodes 1024
    logic [IdWidth-1:0] requester_id;
    logic [IdWidth-1:0] completer_id;
    logic [TagWidth-1:0] tag;
    logic [AddrWidth-1:0] address;  // byte address; configuration: bus, device, function, register
    logic [3:0] first_be;
    logic [3:0] last_be;
    ikr_cpl_status_e status;
    logic [ByteCountWidth-1:0] byte_count;
    logic [6:0] lower_address;
  } ikr_tlp_hdr_t;

  // Payload beat, packed from byte 0 of the first beat
  typedef struct packed {
    logic [BeatWidth-1:0]       data;
    logic [$clog2(BeatBytes):0] bytes;  // valid bytes in this beat, 1..64
    logic                       first;
    logic                       last;
  } ikr_beat_t;

  // Receive path beat, twice as wide
  typedef struct packed {
    logic [WideWidth-1:0]       data;
    logic [$clog2(WideBytes):0] bytes;
    logic                       first;
    logic                       last;
  } ikr_wide_beat_t;

  // Inbound ordering stamp: posted TLPs received before this one
  typedef struct packed {
    logic [StampWidth-1:0]  total;
    logic [StampWidth-1:0]  bucket_count;
    logic [BucketWidth-1:0] bucket;
  } ikr_stamp_t;

  function automatic ikr_class_e ikr_kind_class(ikr_tlp_kind_e kind);
    unique case (kind)
      KindMemWrite: return ClassPosted;
      KindMemRead, KindCfgRead, KindCfgWrite: return ClassNonPosted;
      default: return ClassCpl;
    endcase
  endfunction

  function automatic logic ikr_kind_has_data(ikr_tlp_kind_e kind);
    return kind inside {KindMemWrite, KindCfgWrite, KindCplData};
  endfunction


  // ---------------------------------------------------------------------------
  // Host requests waiting for completions
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    WaitMemRead  = 2'd0,
    WaitCfgRead  = 2'd1,
    WaitCfgWrite = 2'd2
  } ikr_wait_kind_e;

  // Tag request from the host bridge; the tag is granted with ready
  typedef struct packed {
    ikr_wait_kind_e            kind;
    logic [LengthWidth-1:0]    length;         // DW expected, 0 for a configuration write
    logic [ByteCountWidth-1:0] byte_count;     // bytes the completer returns
    logic [6:0]                lower_address;
    logic                      ro;
    logic                      ido;
  } ikr_tag_request_t;

  // Completion data back to the host bridge, in tag grant order
  typedef struct packed {
    ikr_beat_t           beat;
    logic                error;  // SLVERR for the whole request
    logic [TagWidth-1:0] tag;
  } ikr_host_return_t;

  // ---------------------------------------------------------------------------
  // Flit link control, bytes 236..241, byte 236 holds bits 47:40
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    FlitNop      = 2'd0,
    FlitPayload  = 2'd1,
    FlitTraining = 2'd2,
    FlitReserved = 2'd3
  } ikr_flit_type_e;

  typedef enum logic [1:0] {
    NakNone      = 2'd0,
    NakSelective = 2'd1,
    NakGoBackN   = 2'd2,
    NakRepeat    = 2'd3
  } ikr_nak_kind_e;

  typedef struct packed {
    ikr_flit_type_e               flit_type;
    logic [SeqWidth-1:0]          sequence_number;
    logic [SeqWidth-1:0]          ack;
    ikr_nak_kind_e                nak_kind;
    logic [NakOffsetWidth-1:0]    nak_offset;
    ikr_class_e                   credit_class;
    logic [HeaderCreditWidth-1:0] header_limit;
    logic [DataCreditWidth-1:0]   data_limit;
    logic                         reserved;
  } ikr_link_control_t;

  // Credits for one class; zero initial credit means infinite
  typedef struct packed {
    logic [HeaderCreditWidth-1:0] header;
    logic [DataCreditWidth-1:0]   data;
  } ikr_credit_t;

  // ---------------------------------------------------------------------------
  // Training flits, carried in the TLP region bytes 0..15
  // ---------------------------------------------------------------------------
  typedef enum logic [7:0] {
    TrainingTs1 = 8'h01,
    TrainingTs2 = 8'h02
  } ikr_training_kind_e;

  typedef struct packed {
    logic from_detect;  // sender trained from detect, its sequence state is new
    logic disable_link;
    logic hot_reset;
    logic [4:0] reserved;
  } ikr_training_control_t;

  typedef struct packed {
    ikr_training_kind_e    kind;
    logic [7:0]            link_number;
    logic [7:0]            lane_count;
    ikr_training_control_t control;
    ikr_credit_t           posted;
    ikr_credit_t           non_posted;
    ikr_credit_t           completion;
  } ikr_training_set_t;

  // ---------------------------------------------------------------------------
  // Link state
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    LinkDetect   = 3'd0,
    LinkPolling  = 3'd1,
    LinkConfig   = 3'd2,
    LinkL0       = 3'd3,
    LinkRecovery = 3'd4,
    LinkDisabled = 3'd5
  } ikr_link_state_e;

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  typedef enum int unsigned {
    ErrMalformed          = 0,
    ErrUnexpectedCpl      = 1,
    ErrCplLength          = 2,
    ErrCplStatus          = 3,
    ErrCplTimeout         = 4,
    ErrCreditOverflow     = 5,
    ErrCreditStarvation   = 6,
    ErrCplFlood           = 7,
    ErrAdmissionTimeout   = 8,
    ErrUnsupportedRequest = 9,
    ErrSurpriseDown       = 10,
    ErrFecCorrected       = 11,
    ErrFlitUncorrectable  = 12,
    ErrReplay             = 13,
    ErrRecovery           = 14,
    ErrReplayStall        = 15,
    ErrWidthChange        = 16
  } ikr_error_e;

  localparam int unsigned ErrorCount = 17;

  typedef enum logic [1:0] {
    SeverityCorrectable   = 2'd0,
    SeverityAdvisory      = 2'd1,
    SeverityNonFatal      = 2'd2,
    SeverityUncorrectable = 2'd3
  } ikr_severity_e;

  // Error report from one unit: event pulses and the header of a failing TLP
  typedef struct packed {
    logic [ErrorCount-1:0]  events;
    logic                   header_valid;
    logic [HeaderWidth-1:0] header;
  } ikr_error_report_t;

  // ---------------------------------------------------------------------------
  // Register file to port, and port to register file
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic enable;  // train the link
    logic soft_reset;  // hold the port in reset
    logic disable_link;
    logic release_port;  // pulse, leave containment once quiesced
    logic [2:0] max_payload;  // 128 << value bytes
    logic [2:0] max_read_request;  // 128 << value bytes
    logic [IdWidth-1:0] requester_id;
    logic [7:0] link_number;
    logic [AddrWidth-1:0] dma_base;  // inbound window, inclusive
    logic [AddrWidth-1:0] dma_limit;
    logic [AddrWidth-1:0] msi_base;
    logic [AddrWidth-1:0] msi_limit;
    logic write_fence;  // wait for earlier B before each non-RO write
    logic [15:0] cpl_timeout_us;  // 50..50000
    logic [15:0] starvation_timeout_us;
    logic [15:0] ack_timeout;  // cycles
    logic [15:0] nak_timeout;  // cycles
    logic [7:0] nak_repeat;  // cycles, 0 for no repeat NAK
    logic [15:0] recovery_timeout;  // cycles
    logic [7:0] recovery_run;  // consecutive uncorrectable flits
    logic [15:0] flood_limit;  // unexpected completions per microsecond window
    logic [ErrorCount-1:0] error_mask;
    logic [2*ErrorCount-1:0] error_severity;
    logic [ErrorCount-1:0] error_clear;  // pulse, write one to clear status
    logic header_log_clear;  // pulse
    ikr_width_e max_width;  // never WidthNone
    logic repair_enable;
    logic [15:0] repair_time_us;
    logic [15:0] lane_error_limit;  // corrected symbols of one lane in a window, 0 off
    logic [15:0] lane_error_window_us;
    logic [3:0] run_recovery_limit;  // run-started recoveries before a long lane test, 0 off
    logic [15:0] run_recovery_window_us;
    logic [7:0] stable_blocks;  // unchanged receive mask before a freeze
    logic retrain;  // pulse
    logic lane_counts_clear;  // pulse
  } ikr_port_control_t;

  typedef struct packed {
    ikr_link_state_e             link_state;
    logic                        link_up;
    logic                        contained;
    logic                        quiesced;
    logic [ErrorCount-1:0]       error_status;
    logic                        header_log_valid;
    logic [HeaderWidth-1:0]      header_log;
    logic [ErrorCount-1:0][15:0] error_counters;
    logic [31:0]                 posted_dropped;
    ikr_credit_t                 partner_posted;
    ikr_credit_t                 partner_non_posted;
    ikr_credit_t                 partner_completion;
    logic [SeqWidth-1:0]         replay_acked;        // A
    logic [SeqWidth-1:0]         replay_next;         // S
    logic [SeqWidth-1:0]         receive_expected;    // E
    logic [15:0]                 round_trip;          // cycles, largest since entering L0
    ikr_width_e                  width;
    logic [GroupWidth-1:0]       group;
    ikr_width_e                  old_width;           // before the last width change
    logic                        lane_test;
    logic                        long_test;
    ikr_lane_mask_t              receive_mask;        // frozen in the last lane test
    ikr_lane_mask_t              partner_mask;
    ikr_lane_mask_t              bad_lanes;           // marked bad for corrected symbols
    logic [LaneCount-1:0][15:0]  lane_corrected;
  } ikr_port_status_t;

  // Global decode for the host slave, link targets indexed 2 * port + link
  typedef struct packed {
    logic [LinkTargetCount-1:0][AddrWidth-1:0] mmio_base;
    logic [LinkTargetCount-1:0][AddrWidth-1:0] mmio_limit;
    logic [AddrWidth-1:0]                      config_base;        // link A, 512 MB, bit 28 port
    logic [AddrWidth-1:0]                      config_b_base;      // link B, the same layout
    logic [15:0]                               admission_timeout;  // cycles
  } ikr_host_control_t;

  // Mode command from the register file to a port's lane steering
  typedef struct packed {
    logic           valid;  // pulse
    ikr_port_mode_e mode;
  } ikr_mode_command_t;

endpackage
