`timescale 1ns / 10ps
// Two lane units back to back through a wire with per-lane faults
module ikr_lane_tb
  import ikr_pkg::*;
#(
    parameter bit Lite = 1'b0
);

  localparam ikr_cfg_t Cfg = Lite ? IkrLiteCfg : IkrDefaultCfg;
  localparam int unsigned Sides = 2;
  localparam bit [47:0] FlitMagic = 48'h1C_A1_7E_5A_3C_96;
  localparam int unsigned NoLimit = 32'hFFFF_FFFF;
  // The lane transmitter takes each beat exactly this many cycles after its strobe, the depth
  // of the packer and encoder
  localparam int unsigned PackerLatency = 4;

  typedef enum {
    LaneGood,
    LaneIdle,
    LaneUnlocked,
    LaneGarbage,
    LaneNoisy
  } fault_e;

  // Damage to every Nth lane test block of a lane
  typedef enum {
    BlockIntact,
    BlockByte,
    BlockValid,
    BlockCut,
    BlockLaneByte,
    BlockCrc
  } damage_e;

  typedef enum {
    LinkDown,
    LinkLaneTest,
    LinkFlits
  } link_e;

  typedef struct {
    logic [BeatWidth-1:0] data;
    logic                 data_valid;
    logic                 start_flit;
    logic [LaneCount-1:0] valid;
    logic [LaneCount-1:0] elec_idle;
  } wire_cycle_t;

  typedef struct {
    bit valid;
    bit start;
    bit [BeatWidth-1:0] beat;
  } packer_beat_t;

  typedef struct {
    int unsigned lanes;  // 8, 4, 2 or 0 for no usable group
    int unsigned group;
  } width_t;

  logic clk = 1'b0;
  logic rst_n;
  longint unsigned cycle;
  int unsigned passed;
  int unsigned failed;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Lane units
  // ---------------------------------------------------------------------------
  ikr_port_control_t                             control           [Sides];
  ikr_lane_mask_t                                lanes_present     [Sides];
  logic                                          tick_us           [Sides];
  logic                                          lane_test_start   [Sides];
  logic                                          lane_test_active  [Sides];
  logic                                          long_request      [Sides];
  logic                                          link_in_l0        [Sides];
  logic                                          lane_test_done    [Sides];
  logic                                          lane_test_failed  [Sides];
  ikr_lane_choice_t                              choice            [Sides];
  logic                                          lt1_seen          [Sides];
  logic                                          lanes_some_lost   [Sides];
  logic                                          lanes_all_lost    [Sides];
  logic                                          lane_marked       [Sides];
  logic                                          repair_due        [Sides];
  logic                                          long_test         [Sides];
  ikr_lane_mask_t                                receive_mask      [Sides];
  ikr_lane_mask_t                                partner_mask      [Sides];
  ikr_lane_mask_t                                bad_lanes         [Sides];
  logic             [LaneCount-1:0][     15:0]   lane_corrected    [Sides];
  logic                                          beat_strobe       [Sides];
  logic                                          strobe_first      [Sides];
  logic             [BeatWidth-1:0]              tx_beat           [Sides];
  logic                                          tx_beat_valid     [Sides];
  logic                                          tx_beat_start     [Sides];
  logic             [BeatWidth-1:0]              rx_beat           [Sides];
  logic                                          rx_beat_valid     [Sides];
  logic                                          rx_beat_start     [Sides];
  ikr_fec_fix_t                                  fec_fix           [Sides];
  logic             [BeatWidth-1:0]              pipe_tx_data      [Sides];
  logic                                          pipe_tx_data_valid[Sides];
  logic                                          pipe_tx_start_flit[Sides];
  logic                                          transmit_busy     [Sides];
  logic             [BeatWidth-1:0]              pipe_rx_data      [Sides];
  logic                                          pipe_rx_data_valid[Sides];
  logic                                          pipe_rx_start_flit[Sides];
  logic             [LaneCount-1:0]              pipe_rx_valid     [Sides];
  logic             [LaneCount-1:0]              pipe_rx_elec_idle [Sides];

  for (genvar s = 0; s < Sides; s++) begin : g_side
    ikr_lane_unit #(
        .Cfg(Cfg)
    ) unit (
        .clk(clk),
        .rst_n(rst_n),
        .control(control[s]),
        .lanes_present(lanes_present[s]),
        .tick_us(tick_us[s]),
        .lane_test_start(lane_test_start[s]),
        .lane_test_active(lane_test_active[s]),
        .long_request(long_request[s]),
        .link_in_l0(link_in_l0[s]),
        .lane_test_done(lane_test_done[s]),
        .lane_test_failed(lane_test_failed[s]),
        .choice(choice[s]),
        .lt1_seen(lt1_seen[s]),
        .lanes_some_lost(lanes_some_lost[s]),
        .lanes_all_lost(lanes_all_lost[s]),
        .lane_marked(lane_marked[s]),
        .repair_due(repair_due[s]),
        .long_test(long_test[s]),
        .receive_mask(receive_mask[s]),
        .partner_mask(partner_mask[s]),
        .bad_lanes(bad_lanes[s]),
        .lane_corrected(lane_corrected[s]),
        .beat_strobe(beat_strobe[s]),
        .strobe_first(strobe_first[s]),
        .tx_beat(tx_beat[s]),
        .tx_beat_valid(tx_beat_valid[s]),
        .tx_beat_start(tx_beat_start[s]),
        .rx_beat(rx_beat[s]),
        .rx_beat_valid(rx_beat_valid[s]),
        .rx_beat_start(rx_beat_start[s]),
        .fec_fix(fec_fix[s]),
        .pipe_tx_data(pipe_tx_data[s]),
        .pipe_tx_data_valid(pipe_tx_data_valid[s]),
        .pipe_tx_start_flit(pipe_tx_start_flit[s]),
        .transmit_busy(transmit_busy[s]),
        .pipe_rx_data(pipe_rx_data[s]),
        .pipe_rx_data_valid(pipe_rx_data_valid[s]),
        .pipe_rx_start_flit(pipe_rx_start_flit[s]),
        .pipe_rx_valid(pipe_rx_valid[s]),
        .pipe_rx_elec_idle(pipe_rx_elec_idle[s])
    );
  end

  function automatic void check(bit condition, string what);
    if (condition) passed++;
    else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference functions
  // ---------------------------------------------------------------------------
  // Widest width within the smaller cap with a group of lanes in both masks, lowest group first
  function automatic width_t expected_width(ikr_lane_mask_t own_mask, int unsigned own_cap,
                                            ikr_lane_mask_t other_mask, int unsigned other_cap);
    bit [LaneCount-1:0] usable = own_mask & other_mask;
    int unsigned cap = own_cap < other_cap ? own_cap : other_cap;
    int unsigned lanes = 8;
    while (lanes >= 2) begin
      if (lanes <= cap)
        for (int unsigned group = 0; group < LaneCount / lanes; group++) begin
          bit whole = 1;
          for (int unsigned k = 0; k < lanes; k++) whole &= usable[lanes*group+k];
          if (whole) return '{lanes: lanes, group: group};
        end
      lanes = lanes / 2;
    end
    return '{lanes: 0, group: 0};
  endfunction

  function automatic int unsigned lanes_of(ikr_width_e width);
    case (width)
      WidthX8: return 8;
      WidthX4: return 4;
      WidthX2: return 2;
      default: return 0;
    endcase
  endfunction

  function automatic ikr_width_e width_code(int unsigned lanes);
    case (lanes)
      8: return WidthX8;
      4: return WidthX4;
      2: return WidthX2;
      default: return WidthNone;
    endcase
  endfunction

  // CRC-32 with generator 04C11DB7, start FFFFFFFF, most significant bit first, no final inversion
  function automatic bit [31:0] block_crc(const ref bit [7:0] bytes[LaneBlockBytes]);
    bit [31:0] crc = 32'hFFFF_FFFF;
    for (int i = 0; i < LaneBlockCrcOffset; i++)
    for (int b = 7; b >= 0; b--) begin
      bit feedback = crc[31] ^ bytes[i][b];
      crc = crc << 1;
      if (feedback) crc ^= 32'h04C1_1DB7;
    end
    return crc;
  endfunction

  function automatic bit [31:0] string_crc(string text);
    bit [31:0] crc = 32'hFFFF_FFFF;
    for (int i = 0; i < text.len(); i++)
    for (int b = 7; b >= 0; b--) begin
      bit [7:0] value = text[i];
      bit feedback = crc[31] ^ value[b];
      crc = crc << 1;
      if (feedback) crc ^= 32'h04C1_1DB7;
    end
    return crc;
  endfunction

  function automatic void make_block(ref bit [7:0] bytes[LaneBlockBytes], input bit [7:0] kind,
                                     input int unsigned lane, input bit [7:0] mask,
                                     input bit [7:0] cap);
    bit [31:0] crc;
    foreach (bytes[i]) bytes[i] = 8'h00;
    bytes[0] = kind;
    bytes[1] = 8'(lane);
    bytes[3] = mask;
    bytes[4] = cap;
    crc = block_crc(bytes);
    for (int i = 0; i < 4; i++) bytes[LaneBlockCrcOffset+i] = crc[31-8*i-:8];
  endfunction

  // ---------------------------------------------------------------------------
  // Wire, one direction per sending side
  // ---------------------------------------------------------------------------
  fault_e                           fault          [Sides][LaneCount];
  int unsigned                      noise_ppm      [Sides][LaneCount];
  damage_e                          damage         [Sides][LaneCount];
  int unsigned                      damage_period  [Sides];
  int unsigned                      wire_delay     [Sides];
  int unsigned                      gap_permille   [Sides];
  bit                               wire_on        [Sides];
  longint unsigned                  corrupted_bytes[Sides][LaneCount];
  int unsigned                      unknown_cycles [Sides];
  wire_cycle_t                      wire_queue     [Sides][$];
  int                               block_cycle    [Sides];
  int unsigned                      block_count    [Sides][LaneCount];
  bit                 [        7:0] block_bytes    [Sides][LaneCount][LaneBlockBytes];
  bit                               damaging       [Sides][LaneCount];
  int                               damage_cycle   [Sides][LaneCount];
  bit                 [        7:0] sent_kind      [Sides];

  function automatic void apply_damage(int d, int unsigned lane, ref wire_cycle_t c);
    bit [63:0] bytes = c.data[64*lane+:64];
    int step = block_cycle[d];
    case (damage[d][lane])
      BlockByte:
      if (step == damage_cycle[d][lane]) begin
        int unsigned position = $urandom_range(7);
        bytes[8*position+:8] ^= 8'($urandom_range(255, 1));
      end
      BlockValid: if (step == damage_cycle[d][lane]) c.valid[lane] = 1'b0;
      BlockCut: if (step == 2) c.start_flit = 1'b1;
      BlockLaneByte: if (step == 0) bytes[15:8] = 8'((lane + $urandom_range(7, 1)) % LaneCount);
      BlockCrc: if (step == 3) bytes[8*$urandom_range(7, 4)+$urandom_range(7)] ^= 1'b1;
      default: ;
    endcase
    c.data[64*lane+:64] = bytes;
  endfunction

  // The wire's own copy of each block, so that a changed lane byte can carry a matching CRC
  function automatic void record_block(int d, int unsigned lane, ref wire_cycle_t c);
    int step = block_cycle[d];
    for (int k = 0; k < 8; k++) block_bytes[d][lane][8*step+k] = c.data[64*lane+8*k+:8];
    if (step == 3 && damaging[d][lane] && damage[d][lane] == BlockLaneByte) begin
      bit [7:0] bytes[LaneBlockBytes] = block_bytes[d][lane];
      bit [31:0] crc = block_crc(bytes);
      for (int k = 0; k < 4; k++) c.data[64*lane+8*(4+k)+:8] = crc[31-8*k-:8];
    end
  endfunction

  function automatic wire_cycle_t wire_input(int d);
    wire_cycle_t c;
    c.data = pipe_tx_data[d];
    c.data_valid = pipe_tx_data_valid[d] === 1'b1;
    c.start_flit = pipe_tx_start_flit[d] === 1'b1 && c.data_valid;
    c.valid = wire_on[d] ? '1 : '0;
    c.elec_idle = wire_on[d] ? '0 : '1;
    if (!c.data_valid) c.data = '0;
    else if ($isunknown(pipe_tx_data[d]) || $isunknown(pipe_tx_start_flit[d])) begin
      unknown_cycles[d]++;
      c.data = '0;
    end
    if (c.data_valid) begin
      if (c.start_flit) block_cycle[d] = 0;
      else if (block_cycle[d] >= 0) block_cycle[d] = (block_cycle[d] + 1) % LaneBlockCycles;
      if (block_cycle[d] == 0) sent_kind[d] = c.data[7:0];
    end
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      bit [63:0] original = c.data[64*lane+:64];
      if (c.data_valid && block_cycle[d] >= 0) begin
        if (block_cycle[d] == 0) begin
          damaging[d][lane] = 1'b0;
          if (original[7:0] inside {8'hC1, 8'hC2} && original[15:8] == 8'(lane)) begin
            block_count[d][lane]++;
            damaging[d][lane] = damage[d][lane] != BlockIntact && damage_period[d] != 0 &&
                block_count[d][lane] % damage_period[d] == 0;
            damage_cycle[d][lane] = $urandom_range(3);
          end
        end
        if (damaging[d][lane]) apply_damage(d, lane, c);
        record_block(d, lane, c);
      end
      case (fault[d][lane])
        LaneIdle: begin
          c.valid[lane] = 1'b0;
          c.elec_idle[lane] = 1'b1;
          c.data[64*lane+:64] = '0;
        end
        LaneUnlocked: c.valid[lane] = 1'b0;
        LaneGarbage: if (c.data_valid) c.data[64*lane+:64] = {$urandom, $urandom};
        LaneNoisy:
        if (c.data_valid)
          for (int k = 0; k < 64; k++)
          if ($urandom_range(999_999) < noise_ppm[d][lane]) c.data[64*lane+k] ^= 1'b1;
        default: ;
      endcase
      if (c.data_valid)
        for (int k = 0; k < 8; k++)
        if (c.data[64*lane+8*k+:8] != original[8*k+:8]) corrupted_bytes[d][lane]++;
    end
    return c;
  endfunction

  // A gap holds the queue back; idle cycles behind it are dropped to catch up
  function automatic wire_cycle_t wire_output(int d);
    wire_cycle_t c;
    if (wire_queue[d].size() <= wire_delay[d]) begin
      c = '{data: '0, data_valid: 1'b0, start_flit: 1'b0, valid: '0, elec_idle: '1};
      return c;
    end
    if (gap_permille[d] != 0 && $urandom_range(999) < gap_permille[d]) begin
      c = wire_queue[d][0];
      c.data = '0;
      c.data_valid = 1'b0;
      c.start_flit = 1'b0;
      return c;
    end
    c = wire_queue[d].pop_front();
    while (!c.data_valid && wire_queue[d].size() > wire_delay[d]) c = wire_queue[d].pop_front();
    return c;
  endfunction

  always @(posedge clk) begin
    for (int d = 0; d < Sides; d++) begin
      wire_cycle_t c;
      monitor_transmit(d);
      wire_queue[d].push_back(wire_input(d));
      c = wire_output(d);
      pipe_rx_data[1-d] <= c.data;
      pipe_rx_data_valid[1-d] <= c.data_valid;
      pipe_rx_start_flit[1-d] <= c.start_flit;
      pipe_rx_valid[1-d] <= c.valid;
      pipe_rx_elec_idle[1-d] <= c.elec_idle;
    end
  end

  // ---------------------------------------------------------------------------
  // Packer model: one beat per strobe, new flits only while transmitting
  // ---------------------------------------------------------------------------
  link_e                           link_state     [Sides];
  bit                              transmit       [Sides];
  int unsigned                     packer_latency [Sides];
  packer_beat_t                    packer_pipe    [Sides][$];
  int                              packer_index   [Sides];
  int unsigned                     flit_sequence  [Sides];
  bit              [FlitWidth-1:0] current_flit   [Sides];
  bit              [FlitWidth-1:0] sent_flit      [Sides][int unsigned];
  longint unsigned                 sent_cycle     [Sides][int unsigned];
  longint                          last_strobe    [Sides];
  int unsigned                     strobe_count   [Sides];
  int unsigned                     cadence_errors [Sides];
  int unsigned                     done_count     [Sides];
  int unsigned                     failed_count   [Sides];
  longint unsigned                 done_cycle     [Sides];
  int unsigned                     lt1_count      [Sides];
  int unsigned                     marked_count   [Sides];
  int unsigned                     repair_count   [Sides];
  longint unsigned                 repair_cycle   [Sides];

  function automatic bit [FlitWidth-1:0] new_flit(int s, int unsigned number);
    bit [FlitWidth-1:0] flit;
    for (int i = 0; i < FlitBytes / 4; i++) flit[32*i+:32] = $urandom;
    for (int i = 0; i < 6; i++) flit[8*i+:8] = FlitMagic[47-8*i-:8];
    flit[48+:8] = 8'(s);
    flit[56+:8] = 8'h00;
    flit[64+:32] = number;
    return flit;
  endfunction

  function automatic int unsigned strobe_spacing(ikr_width_e width);
    return 8 / lanes_of(width);
  endfunction

  always @(posedge clk) begin
    for (int s = 0; s < Sides; s++) begin
      automatic packer_beat_t beat = '{valid: 1'b0, start: 1'b0, beat: '0};
      if (rst_n && beat_strobe[s] === 1'b1) begin
        // Strobe cadence in steady flit mode
        if (link_state[s] == LinkFlits && last_strobe[s] >= 0 && choice[s].width != WidthNone &&
            longint'(cycle) - last_strobe[s] != longint'(strobe_spacing(choice[s].width))) begin
          cadence_errors[s]++;
          if (cadence_errors[s] <= 4)
            $error("side %0d strobe %0d cycles after the last at %0d lanes", s,
                   longint'(cycle) - last_strobe[s], lanes_of(choice[s].width));
        end
        last_strobe[s] = longint'(cycle);
        if (strobe_first[s] === 1'b1) begin
          if (packer_index[s] >= 0 && packer_index[s] != FlitBeats - 1) begin
            cadence_errors[s]++;
            $error("side %0d strobe_first after beat %0d", s, packer_index[s]);
          end
          packer_index[s] = transmit[s] ? 0 : -1;
          if (transmit[s]) begin
            flit_sequence[s]++;
            current_flit[s] = new_flit(s, flit_sequence[s]);
            sent_flit[s][flit_sequence[s]] = current_flit[s];
            sent_cycle[s][flit_sequence[s]] = cycle;
          end
        end else if (packer_index[s] >= 0) begin
          packer_index[s]++;
          if (packer_index[s] >= FlitBeats) begin
            cadence_errors[s]++;
            $error("side %0d: no strobe_first after beat 3", s);
            packer_index[s] = -1;
          end
        end
        if (packer_index[s] >= 0)
          beat = '{
              valid: 1'b1,
              start: packer_index[s] == 0,
              beat: current_flit[s][BeatWidth*packer_index[s]+:BeatWidth]
          };
      end
      packer_pipe[s].push_back(beat);
      if (packer_pipe[s].size() >= packer_latency[s]) beat = packer_pipe[s].pop_front();
      else beat = '{valid: 1'b0, start: 1'b0, beat: '0};
      tx_beat[s] <= beat.beat;
      tx_beat_valid[s] <= beat.valid;
      tx_beat_start[s] <= beat.start;
    end
  end

  // ---------------------------------------------------------------------------
  // Link state, as the link state machine would keep it
  // ---------------------------------------------------------------------------
  // With follow_link a side in flits starts its own lane test on lt1_seen or repair_due
  bit follow_link;
  bit started_here[Sides];

  always @(posedge clk) begin
    for (int s = 0; s < Sides; s++) begin
      if (!rst_n) continue;
      if (started_here[s]) begin
        lane_test_start[s] <= 1'b0;
        started_here[s] = 1'b0;
      end
      if (follow_link && link_state[s] == LinkFlits &&
          (lt1_seen[s] === 1'b1 || repair_due[s] === 1'b1)) begin
        link_state[s] = LinkLaneTest;
        transmit[s] = 1'b0;
        lane_test_start[s] <= 1'b1;
        lane_test_active[s] <= 1'b1;
        link_in_l0[s] <= 1'b0;
        started_here[s] = 1'b1;
      end
      if (lane_test_done[s] === 1'b1) begin
        lane_test_active[s] <= 1'b0;
        link_state[s] = LinkFlits;
        transmit[s] = 1'b1;
        done_count[s]++;
        done_cycle[s] = cycle;
        last_strobe[s] = -1;
      end
      if (lane_test_failed[s] === 1'b1) begin
        lane_test_active[s] <= 1'b0;
        link_state[s] = LinkDown;
        transmit[s] = 1'b0;
        failed_count[s]++;
      end
      if (lt1_seen[s] === 1'b1) lt1_count[s]++;
      if (lane_marked[s] === 1'b1) marked_count[s]++;
      if (repair_due[s] === 1'b1) begin
        repair_count[s]++;
        repair_cycle[s] = cycle;
      end
    end
  end

  // Microsecond ticks, shortened so that repair and window times stay short
  int unsigned tick_period = 4;
  int unsigned tick_phase;
  always @(posedge clk) begin
    tick_phase <= (tick_phase + 1) % tick_period;
    for (int s = 0; s < Sides; s++) tick_us[s] <= tick_phase == 0;
  end

  // ---------------------------------------------------------------------------
  // Transmit lanes: flit bytes on the active group, LT0 on the others
  // ---------------------------------------------------------------------------
  int                       capture_cycle [Sides];
  ikr_lane_choice_t         capture_choice[Sides];
  bit               [  7:0] capture_bytes [Sides][FlitBytes];
  int unsigned              flits_striped [Sides];
  int unsigned              lt0_blocks    [Sides];
  int unsigned              stripe_errors [Sides];
  int unsigned              drain_blocks  [Sides];
  bit               [  7:0] lt0_bytes     [Sides][LaneCount][LaneBlockBytes];

  function automatic int unsigned flit_byte(ikr_lane_choice_t chosen, int step, int unsigned lane,
                                            int unsigned position);
    int unsigned lanes = lanes_of(chosen.width);
    return 8 * lanes * step + lanes * position + (lane - lanes * chosen.group);
  endfunction

  function automatic void monitor_transmit(int d);
    ikr_lane_mask_t active;
    int unsigned lanes;
    if (pipe_tx_data_valid[d] !== 1'b1) return;
    if (pipe_tx_start_flit[d] === 1'b1) begin
      ikr_lane_choice_t chosen = choice[d];
      bit [47:0] magic;
      capture_cycle[d] = -1;
      if (chosen.width != WidthNone) begin
        active = ikr_lane_mask_t'(((1 << lanes_of(chosen.width)) - 1) << (lanes_of(
            chosen.width) * chosen.group));
        for (int unsigned lane = 0; lane < LaneCount; lane++)
        if (active[lane])
          for (int unsigned k = 0; k < 8; k++) begin
            int unsigned i = flit_byte(chosen, 0, lane, k);
            if (i < 6) magic[47-8*i-:8] = pipe_tx_data[d][64*lane+8*k+:8];
          end
        if (magic == FlitMagic) begin
          capture_cycle[d] = 0;
          capture_choice[d] = chosen;
        end
      end
    end
    if (capture_cycle[d] < 0) return;
    lanes = lanes_of(capture_choice[d].width);
    active = ikr_lane_mask_t'(((1 << lanes) - 1) << (lanes * capture_choice[d].group));
    for (int unsigned lane = 0; lane < LaneCount; lane++)
    for (int unsigned k = 0; k < 8; k++) begin
      bit [7:0] value = pipe_tx_data[d][64*lane+8*k+:8];
      if (active[lane]) capture_bytes[d][flit_byte(capture_choice[d], capture_cycle[d], lane, k)] = value;
      else lt0_bytes[d][lane][8*(capture_cycle[d]%LaneBlockCycles)+k] = value;
    end

    // LT0 block on each unused lane at every fourth cycle of the flit, and nothing on an absent one
    if (capture_cycle[d] % LaneBlockCycles == LaneBlockCycles - 1)
      for (int unsigned lane = 0; lane < LaneCount; lane++)
      if (!active[lane] && lanes_present[d][lane]) begin
        bit [7:0] bytes[LaneBlockBytes] = lt0_bytes[d][lane];
        bit [31:0] crc = block_crc(bytes);
        bit [31:0] carried = {bytes[28], bytes[29], bytes[30], bytes[31]};
        lt0_blocks[d]++;
        // A lane test block on an unused lane while the active group still carries a flit
        if (bytes[0] inside {8'hC1, 8'hC2} && bytes[1] == 8'(lane) && crc == carried) begin
          drain_blocks[d]++;
          if (drain_blocks[d] <= 2)
            $display("side %0d lane %0d carries a block of kind %02h beside flit bytes at cycle %0d",
                     d, lane, bytes[0], cycle);
        end else if (bytes[0] != 8'hC0 || bytes[1] != 8'(lane) || crc != carried ||
                     bytes[2] != control[d].link_number) begin
          stripe_errors[d]++;
          if (stripe_errors[d] <= 4)
            $error("side %0d lane %0d unused lane block %02h %02h %02h, CRC %08h carried %08h",
                   d, lane, bytes[0], bytes[1], bytes[2], crc, carried);
        end
      end
    capture_cycle[d]++;
    if (capture_cycle[d] == 32 / lanes) begin
      int unsigned number;
      bit [FlitWidth-1:0] flit;
      capture_cycle[d] = -1;
      for (int i = 0; i < 4; i++) number[8*i+:8] = capture_bytes[d][8+i];
      flits_striped[d]++;
      if (!sent_flit[d].exists(number)) begin
        stripe_errors[d]++;
        $error("side %0d put flit %0d on the lanes, which the packer never gave it", d, number);
        return;
      end
      flit = sent_flit[d][number];
      for (int i = 0; i < FlitBytes; i++)
      if (capture_bytes[d][i] != flit[8*i+:8]) begin
        stripe_errors[d]++;
        if (stripe_errors[d] <= 4)
          $error("side %0d flit %0d byte %0d on the lanes is %02h, packer gave %02h (%0d lanes, group %0d)",
                 d, number, i, capture_bytes[d][i], flit[8*i+:8], lanes, capture_choice[d].group);
        break;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Absent lanes: nothing sent on them, and the width cap that lane test blocks carry
  // ---------------------------------------------------------------------------
  ikr_lane_mask_t              present_next  [Sides];
  bit                          cap_watch;
  int unsigned                 absent_sent   [Sides];
  int unsigned                 caps_checked  [Sides];
  int unsigned                 cap_errors    [Sides];

  // A side without lanes 4 to 7 takes at most four lanes, whatever MAX_WIDTH says
  function automatic int unsigned present_cap(ikr_lane_mask_t present, int unsigned cap);
    return (present[7:4] != 4'hF && cap > 4) ? 4 : cap;
  endfunction

  always @(posedge clk) begin
    for (int s = 0; s < Sides; s++) begin
      if (!rst_n || pipe_tx_data_valid[s] !== 1'b1) continue;
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        automatic bit [63:0] word = pipe_tx_data[s][64*lane+:64];
        if (!lanes_present[s][lane]) begin
          if (word != '0) begin
            absent_sent[s]++;
            if (absent_sent[s] <= 4)
              $error("side %0d sent %016h on absent lane %0d at cycle %0d", s, word, lane, cycle);
          end
        end else if (cap_watch && pipe_tx_start_flit[s] === 1'b1 &&
                     word[7:0] inside {8'hC1, 8'hC2} && word[15:8] == 8'(lane)) begin
          automatic int unsigned want =
              present_cap(lanes_present[s], lanes_of(control[s].max_width));
          caps_checked[s]++;
          if (word[39:32] != 8'(want)) begin
            cap_errors[s]++;
            if (cap_errors[s] <= 4)
              $error("side %0d lane %0d block %02h carries cap %0d, expected %0d", s, lane,
                     word[7:0], word[39:32], want);
          end
        end
      end
    end
  end

  // Every cycle that leaves on PIPE, flit or block, is announced by transmit_busy the cycle before,
  // and a beat handed over keeps the unit busy
  int unsigned busy_misses[Sides];
  int unsigned busy_checked[Sides];
  logic busy_before[Sides];

  always @(posedge clk) begin
    for (int s = 0; s < Sides; s++) begin
      busy_before[s] <= rst_n && transmit_busy[s];
      if (!rst_n) continue;
      if (pipe_tx_data_valid[s] === 1'b1) begin
        busy_checked[s]++;
        if (busy_before[s] !== 1'b1) begin
          busy_misses[s]++;
          if (busy_misses[s] <= 4)
            $error("side %0d sent a PIPE cycle at cycle %0d without transmit_busy before it", s,
                   cycle);
        end
      end
      if (tx_beat_valid[s] === 1'b1 && transmit_busy[s] !== 1'b1) begin
        busy_misses[s]++;
        if (busy_misses[s] <= 4) $error("side %0d took a beat while idle at cycle %0d", s, cycle);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Receive beats, checked against the flits of the other side
  // ---------------------------------------------------------------------------
  int                                     receive_index  [Sides];
  bit              [      FlitWidth-1:0]  receive_flit   [Sides];
  int unsigned                            last_received  [Sides];
  int unsigned                            flits_received [Sides];
  int unsigned                            receive_errors [Sides];
  longint unsigned                        expect_from    [Sides];
  bit                                     receive_checking;

  function automatic void receive_flit_done(int s);
    int o = 1 - s;
    int unsigned number = receive_flit[s][64+:32];
    bit [47:0] magic;
    for (int i = 0; i < 6; i++) magic[47-8*i-:8] = receive_flit[s][8*i+:8];
    if (!receive_checking || magic != FlitMagic || receive_flit[s][48+:8] != 8'(o)) return;
    if (!sent_flit[o].exists(number)) begin
      receive_errors[s]++;
      $error("side %0d received flit %0d, never sent", s, number);
      return;
    end
    if (receive_flit[s] != sent_flit[o][number]) begin
      receive_errors[s]++;
      if (receive_errors[s] <= 4)
        for (int i = 0; i < FlitBytes; i++)
        if (receive_flit[s][8*i+:8] != sent_flit[o][number][8*i+:8]) begin
          $error("side %0d flit %0d beat %0d byte %0d is %02h, sent %02h", s, number, i / 64,
                 i % 64, receive_flit[s][8*i+:8], sent_flit[o][number][8*i+:8]);
          break;
        end
      return;
    end
    if (number <= last_received[s]) begin
      receive_errors[s]++;
      $error("side %0d received flit %0d after flit %0d", s, number, last_received[s]);
      return;
    end
    for (int unsigned q = last_received[s] + 1; q < number; q++)
    if (sent_cycle[o].exists(q) && sent_cycle[o][q] >= expect_from[s]) begin
      receive_errors[s]++;
      if (receive_errors[s] <= 4) $error("side %0d lost flit %0d", s, q);
    end
    last_received[s] = number;
    flits_received[s]++;
  endfunction

  always @(posedge clk) begin
    for (int s = 0; s < Sides; s++) begin
      if (!rst_n || rx_beat_valid[s] !== 1'b1) continue;
      if (rx_beat_start[s] === 1'b1) receive_index[s] = 0;
      else if (receive_index[s] >= 0) receive_index[s]++;
      if (receive_index[s] < 0 || receive_index[s] >= FlitBeats) begin
        receive_index[s] = -1;
        continue;
      end
      receive_flit[s][BeatWidth*receive_index[s]+:BeatWidth] = rx_beat[s];
      if (receive_index[s] == FlitBeats - 1) receive_flit_done(s);
    end
  end

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------
  function automatic ikr_port_control_t default_control();
    ikr_port_control_t c = '0;
    c.enable = 1'b1;
    c.link_number = 8'd5;
    c.max_width = WidthX8;
    c.repair_enable = 1'b1;
    c.repair_time_us = 16'd1000;
    c.lane_error_limit = 16'd1000;
    c.lane_error_window_us = 16'd100;
    c.run_recovery_limit = 4'd4;
    c.run_recovery_window_us = 16'd10000;
    c.stable_blocks = 8'd16;
    c.recovery_timeout = 16'd8000;
    c.recovery_run = 8'd8;
    return c;
  endfunction

  function automatic void heal_all();
    for (int d = 0; d < Sides; d++) begin
      for (int lane = 0; lane < LaneCount; lane++) begin
        fault[d][lane] = LaneGood;
        noise_ppm[d][lane] = 0;
        damage[d][lane] = BlockIntact;
      end
      damage_period[d] = 0;
      gap_permille[d] = 0;
    end
  endfunction

  task automatic reset_all(int unsigned delay = 4);
    @(posedge clk);
    rst_n <= 1'b0;
    heal_all();
    for (int s = 0; s < Sides; s++) begin
      control[s] <= default_control();
      lanes_present[s] <= present_next[s];
      lane_test_start[s] <= 1'b0;
      lane_test_active[s] <= 1'b0;
      long_request[s] <= 1'b0;
      link_in_l0[s] <= 1'b0;
      fec_fix[s] <= '0;
      link_state[s] = LinkDown;
      transmit[s] = 1'b0;
      packer_pipe[s].delete();
      packer_index[s] = -1;
      packer_latency[s] = PackerLatency;
      sent_flit[s].delete();
      sent_cycle[s].delete();
      flit_sequence[s] = 0;
      last_received[s] = 0;
      receive_index[s] = -1;
      expect_from[s] = '1;
      last_strobe[s] = -1;
      wire_queue[s].delete();
      wire_delay[s] = delay;
      wire_on[s] = 1'b1;
      block_cycle[s] = -1;
      capture_cycle[s] = -1;
      sent_kind[s] = 8'h00;
      lt1_count[s] = 0;
      marked_count[s] = 0;
      repair_count[s] = 0;
      for (int lane = 0; lane < LaneCount; lane++) begin
        corrupted_bytes[s][lane] = 0;
        block_count[s][lane] = 0;
        damaging[s][lane] = 1'b0;
      end
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic start_lane_test(int s, bit long_lane_test = 0);
    link_state[s] = LinkLaneTest;
    transmit[s] = 1'b0;
    lane_test_start[s] <= 1'b1;
    lane_test_active[s] <= 1'b1;
    long_request[s] <= long_lane_test;
    link_in_l0[s] <= 1'b0;
    @(posedge clk);
    lane_test_start[s] <= 1'b0;
  endtask

  // Both sides, the second one later by offset cycles; ended is set when both ended or failed
  task automatic lane_test(output bit ended, input int unsigned timeout = 6000,
                           input int unsigned offset = 0, input int first = 0,
                           input bit long_lane_test = 0);
    int unsigned done_before[Sides];
    int unsigned failed_before[Sides];
    bit finished[Sides];
    for (int s = 0; s < Sides; s++) begin
      done_before[s] = done_count[s];
      failed_before[s] = failed_count[s];
    end
    fork
      start_lane_test(first, long_lane_test);
      begin
        repeat (offset) @(posedge clk);
        start_lane_test(1 - first);
      end
    join
    for (int unsigned i = 0; i < timeout; i++) begin
      for (int s = 0; s < Sides; s++)
        finished[s] = done_count[s] != done_before[s] || failed_count[s] != failed_before[s];
      if (finished[0] && finished[1]) break;
      @(posedge clk);
    end
    ended = finished[0] && finished[1];
  endtask

  // Leave a lane test that cannot end, as the link's timers would
  task automatic abandon_lane_test();
    for (int s = 0; s < Sides; s++) begin
      lane_test_active[s] <= 1'b0;
      link_state[s] = LinkDown;
      transmit[s] = 1'b0;
    end
    @(posedge clk);
  endtask

  // Lanes outside good[d] broken from side d, with one of the faults that stop a lane for good
  function automatic void break_lanes(ikr_lane_mask_t good[Sides], bit vary = 0);
    for (int d = 0; d < Sides; d++)
    for (int lane = 0; lane < LaneCount; lane++)
    if (!good[d][lane]) begin
      int unsigned draw = vary ? $urandom_range(2) : 0;
      fault[d][lane] = draw == 0 ? LaneIdle : draw == 1 ? LaneUnlocked : LaneGarbage;
    end
  endfunction

  // Outcome of a lane test with good[d] the lanes that work from side d and caps in lanes
  function automatic void check_outcome(string label, bit ended, ikr_lane_mask_t good[Sides],
                                        int unsigned cap[Sides]);
    width_t expected = expected_width(good[1], cap[0], good[0], cap[1]);
    if (good[0] == 0 || good[1] == 0) begin
      check(!ended, $sformatf("%s: lane test ended with an empty receive mask", label));
      return;
    end
    check(ended, $sformatf("%s: lane test did not end on both sides (done %0d %0d, failed %0d %0d)",
                           label, done_count[0], done_count[1], failed_count[0], failed_count[1]));
    if (!ended) return;
    for (int s = 0; s < Sides; s++) begin
      check(receive_mask[s] == good[1-s] && partner_mask[s] == good[s],
            $sformatf("%s: side %0d masks %02h and partner %02h, expected %02h and %02h", label, s,
                      receive_mask[s], partner_mask[s], good[1-s], good[s]));
      if (expected.lanes == 0) begin
        check(link_state[s] == LinkDown,
              $sformatf("%s: side %0d ended at %0d lanes group %0d, no group is usable", label, s,
                        lanes_of(choice[s].width), choice[s].group));
        continue;
      end
      check(link_state[s] == LinkFlits && choice[s].width == width_code(expected.lanes) &&
                (expected.lanes == 8 || choice[s].group == GroupWidth'(expected.group)),
            $sformatf("%s: side %0d ended at %0d lanes group %0d (failed %0d), expected %0d group %0d",
                      label, s, lanes_of(choice[s].width), choice[s].group,
                      link_state[s] == LinkDown, expected.lanes, expected.group));
    end
  endfunction

  task automatic lane_test_case(string label, ikr_lane_mask_t good[Sides], int unsigned cap[Sides],
                                bit vary = 0, int unsigned delay = 4);
    bit ended;
    reset_all(delay);
    for (int s = 0; s < Sides; s++) begin
      ikr_port_control_t c = default_control();
      c.max_width = width_code(cap[s]);
      c.stable_blocks = 8'd2;
      control[s] <= c;
    end
    break_lanes(good, vary);
    @(posedge clk);
    lane_test(ended, (good[0] == 0 || good[1] == 0) ? 600 : 2000 + 4 * delay);
    check_outcome(label, ended, good, cap);
    if (!ended) abandon_lane_test();
  endtask

  // Flits both ways at the width in use; every flit sent once both sides are at it must arrive
  task automatic run_flits(string label, int unsigned flits);
    longint unsigned start;
    longint unsigned stop;
    int unsigned received_before[Sides];
    int unsigned striped_before[Sides];
    for (int s = 0; s < Sides; s++) begin
      link_in_l0[s] <= 1'b1;
      received_before[s] = flits_received[s];
      striped_before[s] = flits_striped[s];
    end
    repeat (wire_delay[0] + wire_delay[1] + 40) @(posedge clk);
    receive_checking = 1'b1;
    start = cycle;
    for (int s = 0; s < Sides; s++) expect_from[s] = start;
    repeat (flits * ikr_flit_cycles(choice[0].width)) @(posedge clk);
    stop = cycle;
    for (int s = 0; s < Sides; s++) expect_from[s] = '1;
    repeat (wire_delay[0] + wire_delay[1] + 80 + 20 * gap_permille[0]) @(posedge clk);
    receive_checking = 1'b0;
    for (int s = 0; s < Sides; s++) begin
      int unsigned sent_after = 0;
      int o = 1 - s;
      int unsigned q;
      if (sent_cycle[o].first(q))
        do
          if (sent_cycle[o][q] >= start && sent_cycle[o][q] < stop && q > last_received[s])
            sent_after++;
        while (sent_cycle[o].next(q));
      check(sent_after == 0 && receive_errors[s] == 0,
            $sformatf("%s: side %0d %0d flits sent to it never arrived, %0d receive errors", label,
                      s, sent_after, receive_errors[s]));
      check(flits_received[s] - received_before[s] >= flits / 2,
            $sformatf("%s: side %0d received %0d flits, expected about %0d", label, s,
                      flits_received[s] - received_before[s], flits));
      check(flits_striped[s] - striped_before[s] >= flits / 2 && stripe_errors[s] == 0 &&
                cadence_errors[s] == 0 && unknown_cycles[s] == 0,
            $sformatf("%s: side %0d %0d flits on the lanes, %0d lane errors, %0d strobe errors, %0d unknown cycles",
                      label, s, flits_striped[s] - striped_before[s], stripe_errors[s],
                      cadence_errors[s], unknown_cycles[s]));
      receive_errors[s] = 0;
      stripe_errors[s] = 0;
      cadence_errors[s] = 0;
      unknown_cycles[s] = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  function automatic void begin_test(string name);
    $display("lane unit test %s at cycle %0d", name, cycle);
  endfunction

  // The reference functions against the examples of the lane chapter
  task automatic test_references();
    bit [7:0] bytes[LaneBlockBytes];
    width_t w;
    begin_test("references");
    check(string_crc("123456789") == 32'h0376_E6E7, "CRC-32/MPEG-2 check value");
    make_block(bytes, 8'hC1, 3, 8'hFF, 8'd8);
    check({bytes[28], bytes[29], bytes[30], bytes[31]} == 32'hA894_2C1F, "CRC of the LT1 example");
    make_block(bytes, 8'hC0, 5, 8'h0F, 8'd8);
    check({bytes[28], bytes[29], bytes[30], bytes[31]} == 32'hACAC_DB7B, "CRC of the LT0 example");
    w = expected_width(8'hFF, 8, 8'hFF, 8);
    check(w.lanes == 8 && w.group == 0, "width table row 1");
    w = expected_width(8'hDF, 8, 8'hFF, 8);
    check(w.lanes == 4 && w.group == 0, "width table row 2");
    w = expected_width(8'hFE, 8, 8'hEF, 8);
    check(w.lanes == 2 && w.group == 1, "width table row 3");
    w = expected_width(8'hFF, 4, 8'hFF, 8);
    check(w.lanes == 4 && w.group == 0, "width table row 4");
    w = expected_width(8'h55, 8, 8'hFF, 8);
    check(w.lanes == 0, "width table row 5");
  endtask

  // The package's decision function against the model, every mask pair and cap pair
  task automatic test_decision_function();
    int unsigned mismatches;
    begin_test("decision_function");
    for (int cap_own = 1; cap_own <= 3; cap_own++)
    for (int cap_other = 1; cap_other <= 3; cap_other++)
    for (int own = 0; own < 256; own++)
    for (int other = 0; other < 256; other++) begin
      width_t w = expected_width(8'(own), lanes_of(ikr_width_e'(cap_own)), 8'(other),
                                 lanes_of(ikr_width_e'(cap_other)));
      ikr_lane_choice_t got = ikr_width_decision(8'(own), ikr_width_e'(cap_own), 8'(other),
                                                 ikr_width_e'(cap_other));
      if (got.width != width_code(w.lanes) || (w.lanes != 0 && w.lanes != 8 &&
                                               got.group != GroupWidth'(w.group))) begin
        mismatches++;
        if (mismatches <= 4)
          $error("decision %02h/%0d %02h/%0d gives %0d lanes group %0d, expected %0d group %0d",
                 own, cap_own, other, cap_other, lanes_of(got.width), got.group, w.lanes, w.group);
      end
    end
    check(mismatches == 0, $sformatf("%0d decisions differ from the width rule", mismatches));
  endtask

  // Faults that force each width and group, then flits both ways
  task automatic test_round_trip();
    ikr_lane_mask_t good[Sides];
    int unsigned cap[Sides];
    begin_test("round_trip");
    for (int unsigned item = 0; item < 7; item++) begin
      bit ended;
      int unsigned lanes = item == 0 ? 8 : item < 3 ? 4 : 2;
      int unsigned group = item == 0 ? 0 : item < 3 ? item - 1 : item - 3;
      string label;
      good = '{8'hFF, 8'hFF};
      cap = '{8, 8};
      // Break the lower groups, half of them in each direction
      if (lanes == 4 && group == 1) good[item%2] = 8'hFF & ~(8'h01 << $urandom_range(3));
      if (lanes == 2) begin
        cap[$urandom_range(1)] = 2;
        for (int g = 0; g < int'(group); g++) good[g%2][2*g+$urandom_range(1)] = 1'b0;
      end
      if (lanes == 4 && group == 0) good[1][4+$urandom_range(3)] = 1'b0;
      label = $sformatf("round trip %0d lanes group %0d", lanes, group);
      reset_all($urandom_range(24, 2));
      for (int s = 0; s < Sides; s++) begin
        ikr_port_control_t c = default_control();
        c.max_width = width_code(cap[s]);
        control[s] <= c;
        gap_permille[s] = $urandom_range(1) * 10;
      end
      break_lanes(good, 1);
      @(posedge clk);
      lane_test(ended);
      check_outcome(label, ended, good, cap);
      if (!ended) begin
        abandon_lane_test();
        continue;
      end
      check(lanes_of(choice[0].width) == lanes && (lanes == 8 || choice[0].group == group),
            $sformatf("%s: forced width not reached", label));
      run_flits(label, 120);
    end
  endtask

  // Lane tests over mask pairs: every pair at each cap pair given, then random pairs and faults
  task automatic test_mask_pairs(int unsigned random_pairs);
    ikr_lane_mask_t good[Sides];
    int unsigned cap[Sides];
    int unsigned caps[3] = '{8, 4, 2};
    begin_test("mask_pairs");
    for (int unsigned i = 0; i < random_pairs; i++) begin
      int unsigned draw = $urandom_range(9);
      // Mostly one or two lanes down, so that every width is reached
      for (int d = 0; d < Sides; d++) begin
        good[d] = 8'hFF;
        if (draw < 7) repeat ($urandom_range(2)) good[d][$urandom_range(7)] = 1'b0;
        else good[d] = 8'($urandom_range(255));
        cap[d] = caps[$urandom_range(2)];
      end
      lane_test_case($sformatf("masks %02h %02h caps %0d %0d", good[0], good[1], cap[0], cap[1]),
                     good, cap, 1);
    end
  endtask

  // Each first mask against second masks spaced by stride, from an offset that moves with it
  task automatic test_every_mask_pair(int unsigned cap0, int unsigned cap1, int unsigned stride);
    ikr_lane_mask_t good[Sides];
    int unsigned cap[Sides] = '{cap0, cap1};
    begin_test($sformatf("every_mask_pair caps %0d %0d stride %0d", cap0, cap1, stride));
    for (int a = 0; a < 256; a++)
    for (int k = 0; k < 256; k += stride) begin
      good = '{8'(a), 8'((k + 11 * a) % 256)};
      lane_test_case($sformatf("masks %02h %02h caps %0d %0d", good[0], good[1], cap0, cap1),
                     good, cap);
    end
  endtask

  // Every Nth block of one lane damaged: that lane never counts good
  task automatic test_block_checker();
    ikr_lane_mask_t good[Sides];
    int unsigned cap[Sides] = '{8, 8};
    damage_e kinds[4] = '{BlockByte, BlockValid, BlockLaneByte, BlockCrc};
    begin_test("block_checker");
    foreach (kinds[k]) begin
      bit ended;
      int unsigned lane = $urandom_range(7);
      int d = $urandom_range(1);
      string label = $sformatf("%s on lane %0d from side %0d", kinds[k].name(), lane, d);
      reset_all();
      damage[d][lane] = kinds[k];
      damage_period[d] = 7;
      good = '{8'hFF, 8'hFF};
      good[d][lane] = 1'b0;
      lane_test(ended);
      check_outcome(label, ended, good, cap);
      if (!ended) abandon_lane_test();
    end

    // A start_flit in the middle of every seventh block cuts blocks on every lane
    begin
      bit ended;
      reset_all();
      damage[0][0] = BlockCut;
      damage_period[0] = 7;
      lane_test(ended, 1500);
      check(!ended, "lane test ended although every seventh block was cut on every lane");
      damage[0][0] = BlockIntact;
      for (int unsigned i = 0; i < 4000 && !(link_state[0] == LinkFlits &&
                                             link_state[1] == LinkFlits); i++)
        @(posedge clk);
      check(link_state[0] == LinkFlits && link_state[1] == LinkFlits && choice[0].width == WidthX8 &&
                choice[1].width == WidthX8,
            $sformatf("lane test after the cuts ended: %0d %0d, widths %0d %0d", done_count[0],
                      done_count[1], lanes_of(choice[0].width), lanes_of(choice[1].width)));
    end
  endtask

  // LT1 on an active lane outside a lane test; LT0, flits and LT1 on unused lanes do nothing
  task automatic test_lt1_seen();
    ikr_lane_mask_t good[Sides] = '{8'hFF, 8'hDF};
    int unsigned cap[Sides] = '{8, 8};
    int unsigned seen_before;
    bit ended;
    begin_test("lt1_seen");
    reset_all(10);
    begin
      // Side 1 must not freeze on the LT0 of the unused lanes before side 0 joins
      ikr_port_control_t c = default_control();
      c.stable_blocks = 8'd200;
      control[1] <= c;
    end
    break_lanes(good);
    lane_test(ended);
    check_outcome("lt1_seen setup", ended, good, cap);
    if (!ended) begin
      abandon_lane_test();
      return;
    end
    heal_all();
    for (int s = 0; s < Sides; s++) link_in_l0[s] <= 1'b1;
    repeat (600) @(posedge clk);
    check(lt1_count[0] == 0 && lt1_count[1] == 0,
          $sformatf("lt1_seen pulsed %0d and %0d times in L0 at x4", lt1_count[0], lt1_count[1]));

    // LT1 that arrive good on the unused lanes only
    for (int lane = 0; lane < 4; lane++) fault[1][lane] = LaneGarbage;
    start_lane_test(1);
    repeat (400) @(posedge clk);
    check(lt1_count[0] == 0, "lt1_seen pulsed for LT1 on unused lanes");

    // And on the active lanes
    seen_before = lt1_count[0];
    heal_all();
    repeat (20 + 8 * LaneBlockCycles) @(posedge clk);
    check(lt1_count[0] > seen_before, "no lt1_seen for LT1 on the active lanes");
    check(lt1_count[1] == 0, "lt1_seen pulsed on the side in its lane test");
    start_lane_test(0);
    for (int unsigned i = 0; i < 6000 && !(link_state[0] == LinkFlits && link_state[1] == LinkFlits);
         i++)
      @(posedge clk);
    check(link_state[0] == LinkFlits && link_state[1] == LinkFlits && choice[0].width == WidthX8,
          "the lane test that lt1_seen started did not end at x8");
  endtask

  // Some and all active lanes lost for 4 cycles; unused lanes do not count
  task automatic watch_lost(int s, int unsigned cycles, output int unsigned some_first,
                            output int unsigned all_first);
    some_first = NoLimit;
    all_first  = NoLimit;
    for (int unsigned i = 0; i < cycles; i++) begin
      @(posedge clk);
      if (lanes_some_lost[s] === 1'b1 && some_first == NoLimit) some_first = i;
      if (lanes_all_lost[s] === 1'b1 && all_first == NoLimit) all_first = i;
    end
  endtask

  task automatic test_lanes_lost();
    ikr_lane_mask_t good[Sides] = '{8'hBF, 8'hFF};
    ikr_lane_mask_t all_good[Sides] = '{8'hFF, 8'hFF};
    int unsigned cap[Sides] = '{8, 8};
    int unsigned some_first;
    int unsigned all_first;
    int unsigned delay = 6;
    bit ended;
    begin_test("lanes_lost");
    reset_all(delay);
    lane_test(ended);
    check_outcome("lanes lost setup at x8", ended, all_good, cap);
    for (int s = 0; s < Sides; s++) link_in_l0[s] <= 1'b1;
    repeat (100) @(posedge clk);

    // Three cycles are not a loss
    fault[0][3] = LaneUnlocked;
    repeat (3) @(posedge clk);
    fault[0][3] = LaneGood;
    watch_lost(1, 60, some_first, all_first);
    check(some_first == NoLimit && all_first == NoLimit, "a lane lost for 3 cycles was reported");

    fault[0][3] = LaneUnlocked;
    watch_lost(1, 60, some_first, all_first);
    check(some_first >= delay + 3 && some_first <= delay + 12 && all_first == NoLimit,
          $sformatf("one lane lost: some after %0d cycles, all after %0d, wire delay %0d",
                    some_first, all_first, delay));
    for (int lane = 0; lane < LaneCount; lane++) fault[0][lane] = LaneIdle;
    watch_lost(1, 60, some_first, all_first);
    check(all_first <= delay + 12 && lanes_some_lost[1] !== 1'b1,
          $sformatf("every lane lost: all after %0d cycles, some_lost %b at the end", all_first,
                    lanes_some_lost[1]));
    heal_all();
    repeat (40) @(posedge clk);
    check(lanes_some_lost[1] !== 1'b1 && lanes_all_lost[1] !== 1'b1,
          "lost levels stay high after the lanes healed");

    // At x4 on group 0 the unused lanes may go
    break_lanes(good);
    lane_test(ended);
    check_outcome("lanes lost setup at x4", ended, good, cap);
    for (int s = 0; s < Sides; s++) link_in_l0[s] <= 1'b1;
    repeat (100) @(posedge clk);
    for (int lane = 4; lane < LaneCount; lane++) fault[1][lane] = LaneIdle;
    watch_lost(0, 60, some_first, all_first);
    check(some_first == NoLimit && all_first == NoLimit, "unused lanes lost were reported");
    fault[1][2] = LaneIdle;
    watch_lost(0, 60, some_first, all_first);
    check(some_first <= delay + 12 && all_first == NoLimit,
          $sformatf("active lane 2 lost at x4: some after %0d, all after %0d", some_first,
                    all_first));
    heal_all();
    repeat (40) @(posedge clk);
  endtask

  // Corrected positions on side 1 at a width: lane w*g + (i mod w)
  task automatic correct_positions(int s, int unsigned pulses, bit [7:0] only_lane,
                                   ref longint unsigned expected[LaneCount]);
    int unsigned lanes = lanes_of(choice[s].width);
    for (int unsigned p = 0; p < pulses; p++) begin
      ikr_fec_fix_t fix = '0;
      for (int k = 0; k < FecCodewords; k++) begin
        int unsigned position;
        if ($urandom_range(2) == 0 && only_lane == 8'hFF) continue;
        do position = $urandom_range(FlitBytes - 1);
        while (only_lane != 8'hFF &&
               lanes * choice[s].group + position % lanes != only_lane);
        fix.valid[k] = 1'b1;
        fix.position[k] = 8'(position);
        expected[lanes*choice[s].group+position%lanes]++;
      end
      fec_fix[s] <= fix;
      @(posedge clk);
      fec_fix[s] <= '0;
      repeat ($urandom_range(3)) @(posedge clk);
    end
    repeat (8) @(posedge clk);
  endtask

  function automatic void check_counters(string label, int s,
                                         const ref longint unsigned expected[LaneCount]);
    for (int lane = 0; lane < LaneCount; lane++) begin
      longint unsigned want = Cfg.fec_enable ? (expected[lane] > 16'hFFFF ? 16'hFFFF :
                                                expected[lane]) : 0;
      check(lane_corrected[s][lane] == want,
            $sformatf("%s: lane %0d corrected count %0d, expected %0d", label, lane,
                      lane_corrected[s][lane], want));
    end
  endfunction

  task automatic test_corrected_counters();
    ikr_lane_mask_t setups[3][Sides] = '{'{8'hFF, 8'hFF}, '{8'hFF, 8'hFD}, '{8'hFE, 8'hFB}};
    int unsigned caps[3][Sides] = '{'{8, 8}, '{8, 8}, '{2, 8}};
    longint unsigned expected[LaneCount];
    begin_test("corrected_counters");
    foreach (setups[i]) begin
      bit ended;
      reset_all();
      for (int s = 0; s < Sides; s++) begin
        ikr_port_control_t c = default_control();
        c.max_width = width_code(caps[i][s]);
        c.lane_error_limit = 16'd0;
        control[s] <= c;
      end
      break_lanes(setups[i]);
      @(posedge clk);
      lane_test(ended);
      check_outcome("corrected counters setup", ended, setups[i], caps[i]);
      if (!ended) begin
        abandon_lane_test();
        continue;
      end
      heal_all();
      link_in_l0[1] <= 1'b1;
      foreach (expected[lane]) expected[lane] = 0;
      correct_positions(1, 300, 8'hFF, expected);
      check_counters($sformatf("%0d lanes group %0d", lanes_of(choice[1].width), choice[1].group),
                     1, expected);
      check(marked_count[1] == 0 && bad_lanes[1] == 0, "a lane was marked with LIMIT 0");
    end

    // Clear, then saturation at x2 on group 1
    control[1].lane_counts_clear <= 1'b1;
    @(posedge clk);
    control[1].lane_counts_clear <= 1'b0;
    repeat (4) @(posedge clk);
    foreach (expected[lane]) expected[lane] = 0;
    check_counters("after CLEAR_COUNTS", 1, expected);
    if (Cfg.fec_enable) begin
      for (int unsigned p = 0; p < 21846; p++) begin
        ikr_fec_fix_t fix = '0;
        fix.valid = '1;
        for (int k = 0; k < FecCodewords; k++)
          fix.position[k] = 8'(2 * choice[1].group + 2 * $urandom_range(125));
        expected[2*choice[1].group] += FecCodewords;
        fec_fix[1] <= fix;
        @(posedge clk);
      end
      fec_fix[1] <= '0;
      repeat (8) @(posedge clk);
      check_counters("saturation", 1, expected);
    end
  endtask

  // A lane marked bad for corrected symbols, its hold-off, the repair and a second mark
  task automatic mark_lane(int s, int unsigned lane, int unsigned count);
    longint unsigned expected[LaneCount];
    correct_positions(s, (count + FecCodewords - 1) / FecCodewords, 8'(lane), expected);
  endtask

  task automatic wait_repair(int s, int unsigned cycles, output longint unsigned after);
    int unsigned count_before = repair_count[s];
    longint unsigned start = cycle;
    after = NoLimit;
    for (int unsigned i = 0; i < cycles; i++) begin
      @(posedge clk);
      if (repair_count[s] != count_before) begin
        after = cycle - start;
        return;
      end
    end
  endtask

  task automatic enter_l0();
    for (int s = 0; s < Sides; s++) link_in_l0[s] <= 1'b1;
    @(posedge clk);
  endtask

  task automatic test_marks_and_repair();
    localparam int unsigned RepairUs = 40;
    int unsigned repair_cycles = RepairUs * tick_period;
    ikr_lane_mask_t all_good[Sides] = '{8'hFF, 8'hFF};
    ikr_lane_mask_t lane6_out[Sides] = '{8'hBF, 8'hFF};
    int unsigned cap[Sides] = '{8, 8};
    longint unsigned after;
    bit ended;
    begin_test("marks_and_repair");
    reset_all(8);
    for (int s = 0; s < Sides; s++) begin
      ikr_port_control_t c = default_control();
      c.lane_error_limit = 16'd20;
      c.lane_error_window_us = 16'd50;
      c.repair_time_us = 16'(RepairUs);
      control[s] <= c;
    end
    @(posedge clk);
    lane_test(ended);
    check_outcome("marks setup", ended, all_good, cap);
    enter_l0();
    if (!Cfg.fec_enable) begin
      mark_lane(1, 6, 60);
      check(marked_count[1] == 0 && bad_lanes[1] == 0, "lite build marked a lane");
      return;
    end

    // LIMIT is not yet above LIMIT, twice LIMIT plus two is above it in one window at least
    mark_lane(1, 2, 18);
    check(marked_count[1] == 0 && bad_lanes[1] == 0, "a lane marked at LIMIT");
    mark_lane(1, 6, 42);
    check(marked_count[1] == 1 && bad_lanes[1] == 8'h40,
          $sformatf("lane 6 marked %0d times, BAD_LANES %02h", marked_count[1], bad_lanes[1]));

    // The mark keeps lane 6 out, then the repair comes after the hold-off and REPAIR_TIME
    lane_test(ended);
    check_outcome("lane 6 marked", ended, lane6_out, cap);
    enter_l0();
    wait_repair(1, 6 * repair_cycles, after);
    check(after >= 2 * repair_cycles && after <= 3 * repair_cycles,
          $sformatf("repair after the first mark due after %0d cycles, REPAIR_TIME is %0d", after,
                    repair_cycles));
    check(bad_lanes[1] == 0, $sformatf("BAD_LANES %02h after the hold-off", bad_lanes[1]));
    lane_test(ended);
    check_outcome("repair after the first mark", ended, all_good, cap);

    // A second mark of the same lane holds it off twice as long
    enter_l0();
    mark_lane(1, 6, 42);
    check(marked_count[1] == 2, "second mark of lane 6 missing");
    lane_test(ended);
    check_outcome("lane 6 marked again", ended, lane6_out, cap);
    enter_l0();
    wait_repair(1, 8 * repair_cycles, after);
    check(after >= 3 * repair_cycles && after <= 4 * repair_cycles,
          $sformatf("repair after the second mark due after %0d cycles, expected 3 REPAIR_TIME (%0d)",
                    after, 3 * repair_cycles));
  endtask

  // Repair from a lane healed at x4: due on both sides, and never with REPAIR_ENABLE clear or
  // with a cap of 4 on one side
  task automatic test_repair_conditions();
    localparam int unsigned RepairUs = 30;
    int unsigned repair_cycles = RepairUs * tick_period;
    ikr_lane_mask_t lane5_out[Sides] = '{8'hDF, 8'hFF};
    int unsigned cap[Sides] = '{8, 8};
    int unsigned capped[Sides] = '{4, 8};
    longint unsigned after[Sides];
    bit ended;
    begin_test("repair_conditions");
    for (int variant = 0; variant < 3; variant++) begin
      string label = variant == 0 ? "repair" : variant == 1 ? "REPAIR_ENABLE clear" :
          "MAX_WIDTH 4 on side 0";
      reset_all($urandom_range(200, 4));
      for (int s = 0; s < Sides; s++) begin
        ikr_port_control_t c = default_control();
        c.repair_time_us = 16'(RepairUs);
        c.repair_enable = variant != 1;
        if (variant == 2 && s == 0) c.max_width = WidthX4;
        control[s] <= c;
      end
      break_lanes(lane5_out);
      @(posedge clk);
      lane_test(ended);
      if (variant == 2) check_outcome(label, ended, lane5_out, capped);
      else check_outcome(label, ended, lane5_out, cap);
      heal_all();
      enter_l0();
      fork
        wait_repair(0, 4 * repair_cycles + 600, after[0]);
        wait_repair(1, 4 * repair_cycles + 600, after[1]);
      join
      for (int s = 0; s < Sides; s++)
        if (variant == 0)
          check(after[s] >= repair_cycles && after[s] <= 2 * repair_cycles + 2 * wire_delay[0] + 100,
                $sformatf("%s: side %0d due after %0d cycles, REPAIR_TIME %0d", label, s, after[s],
                          repair_cycles));
        else check(after[s] == NoLimit, $sformatf("%s: side %0d repair due", label, s));
    end
  endtask

  // Design review L3: the lane test of a repair from x4, started by one side's repair_due and
  // joined by the other on lt1_seen, must find x8 again
  task automatic test_repair_lane_test(int unsigned delay);
    ikr_lane_mask_t lane5_out[Sides] = '{8'hDF, 8'hFF};
    ikr_lane_mask_t all_good[Sides] = '{8'hFF, 8'hFF};
    int unsigned cap[Sides] = '{8, 8};
    int unsigned done_before[Sides];
    string label = $sformatf("repair lane test at wire delay %0d", delay);
    bit ended;
    begin_test(label);
    reset_all(delay);
    for (int s = 0; s < Sides; s++) begin
      ikr_port_control_t c = default_control();
      c.repair_time_us = 16'd20;
      control[s] <= c;
    end
    break_lanes(lane5_out);
    @(posedge clk);
    lane_test(ended);
    check_outcome({label, ", degraded"}, ended, lane5_out, cap);
    heal_all();
    enter_l0();
    for (int s = 0; s < Sides; s++) done_before[s] = done_count[s];
    follow_link = 1'b1;
    for (int unsigned i = 0; i < 20000 && !(done_count[0] != done_before[0] &&
                                            done_count[1] != done_before[1]); i++)
      @(posedge clk);
    follow_link = 1'b0;
    ended = done_count[0] != done_before[0] && done_count[1] != done_before[1];
    check_outcome(label, ended, all_good, cap);
  endtask

  // A long lane test drops a lane that fails one block in fifty; the flag reaches the other side
  task automatic test_long_lane_test();
    ikr_lane_mask_t good[Sides] = '{8'hF7, 8'hFF};
    int unsigned cap[Sides] = '{8, 8};
    bit ended;
    begin_test("long_lane_test");
    reset_all();
    damage[0][3] = BlockCrc;
    damage_period[0] = 50;
    lane_test(ended, 20000, 0, 0, 1);
    check(long_test[0] === 1'b1 && long_test[1] === 1'b1,
          $sformatf("long_test %b %b after a long request on side 0", long_test[0], long_test[1]));
    check_outcome("long lane test", ended, good, cap);
  endtask

  // Design review L1: one side freezes first and ends while its LT2 tail still arrives
  task automatic test_freeze_first(int unsigned delay, int first);
    ikr_lane_mask_t good[Sides] = '{8'hFF, 8'hFF};
    int unsigned cap[Sides] = '{8, 8};
    string label = $sformatf("side %0d freezes first, wire delay %0d", first, delay);
    bit ended;
    begin_test(label);
    reset_all(delay);
    for (int s = 0; s < Sides; s++) begin
      ikr_port_control_t c = default_control();
      c.stable_blocks = s == first ? 8'd2 : 8'd200;
      control[s] <= c;
    end
    @(posedge clk);
    lane_test(ended, 8000);
    check_outcome(label, ended, good, cap);
    repeat (2 * delay + 200) @(posedge clk);
    check(lt1_count[0] == 0 && lt1_count[1] == 0 && link_state[0] == LinkFlits &&
              link_state[1] == LinkFlits,
          $sformatf("%s: lt1_seen %0d %0d after the lane test", label, lt1_count[0], lt1_count[1]));
    if (ended) run_flits(label, 40);
  endtask

  // A MAX_WIDTH write during LT2 leaves the frozen cap; a frozen lane lost sends the side back
  task automatic test_changes_in_lt2();
    ikr_lane_mask_t good[Sides] = '{8'hFF, 8'hFF};
    int unsigned cap[Sides] = '{8, 8};
    bit ended;
    begin_test("changes_in_lt2");
    reset_all(12);
    fork
      lane_test(ended);
      begin
        for (int unsigned i = 0; i < 4000 && sent_kind[0] != 8'hC2; i++) @(posedge clk);
        control[0].max_width <= WidthX2;
      end
    join
    check_outcome("MAX_WIDTH write during LT2", ended, good, cap);

    reset_all(12);
    good[0][2] = 1'b0;
    fork
      lane_test(ended);
      begin
        for (int unsigned i = 0; i < 4000 && sent_kind[1] != 8'hC2; i++) @(posedge clk);
        fault[0][2] = LaneIdle;
      end
    join
    check_outcome("frozen lane lost in LT2", ended, good, cap);
  endtask

  // ---------------------------------------------------------------------------
  // Lane test model cases
  // ---------------------------------------------------------------------------
  // What each side puts on the wire in its lane test: its first LT2, its returns from LT2 to LT1
  // and the LT1 blocks it sends between the first return and its next LT2
  bit              [7:0] watched_kind   [Sides];
  longint unsigned       first_lt2_cycle[Sides];
  int unsigned           lt2_returns    [Sides];
  int unsigned           return_blocks  [Sides];
  int unsigned           refreeze_blocks[Sides];
  longint unsigned       first_flit_in  [Sides];

  function automatic void clear_kind_watch();
    for (int s = 0; s < Sides; s++) begin
      watched_kind[s] = 8'h00;
      first_lt2_cycle[s] = '1;
      lt2_returns[s] = 0;
      return_blocks[s] = 0;
      refreeze_blocks[s] = NoLimit;
      first_flit_in[s] = '1;
    end
  endfunction

  always @(posedge clk) begin
    for (int s = 0; s < Sides; s++) begin
      // Flits of the last case can still be on the wire, so count those sent after an LT2 only
      if (rst_n && first_flit_in[s] == '1 && first_lt2_cycle[1-s] != '1 &&
          pipe_rx_data_valid[s] === 1'b1 &&
          pipe_rx_start_flit[s] === 1'b1 && pipe_rx_data[s][7:0] == FlitMagic[47:40])
        first_flit_in[s] = cycle;
      if (!rst_n || sent_kind[s] == watched_kind[s]) continue;
      if (link_state[s] == LinkLaneTest && sent_kind[s] == 8'hC2) begin
        if (first_lt2_cycle[s] == '1) first_lt2_cycle[s] = cycle;
        if (lt2_returns[s] == 1 && refreeze_blocks[s] == NoLimit)
          refreeze_blocks[s] = block_count[s][0] - return_blocks[s];
      end
      if (link_state[s] == LinkLaneTest && watched_kind[s] == 8'hC2 && sent_kind[s] == 8'hC1) begin
        lt2_returns[s]++;
        return_blocks[s] = block_count[s][0];
      end
      watched_kind[s] = sent_kind[s];
    end
  end

  // Fails the next lane test block that side d sends on one lane
  task automatic fail_one_block(int d, int unsigned lane);
    int unsigned count = block_count[d][lane];
    damage[d][lane]  = BlockCrc;
    damage_period[d] = 1;
    while (block_count[d][lane] == count) @(posedge clk);
    damage_period[d] = 0;
    repeat (LaneBlockCycles + 1) @(posedge clk);
    damage[d][lane] = BlockIntact;
  endtask

  // Both sides in flits with no lane test begun or ended for quiet cycles
  task automatic wait_settled(int unsigned quiet, int unsigned timeout, output bit settled);
    int unsigned still = 0;
    int unsigned last_events = NoLimit;
    for (int unsigned i = 0; i < timeout && still < quiet; i++) begin
      int unsigned events = done_count[0] + done_count[1] + failed_count[0] + failed_count[1];
      if (link_state[0] == LinkFlits && link_state[1] == LinkFlits && events == last_events)
        still++;
      else still = 0;
      last_events = events;
      @(posedge clk);
    end
    settled = still >= quiet;
  endtask

  // Both sides at one width and group, the one the width rule gives for the frozen masks
  function automatic void check_same_width(string label);
    width_t expected = expected_width(receive_mask[0], 8, receive_mask[1], 8);
    check(partner_mask[0] == receive_mask[1] && partner_mask[1] == receive_mask[0],
          $sformatf("%s: masks %02h and %02h, partner masks %02h and %02h", label, receive_mask[0],
                    receive_mask[1], partner_mask[0], partner_mask[1]));
    check(expected.lanes != 0, $sformatf("%s: no usable group in the frozen masks %02h and %02h",
                                         label, receive_mask[0], receive_mask[1]));
    for (int s = 0; s < Sides; s++)
      check(link_state[s] == LinkFlits && choice[s].width == width_code(expected.lanes) &&
                (expected.lanes == 8 || choice[s].group == GroupWidth'(expected.group)),
            $sformatf("%s: side %0d at %0d lanes group %0d, masks %02h %02h give %0d group %0d",
                      label, s, lanes_of(choice[s].width), choice[s].group, receive_mask[0],
                      receive_mask[1], expected.lanes, expected.group));
  endfunction

  // Model case C1: Q has frozen and P counts its LT2 when one block fails on a frozen lane of Q.
  // Q must not freeze again on P's next LT2.
  task automatic test_model_c1();
    localparam int unsigned QuietStable = 16;
    int unsigned delay = 200;
    int q = $urandom_range(1);
    int p = 1 - q;
    int unsigned lane = $urandom_range(7);
    int unsigned done_before[Sides];
    int unsigned failed_before[Sides];
    string label = $sformatf("model_c1 refreeze, Q is side %0d, block fails on lane %0d", q, lane);
    bit settled;
    begin_test(label);
    reset_all(delay);
    for (int s = 0; s < Sides; s++) begin
      ikr_port_control_t c = default_control();
      c.stable_blocks = s == q ? 8'(QuietStable) : 8'd200;
      control[s] <= c;
      done_before[s]   = done_count[s];
      failed_before[s] = failed_count[s];
    end
    @(posedge clk);
    clear_kind_watch();
    follow_link = 1'b1;
    fork
      start_lane_test(0);
      start_lane_test(1);
    join
    for (int unsigned i = 0; i < 4000 && first_lt2_cycle[p] == '1; i++) @(posedge clk);
    check(first_lt2_cycle[q] < first_lt2_cycle[p] && first_lt2_cycle[p] != '1,
          $sformatf("%s: first LT2 of Q at %0d and of P at %0d, Q must freeze first", label,
                    first_lt2_cycle[q], first_lt2_cycle[p]));

    // P froze on Q's LT2, so its next block on the lane reaches Q in Q's LT2
    fail_one_block(p, lane);
    wait_settled(2 * delay + 400, 30000, settled);
    follow_link = 1'b0;
    $display("%s: %0d and %0d lane tests, Q back in LT1 %0d times for %0d blocks", label,
             done_count[0] - done_before[0], done_count[1] - done_before[1], lt2_returns[q],
             refreeze_blocks[q]);
    check(lt2_returns[q] != 0, $sformatf("%s: Q did not go back to LT1 after the failed block",
                                         label));
    check(refreeze_blocks[q] != NoLimit && refreeze_blocks[q] >= QuietStable,
          $sformatf("%s: Q froze again after %0d LT1 blocks, STABLE_BLOCKS is %0d", label,
                    refreeze_blocks[q], QuietStable));
    check(failed_count[0] == failed_before[0] && failed_count[1] == failed_before[1],
          $sformatf("%s: lane_test_failed on a side", label));
    check(settled, $sformatf("%s: the sides did not settle in flits (done %0d %0d)", label,
                             done_count[0], done_count[1]));
    check_same_width(label);
  endtask

  // Model case C2: the side that froze first ends as the other side's flits reach it. The other
  // side's start moves by a cycle at a time to cover every phase of their blocks. The flits land
  // just after that end in every phase, so a last run fails the other side's 12th LT2 on one lane,
  // which reaches the first side after its run of 8 and before its 16th LT2 is sent.
  task automatic test_model_c2(int unsigned delay, int first);
    localparam int unsigned LateCycles = 60;
    ikr_lane_mask_t good[Sides] = '{8'hFF, 8'hFF};
    int unsigned cap[Sides] = '{8, 8};
    int other = 1 - first;
    for (int unsigned variant = 0; variant < 5; variant++) begin
      int unsigned offset = variant % 4;
      bit tail_fails = variant == 4;
      int unsigned late_lane = $urandom_range(7);
      int unsigned tail_lane = $urandom_range(7);
      int unsigned done_before[Sides];
      int unsigned failed_before[Sides];
      string label = $sformatf("model_c2 side %0d freezes first, wire delay %0d, offset %0d%s",
                               first, delay, offset,
                               tail_fails ? $sformatf(", LT2 fails on lane %0d", tail_lane) : "");
      bit ended;
      begin_test(label);
      reset_all(delay);
      // The late lane moves the other side's mask, so that it freezes on the first LT2
      for (int s = 0; s < Sides; s++) begin
        ikr_port_control_t c = default_control();
        c.stable_blocks = s == first ? 8'd16 : 8'd64;
        control[s] <= c;
        done_before[s]   = done_count[s];
        failed_before[s] = failed_count[s];
      end
      fault[first][late_lane] = LaneIdle;
      @(posedge clk);
      clear_kind_watch();
      fork
        lane_test(ended, 8000, offset, first);
        begin
          repeat (LateCycles) @(posedge clk);
          fault[first][late_lane] = LaneGood;
        end
        if (tail_fails) begin
          for (int unsigned i = 0; i < 4000 && first_lt2_cycle[other] == '1; i++) @(posedge clk);
          for (int unsigned block = 1; block < 11; block++) begin
            int unsigned count = block_count[other][tail_lane];
            while (block_count[other][tail_lane] == count) @(posedge clk);
          end
          fail_one_block(other, tail_lane);
        end
      join
      repeat (2 * delay + 400) @(posedge clk);
      $display("%s: side %0d ended %0d cycles after the first flit reached it", label, first,
               longint'(done_cycle[first]) - longint'(first_flit_in[first]));
      check(first_lt2_cycle[first] < first_lt2_cycle[other],
            $sformatf("%s: first LT2 at %0d and %0d, side %0d must freeze first", label,
                      first_lt2_cycle[0], first_lt2_cycle[1], first));
      if (tail_fails)
        check(corrupted_bytes[other][tail_lane] != 0, {label, ": the LT2 was not damaged"});
      for (int s = 0; s < Sides; s++)
        check(done_count[s] - done_before[s] == 1 && failed_count[s] == failed_before[s] &&
                  lt2_returns[s] == 0 && lt1_count[s] == 0,
              $sformatf("%s: side %0d ended %0d, failed %0d, back in LT1 %0d, lt1_seen %0d",
                        label, s, done_count[s] - done_before[s],
                        failed_count[s] - failed_before[s], lt2_returns[s], lt1_count[s]));
      check_outcome(label, ended, good, cap);
      if (!ended) abandon_lane_test();
    end
  endtask

  // Model case C3: a long lane test from L0 at x8 while the other side's flits still arrive, with
  // one lane whose bit errors fail a block now and then
  task automatic test_model_c3();
    ikr_lane_mask_t all_good[Sides] = '{8'hFF, 8'hFF};
    ikr_lane_mask_t good[Sides] = '{8'hFF, 8'hFF};
    int unsigned cap[Sides] = '{8, 8};
    int unsigned delay = 200;
    int starter = $urandom_range(1);
    int noisy_side = $urandom_range(1);
    int unsigned lane = $urandom_range(7);
    int unsigned done_before[Sides];
    int unsigned failed_before[Sides];
    bit long_seen[Sides] = '{1'b0, 1'b0};
    string label = $sformatf(
        "model_c3 long lane test from L0, side %0d starts, lane %0d from side %0d noisy", starter,
        lane, noisy_side);
    bit ended;
    begin_test(label);
    reset_all(delay);
    lane_test(ended);
    check_outcome({label, ", setup"}, ended, all_good, cap);
    if (!ended) begin
      abandon_lane_test();
      return;
    end
    enter_l0();
    repeat (2 * delay + 100) @(posedge clk);

    // About one block in seventy fails on the noisy lane, which keeps lock
    fault[noisy_side][lane] = LaneNoisy;
    noise_ppm[noisy_side][lane] = 60;
    good[noisy_side][lane] = 1'b0;
    for (int s = 0; s < Sides; s++) begin
      done_before[s]   = done_count[s];
      failed_before[s] = failed_count[s];
    end
    follow_link = 1'b1;
    start_lane_test(starter, 1);
    for (int unsigned i = 0; i < 20000; i++) begin
      bit finished = 1'b1;
      bit gave_up = 1'b0;
      for (int s = 0; s < Sides; s++) begin
        if (long_test[s] === 1'b1) long_seen[s] = 1'b1;
        if (failed_count[s] != failed_before[s]) gave_up = 1'b1;
        if (done_count[s] == done_before[s]) finished = 1'b0;
      end
      if (finished || gave_up) break;
      @(posedge clk);
    end
    follow_link = 1'b0;
    ended = done_count[0] != done_before[0] && done_count[1] != done_before[1];
    check(long_seen[0] && long_seen[1],
          $sformatf("%s: long_test %b %b during the lane test", label, long_seen[0], long_seen[1]));
    check(failed_count[0] == failed_before[0] && failed_count[1] == failed_before[1],
          $sformatf("%s: lane_test_failed %0d %0d", label, failed_count[0] - failed_before[0],
                    failed_count[1] - failed_before[1]));
    check(corrupted_bytes[noisy_side][lane] != 0, {label, ": no bit errors on the lane"});
    check_outcome(label, ended, good, cap);
    heal_all();
    if (!ended) abandon_lane_test();
  endtask

  // Lanes that work from side d once the absent lanes of both sides are out, and caps with the
  // x4 limit of a side without lanes 4 to 7
  function automatic void present_outcome(input ikr_lane_mask_t good[Sides],
                                          input int unsigned cap[Sides],
                                          output ikr_lane_mask_t usable[Sides],
                                          output int unsigned capped[Sides]);
    for (int d = 0; d < Sides; d++) begin
      usable[d] = good[d] & present_next[d] & present_next[1-d];
      capped[d] = present_cap(present_next[d], cap[d]);
    end
  endfunction

  task automatic present_lane_test(string label, ikr_lane_mask_t good[Sides],
                                   int unsigned cap[Sides]);
    ikr_lane_mask_t usable[Sides];
    int unsigned capped[Sides];
    bit ended;
    present_outcome(good, cap, usable, capped);
    break_lanes(good, 1);
    @(posedge clk);
    lane_test(ended, (usable[0] == 0 || usable[1] == 0) ? 600 : 3000);
    check_outcome(label, ended, usable, capped);
    for (int s = 0; s < Sides; s++)
      check((receive_mask[s] & ~lanes_present[s]) == 0 && (partner_mask[s] & ~lanes_present[1-s]) == 0,
            $sformatf("%s: side %0d masks %02h and %02h hold absent lanes", label, s,
                      receive_mask[s], partner_mask[s]));
    if (!ended) abandon_lane_test();
  endtask

  // Degraded to x2 on the pair the broken lane leaves, then healed: the repair lane test that one
  // side's repair_due starts and the other joins must come back at the widest group both have
  task automatic present_degrade_repair(string label, int unsigned broken_lane);
    ikr_lane_mask_t good[Sides] = '{8'hFF, 8'hFF};
    ikr_lane_mask_t all_good[Sides] = '{8'hFF, 8'hFF};
    ikr_lane_mask_t usable[Sides];
    int unsigned cap[Sides] = '{8, 8};
    int unsigned capped[Sides];
    int unsigned done_before[Sides];
    bit ended;
    good[$urandom_range(1)][broken_lane] = 1'b0;
    present_lane_test($sformatf("%s, lane %0d broken", label, broken_lane), good, cap);
    check(choice[0].width == WidthX2 && choice[0].group == GroupWidth'(broken_lane < 2 ? 1 : 0),
          $sformatf("%s: lane %0d broken gave %0d lanes group %0d", label, broken_lane,
                    lanes_of(choice[0].width), choice[0].group));
    heal_all();
    enter_l0();
    for (int s = 0; s < Sides; s++) done_before[s] = done_count[s];
    follow_link = 1'b1;
    for (int unsigned i = 0; i < 20000 && !(done_count[0] != done_before[0] &&
                                            done_count[1] != done_before[1]); i++)
      @(posedge clk);
    follow_link = 1'b0;
    ended = done_count[0] != done_before[0] && done_count[1] != done_before[1];
    present_outcome(all_good, cap, usable, capped);
    check_outcome({label, ", repaired"}, ended, usable, capped);
    check(choice[0].width == WidthX4 && choice[0].group == 0,
          $sformatf("%s: repaired to %0d lanes group %0d", label, lanes_of(choice[0].width),
                    choice[0].group));
  endtask

  task automatic test_lanes_present();
    ikr_lane_mask_t all_good[Sides] = '{8'hFF, 8'hFF};
    ikr_lane_mask_t presents[3] = '{8'hFF, 8'h0F, 8'h0F};
    int unsigned cap[Sides] = '{8, 8};
    int unsigned caps[3] = '{8, 4, 2};
    int unsigned some_first;
    int unsigned all_first;
    int unsigned delay = 6;
    longint unsigned after[Sides];
    begin_test("lanes_present");
    cap_watch = 1'b1;

    // Side 0 has lanes 0 to 3 only and side 1 all eight, which sends good blocks on lanes 4 to 7
    present_next = '{8'h0F, 8'hFF};
    reset_all(delay);
    for (int s = 0; s < Sides; s++) begin
      ikr_port_control_t c = default_control();
      c.repair_time_us = 16'd20;
      control[s] <= c;
    end
    repeat (40) @(posedge clk);

    // Before the first lane test only the lanes present are watched
    for (int lane = 4; lane < LaneCount; lane++)
      fault[1][lane] = lane % 2 == 0 ? LaneIdle : LaneUnlocked;
    watch_lost(0, 60, some_first, all_first);
    check(some_first == NoLimit && all_first == NoLimit,
          $sformatf("absent lanes lost before a lane test: some after %0d, all after %0d",
                    some_first, all_first));
    for (int lane = 0; lane < 4; lane++) fault[1][lane] = LaneIdle;
    watch_lost(0, 60, some_first, all_first);
    check(all_first <= delay + 12 && some_first == NoLimit,
          $sformatf("lanes 0 to 3 lost beside absent lanes: all after %0d, some after %0d",
                    all_first, some_first));
    heal_all();
    repeat (40) @(posedge clk);

    // x4 on lanes 0 to 3, and flits striped over them
    present_lane_test("lanes 4 to 7 absent on side 0", all_good, cap);
    check(choice[0].width == WidthX4 && choice[1].width == WidthX4 && choice[0].group == 0,
          "side 0 without lanes 4 to 7 did not come up at x4 on lanes 0 to 3");
    run_flits("x4 with lanes 4 to 7 absent on side 0", 120);

    // Absent lanes lost are no event, and no repair to x8 follows in L0
    for (int lane = 4; lane < LaneCount; lane++) fault[1][lane] = LaneIdle;
    watch_lost(0, 60, some_first, all_first);
    check(some_first == NoLimit && all_first == NoLimit, "absent lanes lost at x4 were reported");
    fault[1][1] = LaneUnlocked;
    watch_lost(0, 60, some_first, all_first);
    check(some_first <= delay + 12 && all_first == NoLimit,
          $sformatf("lane 1 lost at x4 beside absent lanes: some after %0d, all after %0d",
                    some_first, all_first));
    heal_all();
    fork
      wait_repair(0, 4 * 20 * tick_period + 600, after[0]);
      wait_repair(1, 4 * 20 * tick_period + 600, after[1]);
    join
    check(after[0] == NoLimit && after[1] == NoLimit,
          $sformatf("repair due at x4 with lanes 4 to 7 absent, after %0d and %0d cycles",
                    after[0], after[1]));

    // Degrade onto each pair of lanes 0 to 3 and repair to x4, against an x8 and an x4 side
    for (int pairing = 0; pairing < 2; pairing++) begin
      string label = pairing == 0 ? "x8 side against lanes 0 to 3" : "lanes 0 to 3 on both sides";
      int unsigned broken_lane = $urandom_range(3);
      present_next = '{8'h0F, pairing == 0 ? 8'hFF : 8'h0F};
      reset_all($urandom_range(24, 2));
      for (int s = 0; s < Sides; s++) begin
        ikr_port_control_t c = default_control();
        c.repair_time_us = 16'd20;
        control[s] <= c;
      end
      @(posedge clk);
      present_degrade_repair(label, broken_lane);
      present_degrade_repair(label, broken_lane < 2 ? 2 + $urandom_range(1) : $urandom_range(1));
    end

    // Random masks and caps with lanes 4 to 7 absent on one side, the other or both
    for (int unsigned i = 0; i < 24; i++) begin
      ikr_lane_mask_t good[Sides];
      int unsigned draw_cap[Sides];
      for (int d = 0; d < Sides; d++) begin
        present_next[d] = presents[$urandom_range(2)];
        good[d] = 8'hFF;
        repeat ($urandom_range(2)) good[d][$urandom_range(7)] = 1'b0;
        draw_cap[d] = caps[$urandom_range(2)];
      end
      reset_all($urandom_range(24, 2));
      for (int s = 0; s < Sides; s++) begin
        ikr_port_control_t c = default_control();
        c.max_width = width_code(draw_cap[s]);
        c.stable_blocks = 8'd2;
        control[s] <= c;
      end
      present_lane_test($sformatf("present %02h %02h, masks %02h %02h, caps %0d %0d",
                                  present_next[0], present_next[1], good[0], good[1], draw_cap[0],
                                  draw_cap[1]), good, draw_cap);
    end

    for (int s = 0; s < Sides; s++) begin
      check(absent_sent[s] == 0 && cap_errors[s] == 0 && caps_checked[s] != 0,
            $sformatf("side %0d sent on absent lanes %0d times, %0d of %0d block caps wrong", s,
                      absent_sent[s], cap_errors[s], caps_checked[s]));
    end
    cap_watch = 1'b0;
    present_next = '{8'hFF, 8'hFF};
    reset_all();
  endtask

  initial begin
    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    for (int s = 0; s < Sides; s++) begin
      control[s] = default_control();
      present_next[s] = '1;
      lanes_present[s] = '1;
      fec_fix[s] = '0;
      lane_test_start[s] = 1'b0;
      lane_test_active[s] = 1'b0;
      long_request[s] = 1'b0;
      link_in_l0[s] = 1'b0;
    end
    test_references();
    test_decision_function();
    test_round_trip();
    test_mask_pairs(40);
    // The full sweep is a long run of about 40 million cycles
    if ($test$plusargs("every_mask_pair")) begin
      test_every_mask_pair(8, 8, 1);
      test_every_mask_pair(4, 8, 1);
      test_every_mask_pair(2, 2, 1);
    end else test_every_mask_pair(Lite ? 4 : 8, 8, 37);
    test_block_checker();
    test_lt1_seen();
    test_lanes_lost();
    test_corrected_counters();
    test_marks_and_repair();
    test_repair_conditions();
    test_repair_lane_test(4);
    test_repair_lane_test(16);
    test_repair_lane_test(200);
    test_long_lane_test();
    test_freeze_first(16, 0);
    test_freeze_first(16, 1);
    test_freeze_first(200, 0);
    test_freeze_first(200, 1);
    test_changes_in_lt2();
    test_model_c1();
    test_model_c2(16, 0);
    test_model_c2(16, 1);
    test_model_c2(200, 0);
    test_model_c2(200, 1);
    test_model_c3();
    test_lanes_present();
    for (int s = 0; s < Sides; s++)
      check(busy_misses[s] == 0 && busy_checked[s] != 0,
            $sformatf("side %0d: %0d PIPE cycles of %0d without transmit_busy", s,
                      busy_misses[s], busy_checked[s]));
    for (int s = 0; s < Sides; s++)
      check(drain_blocks[s] == 0,
            $sformatf("side %0d sent %0d lane test blocks on unused lanes beside the flit that drains at the start of a lane test, not LT0",
                      s, drain_blocks[s]));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "lane unit tests failed");
    $finish;
  end

endmodule
