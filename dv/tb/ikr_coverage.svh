// Functional coverage of the top-level tests, sampled at the ports and the link partners

// Lint sees the covergroups' generated members as hidden and unused, and the port snapshots are
// read only in part.
// verilator lint_off VARHIDDEN
// verilator lint_off UNUSEDSIGNAL
class ikr_coverage extends ikr_partner_observer;
  // Coverpoint values are bin indices; the names below give the bins in index order
  localparam int unsigned HostMwr = 0;
  localparam int unsigned HostMrd = 1;
  localparam int unsigned HostCfgRd = 2;
  localparam int unsigned HostCfgWr = 3;
  localparam int unsigned DmaWrite = 0;
  localparam int unsigned DmaMsi = 1;
  localparam int unsigned DmaRead = 2;
  localparam int unsigned AxiAddress = 0;
  localparam int unsigned AxiData = 1;
  localparam int unsigned ToDesign = 0;
  localparam int unsigned ToPartner = 1;
  localparam int unsigned FromWire = 0;
  localparam int unsigned FromRegister = 1;
  localparam int unsigned FlitNopBin = 0;
  localparam int unsigned FlitPayloadBin = 1;
  localparam int unsigned FlitTrainingBin = 2;
  localparam int unsigned FlitLostBin = 3;
  localparam int unsigned ContainContained = 0;
  localparam int unsigned ContainQuiesced = 1;
  localparam int unsigned ContainHeaderLog = 2;
  localparam int unsigned ContainRelease = 3;
  localparam int unsigned ContainReleaseEarly = 4;
  localparam int unsigned ContainReleased = 5;
  localparam int unsigned ResetRstN = 0;
  localparam int unsigned ResetPresetn = 1;
  localparam int unsigned ResetSoft = 2;
  localparam int unsigned NoState = 7;
  localparam int unsigned LaneWidthSample = 0;
  localparam int unsigned LaneGroupSample = 1;
  localparam int unsigned LaneTriggerSample = 2;
  localparam int unsigned LaneOutcomeSample = 3;
  localparam int unsigned TriggerLaneLost = 0;
  localparam int unsigned TriggerAllLost = 1;
  localparam int unsigned TriggerPartnerLt1 = 2;
  localparam int unsigned TriggerLaneMarked = 3;
  localparam int unsigned TriggerTestFailed = 4;
  localparam int unsigned TriggerRepair = 5;
  localparam int unsigned TriggerRetrain = 6;
  localparam int unsigned TriggerMaxWidth = 7;
  localparam int unsigned TriggerLockStep = 8;
  localparam int unsigned OutcomeLongTest = 3;
  localparam int unsigned OutcomeRestartLt1 = 4;
  localparam int unsigned TxIdle = 0;
  localparam int unsigned TxFlits = 1;
  localparam int unsigned TxLt1 = 2;
  localparam int unsigned TxLt2 = 3;
  localparam bit [15:0] PortCommand = 16'h004;
  localparam bit [15:0] PortErrorCount = 16'h080;
  localparam bit [15:0] PortLaneCommand = 16'h0CC;
  localparam bit [15:0] PortLaneStatus = 16'h0DC;
  localparam int unsigned LostCycles = 4;
  localparam int unsigned BifTrafficSample = 0;
  localparam int unsigned BifModeChangeSample = 1;
  localparam int unsigned BifMismatchSample = 2;
  localparam int unsigned BifRefusalSample = 3;
  localparam int unsigned BifDrainSample = 4;
  localparam int unsigned MismatchX8Board = 0;
  localparam int unsigned MismatchTwoX4Board = 1;
  localparam int unsigned MismatchGroupLate = 2;
  localparam int unsigned MismatchLowLanesLost = 3;
  localparam int unsigned RefusedLinkActive = 0;
  localparam int unsigned RefusedOutstanding = 1;
  localparam int unsigned RefusedBoth = 2;
  localparam int unsigned NoRefusal = 3;
  localparam int unsigned DrainWrite = 0;
  localparam int unsigned DrainRead = 2;
  localparam bit [15:0] PortModeOffset = 16'h0F0;
  localparam bit [31:0] ModeCommandBit = 32'h0000_0010;
  localparam bit [31:0] ModeRefusedBit = 32'h0000_0100;
  localparam bit [31:0] ControlEnableBit = 32'h0000_0001;
  localparam bit [31:0] ControlDisableBit = 32'h0000_0004;
  localparam bit [AddrWidth-1:0] ConfigSize = 64'h2000_0000;

  // A cause counts for a lane test that begins at most this many cycles after it
  localparam longint unsigned TriggerWindow = 400;
  localparam longint unsigned ResetWindow = 1000;

  // The lock step limit of the Link training and recovery chapter, and how early its lane test may
  // show at the PIPE. The first TS1 leaves a few cycles after the design enters the lock step.
  localparam longint unsigned LockStepCycles = 2048;
  localparam longint unsigned LockStepEarly = 16;

  // An R beat in the first cycles after a soft reset write may still reach the core
  localparam longint unsigned ResetReachCycles = 8;

  localparam bit [31:0] ControlSoftReset = 32'h0000_0002;
  localparam bit [31:0] CommandRelease = 32'h0000_0001;

  ikr_env env;
  static ikr_coverage current;

  // Own tally of the same bins, since the coverage query of one simulator returns 0
  string group_order[$];
  string group_keys[string][$];
  string point_bins[string][$];
  bit bin_hit[string];
  int unsigned group_hits[string];

  // Port state the monitors keep
  int unsigned wire_state[PortCount];
  int unsigned register_state[PortCount];
  bit [SeqWidth-1:0] last_payload[PortCount];
  bit payload_seen[PortCount];
  int unsigned cpl_count[2][bit [IdWidth+TagWidth-1:0]];
  bit [31:0] control_written[PortCount];
  bit [AddrWidth-1:0] msi_base[PortCount];
  bit [AddrWidth-1:0] msi_limit[PortCount];
  bit contained[PortCount];
  bit quiesced[PortCount];
  bit release_pending[PortCount];
  bit hold_rst_n;
  bit hold_presetn;

  // Lane state the PIPE lanes, the partners and the register reads show
  int unsigned tx_mode[PortCount];
  int unsigned tx_lanes[PortCount];
  int unsigned rx_lost_cycles[PortCount][LaneCount];
  bit some_lost_seen[PortCount];
  longint unsigned some_lost_at[PortCount];
  bit all_lost_seen[PortCount];
  bit retrain_pending[PortCount];
  longint unsigned retrain_at[PortCount];
  bit [7:0] test_cap[PortCount];
  bit [7:0] design_view[PortCount];
  bit long_seen[PortCount];
  longint unsigned soft_reset_at[PortCount];
  bit [7:0] bad_lanes_read[PortCount];
  int unsigned l0_index[PortCount];
  longint unsigned flits_since[PortCount];
  bit lock_step_only[PortCount];
  bit low_lanes_lost[PortCount];

  // Bifurcation state the PIPE mode, the DMA masters and the APB writes of every link block show
  ikr_port_mode_e pipe_mode[PortCount];
  bit bifurcated_traffic[PortCount][LinkCount];
  int unsigned dma_reads_open[PortCount][LinkCount];
  int unsigned dma_writes_open[PortCount][LinkCount];
  int unsigned w_owed[PortCount][LinkCount];
  int unsigned w_burst_core[PortCount][$];
  int unsigned w_burst_beats[PortCount][$];
  bit write_drain_armed[PortCount][LinkCount];
  bit read_drain_armed[PortCount][LinkCount];
  longint unsigned core_reset_at[PortCount][LinkCount];
  bit [31:0] link_control[LinkTargetCount];
  bit state_read_off[LinkTargetCount];
  bit traffic_marked[PortCount];
  bit refused_clear[PortCount];
  int unsigned refusal_pending[PortCount];

  covergroup host_request_cg with function sample (
      int unsigned kind_index,
      int unsigned size_index,
      int unsigned start_index,
      int unsigned enables_index
  );
    kind: coverpoint kind_index {
      bins mwr = {HostMwr};
      bins mrd = {HostMrd};
      bins cfgrd = {HostCfgRd};
      bins cfgwr = {HostCfgWr};
    }
    write_size: coverpoint size_index iff (kind_index == HostMwr) {
      bins bytes_1 = {0};
      bins bytes_2_3 = {1};
      bins bytes_4 = {2};
      bins bytes_5_15 = {3};
      bins bytes_16_63 = {4};
      bins bytes_64 = {5};
      bins bytes_65_127 = {6};
      bins bytes_128_255 = {7};
      bins bytes_256_511 = {8};
      bins bytes_512 = {9};
    }
    read_size: coverpoint size_index iff (kind_index == HostMrd) {
      bins bytes_1 = {0};
      bins bytes_2_3 = {1};
      bins bytes_4 = {2};
      bins bytes_5_15 = {3};
      bins bytes_16_63 = {4};
      bins bytes_64 = {5};
      bins bytes_65_127 = {6};
      bins bytes_128_255 = {7};
      bins bytes_256_511 = {8};
      bins bytes_512 = {9};
    }
    start_offset: coverpoint start_index iff (kind_index inside {HostMwr, HostMrd}) {
      bins beat_aligned = {0};
      bins dword_aligned = {1};
      bins byte_1 = {2};
      bins byte_2 = {3};
      bins byte_3 = {4};
    }
    enables: coverpoint enables_index iff (kind_index inside {HostMwr, HostMrd}) {
      bins full = {0}; bins sparse = {1};
    }
  endgroup

  covergroup host_axi_cg with function sample (
      int unsigned sample_kind,
      int unsigned direction_index,
      int unsigned window_index,
      int unsigned beats_index,
      int unsigned offset_index,
      int unsigned strobe_index
  );
    direction: coverpoint direction_index iff (sample_kind == AxiAddress) {
      bins write = {0}; bins read = {1};
    }
    window: coverpoint window_index iff (sample_kind == AxiAddress) {
      bins mmio_0 = {0}; bins mmio_1 = {1}; bins config_space = {2}; bins outside = {3};
    }
    beats: coverpoint beats_index iff (sample_kind == AxiAddress) {
      bins beats_1 = {0};
      bins beats_2_4 = {1};
      bins beats_5_8 = {2};
      bins beats_9_16 = {3};
      bins beats_17_up = {4};
    }
    offset: coverpoint offset_index iff (sample_kind == AxiAddress) {
      bins beat_aligned = {0}; bins dword_aligned = {1}; bins unaligned = {2};
    }
    strobe: coverpoint strobe_index iff (sample_kind == AxiData) {
      bins full = {0}; bins contiguous = {1}; bins sparse = {2}; bins empty = {3};
    }
    direction_window: cross direction, window;
  endgroup

  covergroup dma_cg with function sample (
      int unsigned kind_index,
      int unsigned size_index,
      int unsigned ro_index,
      int unsigned ido_index
  );
    kind: coverpoint kind_index {
      bins write = {DmaWrite}; bins msi = {DmaMsi}; bins read = {DmaRead};
    }
    size: coverpoint size_index {
      bins bytes_1 = {0};
      bins bytes_2_3 = {1};
      bins bytes_4 = {2};
      bins bytes_5_15 = {3};
      bins bytes_16_63 = {4};
      bins bytes_64 = {5};
      bins bytes_65_127 = {6};
      bins bytes_128_255 = {7};
      bins bytes_256_511 = {8};
      bins bytes_512 = {9};
    }
    ro: coverpoint ro_index {bins off = {0}; bins on = {1};}
    ido: coverpoint ido_index {bins off = {0}; bins on = {1};}
    kind_ro: cross kind, ro;
    kind_ido: cross kind, ido;
  endgroup

  covergroup completion_cg with function sample (
      int unsigned direction_index, int unsigned status_index, int unsigned count_index
  );
    direction: coverpoint direction_index {
      bins to_design = {ToDesign}; bins to_partner = {ToPartner};
    }
    status: coverpoint status_index {bins success = {0}; bins unsupported = {1}; bins abort = {2};}
    count: coverpoint count_index {
      bins one = {0};
      bins two = {1};
      bins three_four = {2};
      bins five_eight = {3};
      bins nine_up = {4};
    }
    direction_status: cross direction, status;
    direction_count: cross direction, count;
  endgroup

  covergroup flit_cg with function sample (
      int unsigned flit_type_index,
      int unsigned nak_index,
      int unsigned credit_index,
      int unsigned sequence_bin_index,
      int unsigned fec_index
  );
    flit_type: coverpoint flit_type_index {
      bins nop = {FlitNopBin};
      bins payload = {FlitPayloadBin};
      bins training = {FlitTrainingBin};
      bins lost = {FlitLostBin};
    }
    nak: coverpoint nak_index iff (flit_type_index inside {FlitNopBin, FlitPayloadBin}) {
      bins none = {NakNone}; bins selective = {NakSelective}; bins go_back_n = {NakGoBackN};
    }
    credit: coverpoint credit_index iff (flit_type_index inside {FlitNopBin, FlitPayloadBin}) {
      bins posted = {ClassPosted};
      bins non_posted = {ClassNonPosted};
      bins completion = {ClassCpl};
      bins none = {ClassNone};
    }
    sequence_number: coverpoint sequence_bin_index iff (flit_type_index == FlitPayloadBin) {
      bins low_half = {0}; bins high_half = {1}; bins wrap = {2};
    }
    fec: coverpoint fec_index iff (flit_type_index != FlitLostBin) {
      bins clean = {0}; bins corrected = {1};
    }
  endgroup

  covergroup link_cg with function sample (int unsigned source_index, int unsigned state_index);
    wire_state: coverpoint state_index iff (source_index == FromWire) {
      bins detect = {LinkDetect};
      bins polling = {LinkPolling};
      bins configuration = {LinkConfig};
      bins l0 = {LinkL0};
      bins recovery = {LinkRecovery};
      bins disabled = {LinkDisabled};
    }
    register_state: coverpoint state_index iff (source_index == FromRegister) {
      bins detect = {LinkDetect};
      bins polling = {LinkPolling};
      bins configuration = {LinkConfig};
      bins l0 = {LinkL0};
      bins recovery = {LinkRecovery};
      bins disabled = {LinkDisabled};
    }
  endgroup

  covergroup error_cg with function sample (int unsigned error_bit_index, int unsigned port_index);
    error_bit: coverpoint error_bit_index {
      bins malformed = {ErrMalformed};
      bins unexpected_cpl = {ErrUnexpectedCpl};
      bins cpl_length = {ErrCplLength};
      bins cpl_status = {ErrCplStatus};
      bins cpl_timeout = {ErrCplTimeout};
      bins credit_overflow = {ErrCreditOverflow};
      bins credit_starvation = {ErrCreditStarvation};
      bins cpl_flood = {ErrCplFlood};
      bins admission_timeout = {ErrAdmissionTimeout};
      bins unsupported_request = {ErrUnsupportedRequest};
      bins surprise_down = {ErrSurpriseDown};
      bins fec_corrected = {ErrFecCorrected};
      bins flit_uncorrectable = {ErrFlitUncorrectable};
      bins replay = {ErrReplay};
      bins recovery = {ErrRecovery};
      bins replay_stall = {ErrReplayStall};
      bins width_change = {ErrWidthChange};
    }
    port: coverpoint port_index {bins port_0 = {0}; bins port_1 = {1};}
  endgroup

  covergroup containment_cg with function sample (
      int unsigned containment_event_index, int unsigned port_index
  );
    containment_event: coverpoint containment_event_index {
      bins contained = {ContainContained};
      bins quiesced = {ContainQuiesced};
      bins header_log = {ContainHeaderLog};
      bins release_written = {ContainRelease};
      bins release_early = {ContainReleaseEarly};
      bins released = {ContainReleased};
    }
    port: coverpoint port_index {bins port_0 = {0}; bins port_1 = {1};}
  endgroup

  covergroup reset_cg with function sample (int unsigned reset_kind_index, int unsigned busy_index);
    reset_kind: coverpoint reset_kind_index {
      bins rst_n = {ResetRstN}; bins presetn = {ResetPresetn}; bins soft_reset = {ResetSoft};
    }
    traffic: coverpoint busy_index {bins idle = {0}; bins busy = {1};}
    kind_traffic: cross reset_kind, traffic;
  endgroup

  covergroup lane_cg with function sample (int unsigned sample_kind, int unsigned index);
    width: coverpoint index iff (sample_kind == LaneWidthSample) {
      bins x8 = {0}; bins x4 = {1}; bins x2 = {2};
    }
    active_group: coverpoint index iff (sample_kind == LaneGroupSample) {
      bins x4_group_0 = {0};
      bins x4_group_1 = {1};
      bins x2_group_0 = {2};
      bins x2_group_1 = {3};
      bins x2_group_2 = {4};
      bins x2_group_3 = {5};
    }
    trigger: coverpoint index iff (sample_kind == LaneTriggerSample) {
      bins lane_lost = {TriggerLaneLost};
      bins all_lost = {TriggerAllLost};
      bins partner_lt1 = {TriggerPartnerLt1};
      bins lane_marked = {TriggerLaneMarked};
      bins test_failed = {TriggerTestFailed};
      bins repair = {TriggerRepair};
      bins retrain = {TriggerRetrain};
      bins max_width = {TriggerMaxWidth};
      bins lock_step_limit = {TriggerLockStep};
    }
    outcome: coverpoint index iff (sample_kind == LaneOutcomeSample) {
      bins end_x8 = {0};
      bins end_x4 = {1};
      bins end_x2 = {2};
      bins long_test = {OutcomeLongTest};
      bins restart_lt1 = {OutcomeRestartLt1};
    }
  endgroup

  covergroup bif_cg with function sample (int unsigned sample_kind, int unsigned index);
    traffic: coverpoint index iff (sample_kind == BifTrafficSample) {
      bins port_0_unbifurcated = {0};
      bins port_0_bifurcated = {1};
      bins port_1_unbifurcated = {2};
      bins port_1_bifurcated = {3};
    }
    mode_change: coverpoint index iff (sample_kind == BifModeChangeSample) {
      bins to_bifurcated = {0}; bins to_unbifurcated = {1};
    }
    mismatch: coverpoint index iff (sample_kind == BifMismatchSample) {
      bins bifurcated_x8_board = {MismatchX8Board};
      bins unbifurcated_two_x4_board = {MismatchTwoX4Board};
      bins unbifurcated_group_1_late = {MismatchGroupLate};
      bins unbifurcated_low_lanes_lost = {MismatchLowLanesLost};
    }
    refusal: coverpoint index iff (sample_kind == BifRefusalSample) {
      bins link_not_disabled = {RefusedLinkActive};
      bins axi_outstanding = {RefusedOutstanding};
      bins both = {RefusedBoth};
    }
    drain: coverpoint index iff (sample_kind == BifDrainSample) {
      bins write_x8_core = {DrainWrite + LinkA};
      bins write_x4_core = {DrainWrite + LinkB};
      bins read_x8_core = {DrainRead + LinkA};
      bins read_x4_core = {DrainRead + LinkB};
    }
  endgroup

  function new(ikr_env environment);
    string size_bins[$] = {"bytes_1",
                           "bytes_2_3",
                           "bytes_4",
                           "bytes_5_15",
                           "bytes_16_63",
                           "bytes_64",
                           "bytes_65_127",
                           "bytes_128_255",
                           "bytes_256_511",
                           "bytes_512"};
    string state_bins[$] = {"detect", "polling", "configuration", "l0", "recovery", "disabled"};
    string port_bins[$] = {"port_0", "port_1"};
    string error_bins[$];
    env = environment;
    current = this;
    host_request_cg = new();
    host_axi_cg = new();
    dma_cg = new();
    completion_cg = new();
    flit_cg = new();
    link_cg = new();
    error_cg = new();
    containment_cg = new();
    reset_cg = new();
    lane_cg = new();
    bif_cg = new();

    define_point("host_request_cg", "kind", {"mwr", "mrd", "cfgrd", "cfgwr"});
    define_point("host_request_cg", "write_size", size_bins);
    define_point("host_request_cg", "read_size", size_bins);
    define_point("host_request_cg", "start_offset", {
                 "beat_aligned", "dword_aligned", "byte_1", "byte_2", "byte_3"});
    define_point("host_request_cg", "enables", {"full", "sparse"});

    define_point("host_axi_cg", "direction", {"write", "read"});
    define_point("host_axi_cg", "window", {"mmio_0", "mmio_1", "config_space", "outside"});
    define_point("host_axi_cg", "beats", {
                 "beats_1", "beats_2_4", "beats_5_8", "beats_9_16", "beats_17_up"});
    define_point("host_axi_cg", "offset", {"beat_aligned", "dword_aligned", "unaligned"});
    define_point("host_axi_cg", "strobe", {"full", "contiguous", "sparse", "empty"});
    define_cross("host_axi_cg", "direction_window", "direction", "window");

    define_point("dma_cg", "kind", {"write", "msi", "read"});
    define_point("dma_cg", "size", size_bins);
    define_point("dma_cg", "ro", {"off", "on"});
    define_point("dma_cg", "ido", {"off", "on"});
    define_cross("dma_cg", "kind_ro", "kind", "ro");
    define_cross("dma_cg", "kind_ido", "kind", "ido");

    define_point("completion_cg", "direction", {"to_design", "to_partner"});
    define_point("completion_cg", "status", {"success", "unsupported", "abort"});
    define_point("completion_cg", "count", {"one", "two", "three_four", "five_eight", "nine_up"});
    define_cross("completion_cg", "direction_status", "direction", "status");
    define_cross("completion_cg", "direction_count", "direction", "count");

    define_point("flit_cg", "flit_type", {"nop", "payload", "training", "lost"});
    define_point("flit_cg", "nak", {"none", "selective", "go_back_n"});
    define_point("flit_cg", "credit", {"posted", "non_posted", "completion", "none"});
    define_point("flit_cg", "sequence_number", {"low_half", "high_half", "wrap"});
    define_point("flit_cg", "fec", {"clean", "corrected"});

    define_point("link_cg", "wire_state", state_bins);
    define_point("link_cg", "register_state", state_bins);

    for (int e = 0; e < ErrorCount; e++) error_bins.push_back(error_name(e));
    define_point("error_cg", "error_bit", error_bins);
    define_point("error_cg", "port", port_bins);

    define_point(
        "containment_cg", "containment_event", {
        "contained", "quiesced", "header_log", "release_written", "release_early", "released"});
    define_point("containment_cg", "port", port_bins);

    define_point("reset_cg", "reset_kind", {"rst_n", "presetn", "soft_reset"});
    define_point("reset_cg", "traffic", {"idle", "busy"});
    define_cross("reset_cg", "kind_traffic", "reset_kind", "traffic");

    define_point("lane_cg", "width", {"x8", "x4", "x2"});
    define_point("lane_cg", "active_group", {
                 "x4_group_0", "x4_group_1", "x2_group_0", "x2_group_1", "x2_group_2", "x2_group_3"
                 });
    define_point("lane_cg", "trigger", {
                 "lane_lost",
                 "all_lost",
                 "partner_lt1",
                 "lane_marked",
                 "test_failed",
                 "repair",
                 "retrain",
                 "max_width",
                 "lock_step_limit"
                 });
    define_point("lane_cg", "outcome", {"end_x8", "end_x4", "end_x2", "long_test", "restart_lt1"});

    define_point(
        "bif_cg", "traffic", {
        "port_0_unbifurcated", "port_0_bifurcated", "port_1_unbifurcated", "port_1_bifurcated"});
    define_point("bif_cg", "mode_change", {"to_bifurcated", "to_unbifurcated"});
    define_point("bif_cg", "mismatch", {
                 "bifurcated_x8_board",
                 "unbifurcated_two_x4_board",
                 "unbifurcated_group_1_late",
                 "unbifurcated_low_lanes_lost"
                 });
    define_point("bif_cg", "refusal", {"link_not_disabled", "axi_outstanding", "both"});
    define_point("bif_cg", "drain", {
                 "write_x8_core", "write_x4_core", "read_x8_core", "read_x4_core"});

    for (int p = 0; p < PortCount; p++) begin
      wire_state[p] = NoState;
      register_state[p] = NoState;
      msi_base[p] = '1;
      msi_limit[p] = '0;
      l0_index[p] = NoState;
      pipe_mode[p] = ModeX8;
      refused_clear[p] = 1;
      refusal_pending[p] = NoRefusal;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Own tally
  // ---------------------------------------------------------------------------
  function void define_point(string group, string point, string names[$]);
    if (!group_hits.exists(group)) begin
      group_order.push_back(group);
      group_hits[group] = 0;
    end
    point_bins[{group, ".", point}] = names;
    foreach (names[i]) group_keys[group].push_back({group, ".", point, ".", names[i]});
  endfunction

  // Cross bins are named as the coverage data names them, first_x_second
  function void define_cross(string group, string cross_name, string first, string second);
    string first_bins [$] = point_bins[{group, ".", first}];
    string second_bins[$] = point_bins[{group, ".", second}];
    foreach (first_bins[i])
    foreach (second_bins[j])
    group_keys[group].push_back({group, ".", cross_name, ".", first_bins[i], "_x_", second_bins[j]
                                });
  endfunction

  function void mark(string group, string point, int unsigned index);
    string names[$] = point_bins[{group, ".", point}];
    if (index < names.size()) mark_key(group, {group, ".", point, ".", names[index]});
  endfunction

  function void mark_cross(string group, string cross_name, string first, int unsigned first_index,
                           string second, int unsigned second_index);
    string first_bins [$] = point_bins[{group, ".", first}];
    string second_bins[$] = point_bins[{group, ".", second}];
    if (first_index < first_bins.size() && second_index < second_bins.size())
      mark_key(
          group, {
          group, ".", cross_name, ".", first_bins[first_index], "_x_", second_bins[second_index]});
  endfunction

  function void mark_key(string group, string key);
    if (bin_hit.exists(key)) return;
    bin_hit[key] = 1;
    group_hits[group]++;
  endfunction

  // One line per covergroup; +cover_missed adds the bins never hit
  function void report();
    bit list_missed = $test$plusargs("cover_missed");
    foreach (group_order[g]) begin
      string group = group_order[g];
      string missed = "";
      string keys[$] = group_keys[group];
      if (list_missed)
        foreach (keys[k])
        if (!bin_hit.exists(keys[k]))
          missed = {missed, " ", keys[k].substr(group.len() + 1, keys[k].len() - 1)};
      $display("COVERGROUP %s %0d/%0d bins hit%s%s", group, group_hits[group], keys.size(),
               missed.len() != 0 ? ", missed:" : "", missed);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Bin indices
  // ---------------------------------------------------------------------------
  static function string error_name(int e);
    string names[ErrorCount] = '{
        "malformed",
        "unexpected_cpl",
        "cpl_length",
        "cpl_status",
        "cpl_timeout",
        "credit_overflow",
        "credit_starvation",
        "cpl_flood",
        "admission_timeout",
        "unsupported_request",
        "surprise_down",
        "fec_corrected",
        "flit_uncorrectable",
        "replay",
        "recovery",
        "replay_stall",
        "width_change"
    };
    return names[e];
  endfunction

  static function int unsigned size_bin(int unsigned bytes);
    if (bytes <= 1) return 0;
    if (bytes <= 3) return 1;
    if (bytes == 4) return 2;
    if (bytes <= 15) return 3;
    if (bytes <= 63) return 4;
    if (bytes == 64) return 5;
    if (bytes <= 127) return 6;
    if (bytes <= 255) return 7;
    if (bytes <= 511) return 8;
    return 9;
  endfunction

  static function int unsigned beats_bin(int unsigned beats);
    if (beats <= 1) return 0;
    if (beats <= 4) return 1;
    if (beats <= 8) return 2;
    if (beats <= 16) return 3;
    return 4;
  endfunction

  static function int unsigned count_bin(int unsigned count);
    if (count <= 1) return 0;
    if (count == 2) return 1;
    if (count <= 4) return 2;
    if (count <= 8) return 3;
    return 4;
  endfunction

  // Bytes from the first to the last enabled byte, and whether any byte between is off
  static function void enabled_span(ikr_tlp tlp, output int unsigned first,
                                    output int unsigned count, output bit sparse);
    ikr_completer::read_span(tlp, first, count);
    sparse = 0;
    for (int unsigned k = first; k < first + count; k++)
    if (!ikr_completer::byte_enabled(tlp, int'(k))) sparse = 1;
  endfunction

  static function int unsigned start_bin(bit [AddrWidth-1:0] address);
    if (address[5:0] == 0) return 0;
    if (address[1:0] == 0) return 1;
    return 1 + int'(address[1:0]);
  endfunction

  static function int unsigned strobe_bin(bit [BeatBytes-1:0] strobe);
    int first;
    int last;
    if (strobe == '0) return 3;
    if (strobe == '1) return 0;
    first = -1;
    for (int k = 0; k < BeatBytes; k++)
    if (strobe[k]) begin
      if (first < 0) first = k;
      last = k;
    end
    for (int k = first; k <= last; k++) if (!strobe[k]) return 2;
    return 1;
  endfunction

  // A completion carries the rest of its request when the byte count fits in its payload
  static function bit last_completion(ikr_tlp cpl);
    int unsigned remaining;
    if (cpl.kind == KindCpl || cpl.status != CplSuccess) return 1'b1;
    remaining = cpl.byte_count == 0 ? 4096 : int'(cpl.byte_count);
    return remaining + int'(cpl.lower_address[1:0]) <= 4 * int'(cpl.length);
  endfunction

  static function int unsigned status_bin(ikr_cpl_status_e status);
    unique case (status)
      CplSuccess: return 0;
      CplUnsupported: return 1;
      default: return 2;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Samples
  // ---------------------------------------------------------------------------
  function void sample_host_request(ikr_tlp tlp);
    int unsigned kind;
    int unsigned first;
    int unsigned count;
    bit sparse;
    unique case (tlp.kind)
      KindMemWrite: kind = HostMwr;
      KindMemRead: kind = HostMrd;
      KindCfgRead: kind = HostCfgRd;
      default: kind = HostCfgWr;
    endcase
    enabled_span(tlp, first, count, sparse);
    host_request_cg.sample(kind, size_bin(count), start_bin(tlp.address + AddrWidth'(first)),
                           int'(sparse));
    mark("host_request_cg", "kind", kind);
    if (kind == HostMwr) mark("host_request_cg", "write_size", size_bin(count));
    if (kind == HostMrd) mark("host_request_cg", "read_size", size_bin(count));
    if (kind inside {HostMwr, HostMrd}) begin
      mark("host_request_cg", "start_offset", start_bin(tlp.address + AddrWidth'(first)));
      mark("host_request_cg", "enables", int'(sparse));
    end
  endfunction

  function void sample_host_address(bit write, ikr_axi_ax_t ax);
    int unsigned window;
    int unsigned beats;
    int unsigned offset;
    window = 3;
    for (int p = 0; p < PortCount; p++)
    if (ax.addr >= ikr_env::MmioBase[p] && ax.addr < ikr_env::MmioBase[p] + ikr_env::MmioSize)
      window = p;
    if (ax.addr >= ikr_env::ConfigBase && ax.addr < ikr_env::ConfigBase + 64'h2000_0000) window = 2;
    beats  = beats_bin(int'(ax.len) + 1);
    offset = ax.addr[5:0] == 0 ? 0 : ax.addr[1:0] == 0 ? 1 : 2;
    host_axi_cg.sample(AxiAddress, int'(!write), window, beats, offset, 0);
    mark("host_axi_cg", "direction", int'(!write));
    mark("host_axi_cg", "window", window);
    mark("host_axi_cg", "beats", beats);
    mark("host_axi_cg", "offset", offset);
    mark_cross("host_axi_cg", "direction_window", "direction", int'(!write), "window", window);
  endfunction

  function void sample_host_strobe(bit [BeatBytes-1:0] strobe);
    host_axi_cg.sample(AxiData, 0, 0, 0, 0, strobe_bin(strobe));
    mark("host_axi_cg", "strobe", strobe_bin(strobe));
  endfunction

  // MSI by the window software wrote to the port
  function void sample_dma(int unsigned port, ikr_tlp tlp);
    int unsigned kind;
    int unsigned first;
    int unsigned count;
    bit sparse;
    kind = tlp.kind == KindMemRead ? DmaRead : DmaWrite;
    if (kind == DmaWrite && tlp.address >= msi_base[port] && tlp.address <= msi_limit[port])
      kind = DmaMsi;
    enabled_span(tlp, first, count, sparse);
    dma_cg.sample(kind, size_bin(count), int'(tlp.ro), int'(tlp.ido));
    mark("dma_cg", "kind", kind);
    mark("dma_cg", "size", size_bin(count));
    mark("dma_cg", "ro", int'(tlp.ro));
    mark("dma_cg", "ido", int'(tlp.ido));
    mark_cross("dma_cg", "kind_ro", "kind", kind, "ro", int'(tlp.ro));
    mark_cross("dma_cg", "kind_ido", "kind", kind, "ido", int'(tlp.ido));
  endfunction

  // Completions counted per request, sampled with the last one
  function void sample_completion(int unsigned direction, ikr_tlp cpl);
    bit [IdWidth+TagWidth-1:0] key = {cpl.requester_id, cpl.tag};
    int unsigned count;
    if (!cpl_count[direction].exists(key)) cpl_count[direction][key] = 0;
    cpl_count[direction][key]++;
    if (!last_completion(cpl)) return;
    count = cpl_count[direction][key];
    cpl_count[direction].delete(key);
    completion_cg.sample(direction, status_bin(cpl.status), count_bin(count));
    mark("completion_cg", "direction", direction);
    mark("completion_cg", "status", status_bin(cpl.status));
    mark("completion_cg", "count", count_bin(count));
    mark_cross("completion_cg", "direction_status", "direction", direction, "status", status_bin(
               cpl.status));
    mark_cross("completion_cg", "direction_count", "direction", direction, "count", count_bin(count
               ));
  endfunction

  function void sample_link(int unsigned source, int p, ikr_link_state_e state);
    if (source == FromWire) begin
      if (wire_state[p] == int'(state)) return;
      wire_state[p] = int'(state);
      mark("link_cg", "wire_state", int'(state));
    end else begin
      if (register_state[p] == int'(state)) return;
      register_state[p] = int'(state);
      mark("link_cg", "register_state", int'(state));
    end
    link_cg.sample(source, int'(state));
  endfunction

  function void sample_error(int unsigned error_bit, int p);
    error_cg.sample(error_bit, p);
    mark("error_cg", "error_bit", error_bit);
    mark("error_cg", "port", p);
  endfunction

  function void sample_containment(int unsigned containment_event, int p);
    containment_cg.sample(containment_event, p);
    mark("containment_cg", "containment_event", containment_event);
    mark("containment_cg", "port", p);
  endfunction

  // Traffic is in flight while the host waits for a response or a partner has TLPs unacked
  function bit busy();
    if (env.host.outstanding != 0) return 1'b1;
    for (int p = 0; p < PortCount; p++) if (!env.partner[p].idle()) return 1'b1;
    return 1'b0;
  endfunction

  function void sample_reset(int unsigned reset_kind);
    reset_cg.sample(reset_kind, int'(busy()));
    mark("reset_cg", "reset_kind", reset_kind);
    mark("reset_cg", "traffic", int'(busy()));
    mark_cross("reset_cg", "kind_traffic", "reset_kind", reset_kind, "traffic", int'(busy()));
  endfunction

  function void sample_lane(int unsigned sample_kind, int unsigned index);
    string points[4] = '{"width", "active_group", "trigger", "outcome"};
    lane_cg.sample(sample_kind, index);
    mark("lane_cg", points[sample_kind], index);
  endfunction

  static function int unsigned width_bin(int unsigned lanes);
    return lanes == 8 ? 0 : lanes == 4 ? 1 : 2;
  endfunction

  // Width and group of the flits a partner receives outside training, once per change
  function void sample_l0(int unsigned port);
    int unsigned lanes = env.partner[port].width();
    int unsigned index;
    if (!(lanes inside {8, 4, 2})) return;
    index = 8 * width_bin(lanes) + env.partner[port].group();
    if (l0_index[port] == index) return;
    l0_index[port] = index;
    sample_lane(LaneWidthSample, width_bin(lanes));
    if (lanes == 4) sample_lane(LaneGroupSample, env.partner[port].group());
    if (lanes == 2) sample_lane(LaneGroupSample, 2 + env.partner[port].group());
    sample_mismatch(port, lanes, env.partner[port].group());
  endfunction

  // ---------------------------------------------------------------------------
  // Partner hooks
  // ---------------------------------------------------------------------------
  virtual function void flit_seen(int unsigned port, ikr_flit_t flit,
                                  ikr_codeword_status_e status[FecCodewords]);
    ikr_link_control_t control = ikr_flit_codec::get_control(flit);
    int unsigned flit_type;
    int unsigned sequence_bin;
    int unsigned fec;
    fec = 0;
    foreach (status[i]) if (status[i] == CodewordCorrected) fec = 1;

    // Training sets name the design's state: TS1 and TS2 from detect, else recovery
    if (control.flit_type == FlitTraining) begin
      ikr_training_control_t training = ikr_training_control_t'(flit[3]);
      flit_type = FlitTrainingBin;
      if (training.disable_link || flit[0] != TrainingTs1) lock_step_only[port] = 0;
      if (training.disable_link) sample_link(FromWire, int'(port), LinkDisabled);
      else if (!training.from_detect) sample_link(FromWire, int'(port), LinkRecovery);
      else if (flit[0] == TrainingTs1) sample_link(FromWire, int'(port), LinkPolling);
      else sample_link(FromWire, int'(port), LinkConfig);
    end else begin
      flit_type = control.flit_type == FlitPayload ? FlitPayloadBin : FlitNopBin;
      lock_step_only[port] = 0;
      sample_link(FromWire, int'(port), LinkL0);
      sample_l0(port);
    end

    // Sequence wrap: payload flit 0 right after payload flit 255
    sequence_bin = 0;
    if (flit_type == FlitPayloadBin) begin
      sequence_bin = int'(control.sequence_number[SeqWidth-1]);
      if (payload_seen[port] && control.sequence_number == 0 && last_payload[port] == '1)
        sequence_bin = 2;
      last_payload[port] = control.sequence_number;
      payload_seen[port] = 1;
    end

    flit_cg.sample(flit_type, int'(control.nak_kind), int'(control.credit_class), sequence_bin,
                   fec);
    mark("flit_cg", "flit_type", flit_type);
    mark("flit_cg", "fec", fec);
    if (flit_type == FlitTrainingBin) return;
    mark("flit_cg", "nak", int'(control.nak_kind));
    mark("flit_cg", "credit", int'(control.credit_class));
    if (flit_type == FlitPayloadBin) mark("flit_cg", "sequence_number", sequence_bin);
  endfunction

  virtual function void flit_lost(int unsigned port);
    flit_cg.sample(FlitLostBin, 0, 0, 0, 0);
    mark("flit_cg", "flit_type", FlitLostBin);
  endfunction

  virtual function void tlp_sent(int unsigned port, ikr_tlp tlp);
    if (tlp.kind inside {KindCpl, KindCplData}) sample_completion(ToDesign, tlp);
    else if (tlp.kind inside {KindMemWrite, KindMemRead}) sample_dma(port, tlp);
  endfunction

  virtual function void tlp_received(int unsigned port, ikr_tlp tlp);
    if (tlp.kind inside {KindCpl, KindCplData}) sample_completion(ToPartner, tlp);
    else sample_host_request(tlp);
  endfunction

  // ---------------------------------------------------------------------------
  // Port monitors
  // ---------------------------------------------------------------------------
  function void monitor_host();
    ikr_axi_req_t  req = env.host.vif.req;
    ikr_axi_resp_t resp = env.host.vif.resp;
    if (req.aw_valid === 1'b1 && resp.aw_ready === 1'b1) sample_host_address(1, req.aw);
    if (req.ar_valid === 1'b1 && resp.ar_ready === 1'b1) sample_host_address(0, req.ar);
    if (req.w_valid === 1'b1 && resp.w_ready === 1'b1) sample_host_strobe(req.w.strb);
  endfunction

  // Register accesses: status reads, RELEASE and SOFT_RESET writes
  function void monitor_apb();
    virtual ikr_apb_if vif = env.apb.vif;
    int p;
    bit [15:0] offset;
    bit [31:0] value;
    if (!(vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1)) return;
    if (vif.paddr[15:8] == 0 || int'(vif.paddr[15:8]) > PortCount) return;
    p = int'(vif.paddr[15:8]) - 1;
    offset = {8'd0, vif.paddr[7:0]};
    value = vif.pwrite ? vif.pwdata : vif.prdata;
    if (vif.pslverr === 1'b1) return;

    if (vif.pwrite) begin
      if (offset == ikr_env::PortControl) begin
        if ((value & ControlSoftReset) != 0 && (control_written[p] & ControlSoftReset) == 0)
          sample_reset(ResetSoft);
        if ((value & ControlSoftReset) != 0) soft_reset_at[p] = env.phy[p].cycle;
        control_written[p] = value;
      end
      if (offset == ikr_env::PortMsiBase) msi_base[p][31:0] = value;
      if (offset == ikr_env::PortMsiBase + 16'd4) msi_base[p][63:32] = value;
      if (offset == ikr_env::PortMsiLimit) msi_limit[p][31:0] = value;
      if (offset == ikr_env::PortMsiLimit + 16'd4) msi_limit[p][63:32] = value;
      if (offset == PortLaneCommand && value[0]) begin
        retrain_pending[p] = 1;
        retrain_at[p] = env.phy[p].cycle;
      end
      if (offset == PortCommand && (value & CommandRelease) != 0) begin
        sample_containment(ContainRelease, p);
        if (contained[p] && !quiesced[p]) sample_containment(ContainReleaseEarly, p);
        release_pending[p] = contained[p];
      end
      return;
    end

    if (offset == ikr_env::PortErrorStatus)
      for (int e = 0; e < ErrorCount; e++) if (value[e]) sample_error(e, p);

    // The correctable errors are masked out of ERROR_STATUS by default, so a count read above
    // zero records an error as well
    if (offset >= PortErrorCount && offset < PortErrorCount + 16'(4 * ErrorCount) &&
        offset[1:0] == 2'd0 && value[15:0] != 0)
      sample_error(int'((offset - PortErrorCount) >> 2), p);
    if (offset == PortLaneStatus) begin
      if ((value[31:24] & ~bad_lanes_read[p]) != 0)
        sample_lane(LaneTriggerSample, TriggerLaneMarked);
      bad_lanes_read[p] = value[31:24];
    end
    if (offset == ikr_env::PortLinkStatus) begin
      if (value[2:0] <= LinkDisabled) sample_link(FromRegister, p, ikr_link_state_e'(value[2:0]));
      contained[p] = value[5];
      quiesced[p]  = value[6];
      if (value[5]) sample_containment(ContainContained, p);
      if (value[6]) sample_containment(ContainQuiesced, p);
      if (value[7]) sample_containment(ContainHeaderLog, p);
      if (release_pending[p] && !value[5]) begin
        sample_containment(ContainReleased, p);
        release_pending[p] = 0;
      end
    end
  endfunction

  // Electrical idle or PHY reset on the design's transmit side is detect
  function void monitor_pipe();
    for (int p = 0; p < PortCount; p++) begin
      ikr_link_pipe_tx_t tx = env.pipe_vif[p].tx;
      if (tx.phy_reset_n !== 1'b1 || tx.elec_idle === 1'b1) sample_link(FromWire, p, LinkDetect);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Lane monitor
  // ---------------------------------------------------------------------------
  static function bit [7:0] lane_byte(ikr_link_pipe_tx_t tx, int lane, int index);
    return tx.data[LaneWidth*lane+8*index+:8];
  endfunction

  // A wider group within both caps in the design's view (its last LT0) and the partner's
  function bit repair_possible(int p);
    bit [7:0] both = design_view[p] & env.partner[p].lanes.repair_view();
    int unsigned cap = test_cap[p] < env.partner[p].knobs.max_width ? test_cap[p] :
        env.partner[p].knobs.max_width;
    for (int unsigned lanes = 8; lanes > tx_lanes[p]; lanes /= 2) begin
      if (lanes > cap) continue;
      for (int unsigned group = 0; group < 8 / lanes; group++)
      if (((both >> (lanes * group)) & ((1 << lanes) - 1)) == (1 << lanes) - 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The design's first LT1 after flits: the cause the testbench saw last names the trigger
  function void lane_test_started(int p, ikr_link_pipe_tx_t tx, longint unsigned now);
    bit [7:0] cap = lane_byte(tx, 0, 4);
    if (test_cap[p] != 0 && cap != test_cap[p]) sample_lane(LaneTriggerSample, TriggerMaxWidth);
    test_cap[p]  = cap;
    long_seen[p] = 0;
    if (tx_mode[p] == TxFlits) begin
      if (retrain_pending[p] && now - retrain_at[p] < TriggerWindow)
        sample_lane(LaneTriggerSample, TriggerRetrain);
      else if (some_lost_seen[p] && now - some_lost_at[p] < TriggerWindow)
        sample_lane(LaneTriggerSample, TriggerLaneLost);
      else if (env.partner[p].lanes.in_test) sample_lane(LaneTriggerSample, TriggerPartnerLt1);
      else if (lock_step_only[p] && now - flits_since[p] + LockStepEarly >= LockStepCycles &&
               now - flits_since[p] < LockStepCycles + TriggerWindow)
        sample_lane(LaneTriggerSample, TriggerLockStep);
      else if (tx_lanes[p] < 8 && repair_possible(p)) sample_lane(LaneTriggerSample, TriggerRepair);
    end
    retrain_pending[p] = 0;
    some_lost_seen[p]  = 0;
  endfunction

  // Active receive lanes without lock or in electrical idle for LostCycles, while the design
  // sends flits
  function void monitor_rx_lanes(int p, longint unsigned now);
    ikr_link_pipe_rx_t rx = env.pipe_vif[p].rx;
    bit [7:0] active = env.partner[p].lanes.active_mask();
    bit [7:0] lost = '0;
    for (int lane = 0; lane < LaneCount; lane++) begin
      if (rx.valid[lane] !== 1'b1 || rx.elec_idle[lane] !== 1'b0) begin
        if (rx_lost_cycles[p][lane] < LostCycles) rx_lost_cycles[p][lane]++;
      end else rx_lost_cycles[p][lane] = 0;
      lost[lane] = rx_lost_cycles[p][lane] >= LostCycles;
    end
    if (tx_mode[p] == TxFlits && active == 8'hFF && lost == 8'h0F) low_lanes_lost[p] = 1;
    if ((lost & active) == 0 || tx_mode[p] != TxFlits) begin
      all_lost_seen[p] = 0;
      return;
    end
    if ((lost & active) != active) begin
      some_lost_seen[p] = 1;
      some_lost_at[p]   = now;
    end else if (!all_lost_seen[p]) begin
      all_lost_seen[p] = 1;
      sample_lane(LaneTriggerSample, TriggerAllLost);
    end
  endfunction

  // Lane test blocks on every transmit lane, or flits with LT0 on the unused lanes
  function void monitor_tx_lanes(int p, longint unsigned now);
    ikr_link_pipe_tx_t tx = env.pipe_vif[p].tx;
    bit blocks = 1;
    bit [7:0] lt0 = '0;
    int unsigned lanes;

    // Straight from lane test blocks into detect, with no reset of the port behind it, is a
    // lane test that failed
    if (tx.phy_reset_n !== 1'b1 || tx.elec_idle === 1'b1) begin
      if (tx_mode[p] inside {TxLt1, TxLt2} && !ikr_hold_rst_n &&
          (control_written[p] & ControlSoftReset) == 0 && now - soft_reset_at[p] > ResetWindow)
        sample_lane(LaneTriggerSample, TriggerTestFailed);
      tx_mode[p] = TxIdle;
    end
    if (tx_mode[p] == TxIdle && (tx.phy_reset_n !== 1'b1 || tx.elec_idle === 1'b1)) return;
    if (tx.data_valid !== 1'b1 || tx.start_flit !== 1'b1) return;

    for (int lane = 0; lane < LaneCount; lane++) begin
      bit [7:0] kind = lane_byte(tx, lane, 0);
      bit [7:0] number = lane_byte(tx, lane, 1);
      if (!(kind inside {LaneBlockLt1, LaneBlockLt2}) || number != 8'(lane)) blocks = 0;
      if (kind == LaneBlockLt0 && number == 8'(lane)) lt0[lane] = 1;
    end

    if (blocks) begin
      int unsigned kind = lane_byte(tx, 0, 0) == LaneBlockLt1 ? TxLt1 : TxLt2;
      if (!(tx_mode[p] inside {TxLt1, TxLt2})) lane_test_started(p, tx, now);
      else if (tx_mode[p] == TxLt2 && kind == TxLt1)
        sample_lane(LaneOutcomeSample, OutcomeRestartLt1);
      if (lane_byte(tx, 0, 5) == 8'h01 && !long_seen[p]) begin
        long_seen[p] = 1;
        sample_lane(LaneOutcomeSample, OutcomeLongTest);
      end
      tx_mode[p] = kind;
      return;
    end

    // Repair view from the lowest LT0
    for (int lane = 0; lane < LaneCount; lane++)
    if (lt0[lane]) begin
      design_view[p] = lane_byte(tx, lane, 3);
      break;
    end

    // The first flit after the blocks shows the width the lane test decided
    if (tx_mode[p] inside {TxLt1, TxLt2}) begin
      flits_since[p] = now;
      lock_step_only[p] = 1;
      lanes = 8 - $countones(lt0);
      if (lanes inside {8, 4, 2}) begin
        tx_lanes[p] = lanes;
        sample_lane(LaneOutcomeSample, width_bin(lanes));
      end
    end
    tx_mode[p] = TxFlits;
  endfunction

  function void monitor_lanes();
    for (int p = 0; p < PortCount; p++) begin
      longint unsigned now = env.phy[p].cycle;
      monitor_tx_lanes(p, now);
      monitor_rx_lanes(p, now);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Bifurcation monitor
  // ---------------------------------------------------------------------------
  function void sample_bif(int unsigned sample_kind, int unsigned index);
    string points[5] = '{"traffic", "mode_change", "mismatch", "refusal", "drain"};
    bif_cg.sample(sample_kind, index);
    mark("bif_cg", points[sample_kind], index);
  endfunction

  // Mismatches of mode and board by the width and group the link A partner trains to
  function void sample_mismatch(int unsigned port, int unsigned lanes, int unsigned group);
    ikr_pipe_phy phy = env.phy[port];
    if (lanes != 4) return;
    if (pipe_mode[port] == ModeBifurcated) begin
      if (phy.board == BoardX8 && group == 0) sample_bif(BifMismatchSample, MismatchX8Board);
      return;
    end
    if (phy.board == BoardTwoX4 && group == 0) sample_bif(BifMismatchSample, MismatchTwoX4Board);
    if (phy.board == BoardX8 && phy.group_offset && group == 0)
      sample_bif(BifMismatchSample, MismatchGroupLate);
    if (phy.board == BoardX8 && low_lanes_lost[port] && group == 1) begin
      sample_bif(BifMismatchSample, MismatchLowLanesLost);
      low_lanes_lost[port] = 0;
    end
  endfunction

  // DMA traffic of both cores counts for a bifurcated port, once per mode
  function void sample_traffic(int p, int core);
    if (traffic_marked[p]) return;
    bifurcated_traffic[p][core] = 1;
    if (pipe_mode[p] == ModeBifurcated &&
        !(bifurcated_traffic[p][LinkA] && bifurcated_traffic[p][LinkB]))
      return;
    traffic_marked[p] = 1;
    sample_bif(BifTrafficSample, 2 * p + int'(pipe_mode[p] == ModeBifurcated));
  endfunction

  static function int target_of_address(bit [AddrWidth-1:0] address);
    for (int p = 0; p < PortCount; p++) begin
      if (address >= ikr_env::MmioBase[p] && address < ikr_env::MmioBase[p] + ikr_env::MmioSize)
        return 2 * p + LinkA;
      if (address >= ikr_env::MmioBaseB[p] && address < ikr_env::MmioBaseB[p] + ikr_env::MmioSize)
        return 2 * p + LinkB;
    end
    if (address >= ikr_env::ConfigBase && address < ikr_env::ConfigBase + ConfigSize)
      return 2 * int'(address[28]) + LinkA;
    if (address >= ikr_env::ConfigBaseB && address < ikr_env::ConfigBaseB + ConfigSize)
      return 2 * int'(address[28]) + LinkB;
    return -1;
  endfunction

  // Host requests of a link taken at AW or AR and not yet answered
  function int unsigned host_open(int target);
    int unsigned count = 0;
    foreach (env.host.b_wait[id]) begin
      ikr_axi_transfer waiting[$] = env.host.b_wait[id];
      foreach (waiting[k]) if (target_of_address(waiting[k].address) == target) count++;
    end
    foreach (env.host.r_wait[id]) begin
      ikr_axi_transfer waiting[$] = env.host.r_wait[id];
      foreach (waiting[k]) if (target_of_address(waiting[k].address) == target) count++;
    end
    return count;
  endfunction

  function bit dma_open(int p, int core);
    return dma_reads_open[p][core] != 0 || dma_writes_open[p][core] != 0 || w_owed[p][core] != 0;
  endfunction

  // A link counts as disabled while its core is held in reset, or with ENABLE clear or DISABLE_LINK
  // set while its PHY is in reset or powered off or LINK_STATE has read detect or disabled since
  // that write. Electrical idle alone is not enough, because it rises a cycle before power-off
  // when the last flit has left, and LINK_STATE turns only with power-off.
  function bit link_disabled(int target);
    int p = ikr_env::target_port(target);
    int link = ikr_env::target_link(target);
    ikr_pipe_tx_t tx = env.pipe_vif[p].port_tx;
    bit [31:0] control = link_control[target];
    bit idle = tx.phy_reset_n[link] !== 1'b1 || tx.power_down[link] === PipePowerOff;
    if ((control & ControlSoftReset) != 0) return 1'b1;
    if (link == LinkB && pipe_mode[p] == ModeX8) return 1'b1;
    return (idle || state_read_off[target]) &&
        ((control & ControlEnableBit) == 0 || (control & ControlDisableBit) != 0);
  endfunction

  // Which condition of a mode command fails for the port, as the testbench sees it
  function int unsigned refusal_reason(int p);
    bit link_fails = 0;
    bit axi_fails = 0;
    for (int link = 0; link < LinkCount; link++) begin
      link_fails |= !link_disabled(2 * p + link);
      axi_fails |= host_open(2 * p + link) != 0 || dma_open(p, link);
    end
    if (link_fails && axi_fails) return RefusedBoth;
    if (link_fails) return RefusedLinkActive;
    if (axi_fails) return RefusedOutstanding;
    return NoRefusal;
  endfunction

  // A core reset while the merge owes it W beats or reads starts a drain
  function void core_reset(int p, int core);
    core_reset_at[p][core] = env.phy[p].cycle;
    if (w_owed[p][core] != 0) write_drain_armed[p][core] = 1;
    if (dma_reads_open[p][core] != 0) read_drain_armed[p][core] = 1;
  endfunction

  // PORT_CONTROL and PORT_MODE of every link block. A command is judged when written and its
  // refusal taken from the next PORT_MODE read, provided REFUSED was clear before it.
  function void monitor_bif_apb();
    virtual ikr_apb_if vif = env.apb.vif;
    int block;
    int target;
    int p;
    bit [15:0] offset;
    bit [31:0] value;
    if (!(vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1)) return;
    if (vif.pslverr === 1'b1) return;
    block = int'(vif.paddr[15:8]);
    if (block < 1 || block > 2 * PortCount) return;
    target = block <= PortCount ? 2 * (block - 1) + LinkA : 2 * (block - 1 - PortCount) + LinkB;
    p = ikr_env::target_port(target);
    offset = {8'd0, vif.paddr[7:0]};
    value = vif.pwrite ? vif.pwdata : vif.prdata;

    if (!vif.pwrite) begin
      if (offset == ikr_env::PortLinkStatus)
        state_read_off[target] = value[2:0] inside {3'(LinkDetect), 3'(LinkDisabled)};
      if (offset != PortModeOffset) return;
      if (refusal_pending[p] != NoRefusal && (value & ModeRefusedBit) != 0)
        sample_bif(BifRefusalSample, refusal_pending[p]);
      refusal_pending[p] = NoRefusal;
      if ((value & ModeRefusedBit) != 0) refused_clear[p] = 0;
      return;
    end

    if (offset == ikr_env::PortControl) begin
      if ((value & ControlSoftReset) != 0 && (link_control[target] & ControlSoftReset) == 0)
        core_reset(p, ikr_env::target_link(target));
      link_control[target]   = value;
      state_read_off[target] = 0;
    end
    if (offset == PortModeOffset && ikr_env::target_link(target) == LinkA) begin
      if ((value & ModeRefusedBit) != 0) refused_clear[p] = 1;
      if ((value & ModeCommandBit) != 0)
        refusal_pending[p] = refused_clear[p] ? refusal_reason(p) : NoRefusal;
    end
  endfunction

  // The PIPE mode output outside rst_n
  function void monitor_mode(int p);
    ikr_port_mode_e mode = env.pipe_vif[p].port_tx.mode;
    if ($isunknown(mode) || mode == pipe_mode[p]) return;
    pipe_mode[p] = mode;
    bifurcated_traffic[p] = '{0, 0};
    traffic_marked[p] = 0;
    if (!ikr_hold_rst_n) sample_bif(BifModeChangeSample, mode == ModeBifurcated ? 0 : 1);
  endfunction

  // Counts per core at the port's DMA master, as the merge keeps them. ID bit 8 names the core,
  // and W follows AW order.
  function void monitor_dma(int p);
    ikr_dma_req_t req = env.memory[p].vif.req;
    ikr_dma_resp_t resp = env.memory[p].vif.resp;
    longint unsigned now = env.phy[p].cycle;
    if (req.aw_valid === 1'b1 && resp.aw_ready === 1'b1) begin
      int core = int'(req.aw.id[DmaIdWidth-1]);
      dma_writes_open[p][core]++;
      w_owed[p][core] += int'(req.aw.len) + 1;
      w_burst_core[p].push_back(core);
      w_burst_beats[p].push_back(int'(req.aw.len) + 1);
      sample_traffic(p, core);
    end
    if (req.ar_valid === 1'b1 && resp.ar_ready === 1'b1) begin
      int core = int'(req.ar.id[DmaIdWidth-1]);
      dma_reads_open[p][core]++;
      sample_traffic(p, core);
    end
    if (req.w_valid === 1'b1 && resp.w_ready === 1'b1 && w_burst_core[p].size() != 0) begin
      int core = w_burst_core[p][0];
      if (req.w.strb == '0 && write_drain_armed[p][core])
        sample_bif(BifDrainSample, DrainWrite + core);
      if (w_owed[p][core] != 0) w_owed[p][core]--;
      if (w_owed[p][core] == 0) write_drain_armed[p][core] = 0;
      w_burst_beats[p][0]--;
      if (w_burst_beats[p][0] == 0) begin
        void'(w_burst_core[p].pop_front());
        void'(w_burst_beats[p].pop_front());
      end
    end
    if (resp.b_valid === 1'b1 && req.b_ready === 1'b1) begin
      int core = int'(resp.b.id[DmaIdWidth-1]);
      if (dma_writes_open[p][core] != 0) dma_writes_open[p][core]--;
    end
    if (resp.r_valid === 1'b1 && req.r_ready === 1'b1) begin
      int core = int'(resp.r.id[DmaIdWidth-1]);
      if (read_drain_armed[p][core] && now - core_reset_at[p][core] >= ResetReachCycles)
        sample_bif(BifDrainSample, DrainRead + core);
      if (resp.r.last === 1'b1 && dma_reads_open[p][core] != 0) dma_reads_open[p][core]--;
      if (dma_reads_open[p][core] == 0) read_drain_armed[p][core] = 0;
    end
  endfunction

  // rst_n ends every transaction at the masters, and presetn resets every control field
  function void forget_bifurcation(bit masters);
    for (int t = 0; t < LinkTargetCount; t++) begin
      link_control[t]   = '0;
      state_read_off[t] = 0;
    end
    for (int p = 0; p < PortCount; p++) begin
      refused_clear[p]   = masters;
      refusal_pending[p] = NoRefusal;
      if (!masters) continue;
      w_burst_core[p].delete();
      w_burst_beats[p].delete();
      for (int core = 0; core < LinkCount; core++) begin
        dma_reads_open[p][core] = 0;
        dma_writes_open[p][core] = 0;
        w_owed[p][core] = 0;
        write_drain_armed[p][core] = 0;
        read_drain_armed[p][core] = 0;
      end
    end
  endfunction

  // Resets the reset tests hold on their own
  function void monitor_resets();
    if (ikr_hold_rst_n && !hold_rst_n) begin
      sample_reset(ResetRstN);
      forget_bifurcation(1);
    end
    if (ikr_hold_presetn && !hold_presetn) begin
      sample_reset(ResetPresetn);
      forget_bifurcation(0);
    end
    hold_rst_n   = ikr_hold_rst_n;
    hold_presetn = ikr_hold_presetn;
  endfunction

  // Called on every clock edge from outside the test's thread
  function void sample_ports();
    monitor_host();
    monitor_apb();
    monitor_pipe();
    monitor_lanes();
    monitor_bif_apb();
    for (int p = 0; p < PortCount; p++) begin
      monitor_mode(p);
      monitor_dma(p);
    end
    monitor_resets();
  endfunction
endclass

// verilator lint_on UNUSEDSIGNAL
// verilator lint_on VARHIDDEN
