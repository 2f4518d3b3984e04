// Idle-link latency at x4 and x2 and the time of width changes and repairs

// Port numbers are ints used as indices, so their upper bits go unread.
// verilator lint_off UNUSEDSIGNAL
class ikr_tests_lane_time extends ikr_tests_lane_perf;
  // Terms of "Link training and recovery", section Latency and width change time
  localparam int unsigned LostCycles = 4;
  localparam int unsigned CrossingCycles = 16;
  localparam int unsigned CrossingCount = 6;
  localparam int unsigned StepCycles = 120;
  localparam int unsigned FlitCount = 26;
  localparam int unsigned StableBlocks = 16;
  localparam int unsigned LaneBlockTime = 4;
  localparam int unsigned ViewCycles = 36;
  localparam int unsigned TimerCycles = CyclesPerMicrosecond;
  localparam int unsigned PhaseCycles = 64;
  localparam bit [15:0] PortLaneError = 16'h0D4;
  localparam int unsigned MarkLimit = 20;
  localparam int unsigned MarkWindowUs = 100;
  localparam int unsigned MarkNoisePpm = 1000;

  typedef enum int {
    LostAtPort,
    LostAtPartner,
    LostBothGroups,
    LostAtX4,
    MarkedBad
  } change_kind_e;

  // Flits and blocks rebuilt from the PIPE pins, index ToPartner for sent and ToPort for received
  bit watch[PortCount][2];
  bit [BeatWidth-1:0] unit_cycles[PortCount][2][$];
  bit unit_open[PortCount][2];
  longint unsigned unit_first[PortCount][2];
  longint unsigned unit_last[PortCount][2];
  bit pins_running;
  bit latency_on;

  // Ends of a width change of the port, 0 until seen
  bit change_armed;
  int unsigned target_lanes;
  int unsigned target_group;
  bit after_training;
  longint unsigned port_l0_at;
  longint unsigned partner_l0_at;
  longint unsigned port_lt1_at;
  longint unsigned partner_test_at;

  function new(ikr_env environment);
    super.new(environment);
  endfunction

  // ---------------------------------------------------------------------------
  // Bounds
  // ---------------------------------------------------------------------------
  static function int unsigned flit_time(int unsigned lanes);
    return FlitBeats * LaneCount / lanes;
  endfunction

  static function int unsigned transmit_bound(int unsigned lanes);
    return TxLatencyTarget + flit_time(lanes) - FlitBeats;
  endfunction

  // D + F0 + 2.5R + 4S + 26F + 216, with R the wire round trip in cycles
  static function int unsigned change_bound(bit lost, int unsigned old_lanes, int unsigned lanes,
                                            int unsigned round_trip);
    int unsigned detect = lost ? LostCycles : 0;
    int unsigned wire_cycles = FlitBeats * round_trip;
    int unsigned old_flit = flit_time(old_lanes);
    int unsigned new_flit = flit_time(lanes);
    int unsigned fixed = LaneBlockTime * StableBlocks + StepCycles + CrossingCount * CrossingCycles;
    return detect + old_flit + 5 * wire_cycles / 2 + FlitCount * new_flit + fixed;
  endfunction

  // From the end of the lane fault: lock, both views, REPAIR_TIME and a microsecond tick
  function int unsigned heal_bound(int unsigned old_lanes, int unsigned lanes,
                                   int unsigned round_trip);
    return env.phy[Port].lock_cycles + ViewCycles + LaneBlockTime + CrossingCycles +
        FlitBeats * round_trip / 2 + RepairCycles + TimerCycles +
        change_bound(0, old_lanes, lanes, round_trip);
  endfunction

  // ---------------------------------------------------------------------------
  // Pin monitor
  // ---------------------------------------------------------------------------
  // The first good block of a four-cycle unit, on any lane
  function bit unit_block(int p, bit direction, output ikr_lane_block_kind_e kind);
    for (int lane = 0; lane < LaneCount; lane++) begin
      bit [LaneBlockBytes*8-1:0] bytes;
      ikr_lane_block_t fields;
      for (int c = 0; c < LaneBlockCycles; c++)
      bytes[LaneWidth*c+:LaneWidth] = unit_cycles[p][direction][c][LaneWidth*lane+:LaneWidth];
      if (ikr_lane_blocks::valid(bytes, lane, fields)) begin
        kind = fields.kind;
        return 1;
      end
    end
    return 0;
  endfunction

  // A unit ends at the next start_flit. Its length gives the width, and the lowest group without
  // LT0 blocks is the active one.
  function void close_unit(int p, bit direction);
    int unsigned cycles = unit_cycles[p][direction].size();
    int unsigned lanes;
    int unsigned group;
    ikr_lane_block_kind_e kind;
    ikr_flit_t flit;
    ikr_link_control_t control;
    unit_open[p][direction] = 0;
    if (!(cycles inside {FlitBeats, 2 * FlitBeats, 4 * FlitBeats})) return;
    if (cycles == FlitBeats && unit_block(p, direction, kind)) begin
      if (direction == ToPartner) block_sent(p, kind, unit_first[p][direction]);
      return;
    end
    lanes = LaneCount * FlitBeats / cycles;
    group = 0;
    for (int g = LaneCount / lanes - 1; g >= 0; g--) begin
      bit [LaneCount-1:0] mask = ((1 << lanes) - 1) << (lanes * g);
      if (!ikr_lane_blocks::any_good(unit_cycles[p][direction], mask)) group = g;
    end
    for (int c = 0; c < cycles; c++)
    for (int k = 0; k < lanes; k++)
    for (int j = 0; j < LaneBytes; j++)
    flit[8*lanes*c+j*lanes+k] = unit_cycles[p][direction][c][LaneWidth*(lanes*group+k)+8*j+:8];
    control = ikr_flit_codec::get_control(flit);
    if (direction == ToPartner) flit_sent(p, control.flit_type, lanes, group);
    else if (latency_on && control.flit_type == FlitPayload)
      rx_payload_last[p].push_back(unit_last[p][direction]);
  endfunction

  function void flit_sent(int p, ikr_flit_type_e flit_type, int unsigned lanes, int unsigned group);
    if (latency_on && flit_type == FlitPayload)
      tx_payload_start[p].push_back(unit_first[p][ToPartner]);
    if (p != Port || !change_armed) return;
    if (flit_type == FlitTraining) after_training = 1;
    else if (after_training) begin
      after_training = 0;
      if (port_l0_at == 0 && lanes == target_lanes && (lanes == LaneCount || group == target_group))
        port_l0_at = unit_first[p][ToPartner];
    end
  endfunction

  function void block_sent(int p, ikr_lane_block_kind_e kind, longint unsigned first);
    if (p == Port && change_armed && kind == LaneBlockLt1 && port_lt1_at == 0) port_lt1_at = first;
  endfunction

  function void pins_cycle(int p, bit direction, bit valid, bit start, bit [BeatWidth-1:0] data);
    if (!watch[p][direction] || !valid) return;
    if (start) begin
      if (unit_open[p][direction]) close_unit(p, direction);
      unit_open[p][direction] = 1;
      unit_cycles[p][direction].delete();
      unit_first[p][direction] = stamp;
    end
    if (!unit_open[p][direction]) return;
    unit_cycles[p][direction].push_back(data);
    unit_last[p][direction] = stamp;
    if (unit_cycles[p][direction].size() > 4 * FlitBeats) begin
      unit_open[p][direction] = 0;
      unit_cycles[p][direction].delete();
    end
  endfunction

  function void watch_partner();
    ikr_link_partner partner = env.partner[Port];
    if (!change_armed) return;
    if (partner.in_lane_test() && partner_test_at == 0) partner_test_at = stamp;
    if (partner_l0_at == 0 && partner.link_up() && !partner.in_lane_test() &&
        partner.width() == target_lanes &&
        (target_lanes == LaneCount || partner.group() == target_group))
      partner_l0_at = stamp;
  endfunction

  task pins_monitor();
    bit aw_seen[PortCount];
    forever begin
      @(posedge env.pipe_vif[0].clk);
      stamp++;
      if (latency_on && env.host.vif.req.aw_valid && env.host.vif.resp.aw_ready)
        host_aw_accept.push_back(stamp);
      for (int p = 0; p < PortCount; p++) begin
        ikr_link_pipe_tx_t tx = env.pipe_vif[p].tx;
        ikr_link_pipe_rx_t rx = env.pipe_vif[p].rx;
        pins_cycle(p, ToPartner, tx.data_valid === 1'b1 && tx.elec_idle !== 1'b1,
                   tx.start_flit === 1'b1, tx.data);
        pins_cycle(p, ToPort, rx.data_valid === 1'b1, rx.start_flit === 1'b1, rx.data);
        if (latency_on && env.memory[p].vif.req.aw_valid && !aw_seen[p])
          dma_aw_valid[p].push_back(stamp);
        aw_seen[p] = env.memory[p].vif.req.aw_valid;
      end
      watch_partner();
    end
  endtask

  // A new thread draws from the test's random stream, so the stream is put back
  task start_pins_monitor();
    string random_state;
    if (pins_running) return;
    pins_running = 1;
    random_state = process::self().get_randstate();
    fork
      pins_monitor();
    join_none
    process::self().set_randstate(random_state);
  endtask

  // Forget the ends of the last change and look for L0 at the given width
  function void arm_change(int unsigned lanes, int unsigned group);
    target_lanes = lanes;
    target_group = group;
    after_training = 0;
    port_l0_at = 0;
    partner_l0_at = 0;
    port_lt1_at = 0;
    partner_test_at = 0;
    change_armed = 1;
  endfunction

  task wait_change(string label, int unsigned max_cycles, output bit ok);
    ok = 0;
    for (int unsigned i = 0; i < max_cycles && !ok; i++) begin
      ok = port_l0_at != 0 && partner_l0_at != 0;
      if (!ok) @(posedge env.pipe_vif[0].clk);
    end
    if (!ok)
      error($sformatf(
            "%s: no L0 at x%0d group %0d on both sides within %0d cycles (port flit at %0d, partner at %0d)",
            label,
            target_lanes,
            target_group,
            max_cycles,
            port_l0_at,
            partner_l0_at
            ));
    change_armed = 0;
  endtask

  // The first LT1 on the port's pins or the partner's entry to its lane test, 0 if neither
  function longint unsigned test_start();
    if (partner_test_at != 0 && (port_lt1_at == 0 || partner_test_at < port_lt1_at))
      return partner_test_at;
    return port_lt1_at;
  endfunction

  function longint unsigned change_end();
    return port_l0_at > partner_l0_at ? port_l0_at : partner_l0_at;
  endfunction

  function void check_bound(string figure, longint unsigned cycles, int unsigned bound);
    $display("MEASURE %s %0d cycles %0d", figure, cycles, bound);
    if (cycles > longint'(bound))
      error($sformatf("%s took %0d cycles, bound %0d", figure, cycles, bound));
  endfunction

  // ---------------------------------------------------------------------------
  // Idle-link latency
  // ---------------------------------------------------------------------------
  // Posted writes each way on an idle link, with MAX_WIDTH on both ports
  task lane_latency(int unsigned lanes);
    bit ok;
    longint unsigned worst_tx;
    longint unsigned worst_rx;
    lane_status_t status;
    for (int p = 0; p < PortCount; p++) lane_control(p, lanes);
    bring_up(ok);
    if (!ok) return;
    for (int p = 0; p < PortCount; p++) begin
      read_lanes(p, status);
      if (status.lanes != lanes || env.partner[p].width() != lanes)
        error($sformatf(
              "port %0d trained at x%0d and its partner at x%0d, MAX_WIDTH x%0d",
              p,
              status.lanes,
              env.partner[p].width(),
              lanes
              ));
      watch[p] = '{1, 1};
    end
    backpressure(1000, 1000, 2);
    latency_on = 1;
    start_pins_monitor();
    env.wait_cycles(1000);

    // One more cycle before each sample moves the writes through every phase of the slot
    for (int unsigned sample = 0; sample < flit_time(lanes); sample ++) begin
      env.wait_cycles(1);
      for (int p = 0; p < PortCount; p++) begin
        longint unsigned accept;
        longint unsigned first_beat;
        longint unsigned last_beat;
        longint unsigned issue;
        longint unsigned mark = stamp;

        // Host write, accept to the first beat of its flit
        void'(sb.host_write(
            p,
            ikr_env::MmioBase[p] + WriteRegion + AddrWidth'(64 * sample),
            random_bytes(
                64
            ),
            port_id(
                p)
        ));
        env.wait_cycles(600);
        accept = first_after(host_aw_accept, mark);
        first_beat = first_after(tx_payload_start[p], accept);
        if (accept == 0 || first_beat == 0)
          error($sformatf("port %0d host write sent no payload flit at x%0d", p, lanes));
        else begin
          $display("port %0d TX latency at x%0d %0d cycles", p, lanes, first_beat - accept);
          if (first_beat - accept > worst_tx) worst_tx = first_beat - accept;
        end

        // Partner write, last received beat to AW valid
        mark = stamp;
        void'(sb.dma_write(p, ikr_env::DmaBase + WriteRegion + AddrWidth'(64 * sample), 4, 0));
        env.wait_cycles(600);
        last_beat = first_after(rx_payload_last[p], mark);
        issue = first_after(dma_aw_valid[p], last_beat);
        if (last_beat == 0 || issue == 0)
          error($sformatf("port %0d partner write reached no AW at x%0d", p, lanes));
        else begin
          $display("port %0d RX latency at x%0d %0d cycles", p, lanes, issue - last_beat);
          if (issue - last_beat > worst_rx) worst_rx = issue - last_beat;
        end
      end
    end
    check_bound($sformatf("lane_tx_write_latency_x%0d", lanes), worst_tx, transmit_bound(lanes));
    check_bound($sformatf("lane_rx_write_latency_x%0d", lanes), worst_rx, RxLatencyTarget);
    latency_on = 0;
    stop_traffic(ok);
    check_all();
  endtask

  // ---------------------------------------------------------------------------
  // Width changes
  // ---------------------------------------------------------------------------
  // A mark happens inside the design, so its time starts at the first LT1 as a repair's does
  task lane_change_time(change_kind_e kind, int unsigned round_trip);
    bit ok;
    lane_status_t status;
    int unsigned old_lanes = kind == LostAtX4 ? 4 : 8;
    int unsigned lanes;
    int unsigned group;
    longint unsigned event_at;
    string figure;
    lane_start(ok, round_trip);
    if (!ok) return;
    watch[Port][ToPartner] = 1;
    start_pins_monitor();
    if (kind == LostAtX4) begin
      fail_lane(Port, ToPort, 5);
      wait_width(Port, DegradeCycles, ok);
      if (!ok) begin
        lane_finish();
        return;
      end
      env.wait_cycles(SettleCycles);
    end
    if (kind == MarkedBad)
      env.write_register(port_reg(Port, PortLaneError), {16'(MarkWindowUs), 16'(MarkLimit)});

    // The seed moves the loss across the phases of flits, blocks and slots
    env.wait_cycles($urandom_range(PhaseCycles - 1));

    // The change is armed in the cycle the lanes fail
    case (kind)
      LostAtPort: fail_lane(Port, ToPort, 5);
      LostAtPartner: fail_lane(Port, ToPartner, 2);
      LostBothGroups: begin
        fail_lane(Port, ToPort, 1);
        fail_lane(Port, ToPartner, 6);
      end
      LostAtX4: fail_lane(Port, ToPartner, 0);
      default: fail_lane(Port, ToPort, 3, LaneNoisy, MarkNoisePpm);
    endcase
    expected_now(Port, lanes, group);
    arm_change(lanes, group);
    event_at = stamp;

    case (kind)
      LostAtPort: figure = "_port";
      LostAtPartner: figure = "_partner";
      MarkedBad: figure = "_mark";
      default: figure = "";
    endcase
    figure = $sformatf("lane_change_x%0d_x%0d%s_rt%0d", old_lanes, lanes, figure, round_trip);
    wait_change(figure, DegradeCycles, ok);
    if (ok) begin
      $display("%s: port's first flit at x%0d %0d cycles after the loss, partner in L0 after %0d",
               figure, lanes, port_l0_at - event_at, partner_l0_at - event_at);
      if (kind == MarkedBad) event_at = test_start();
      if (kind == MarkedBad && event_at == 0)
        error($sformatf("%s: no lane test seen on either side", figure));
      else
        check_bound(figure, change_end() - event_at, change_bound(
                    kind != MarkedBad, old_lanes, lanes, round_trip));
    end
    wait_width(Port, DegradeCycles, ok);
    if (kind == MarkedBad) begin
      read_lanes(Port, status);
      if (!status.bad_lanes[3])
        error($sformatf("%s: BAD_LANES %02h, lane 3 not marked", figure, status.bad_lanes));
    end
    check_lanes(figure, Port, kind == LostAtX4 ? 2 : 1, old_lanes);
    lane_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Repairs
  // ---------------------------------------------------------------------------
  // Lanes lost and then healed. The repair's time runs from the first LT1 on either wire, which
  // follows its due point, and a second figure from the heal.
  task lane_repair_time(int unsigned from_lanes, int unsigned to_lanes, int unsigned round_trip);
    bit ok;
    int unsigned count;
    int unsigned lanes;
    int unsigned group;
    longint unsigned healed_at;
    longint unsigned due_at;
    string figure = $sformatf("x%0d_x%0d_rt%0d", from_lanes, to_lanes, round_trip);
    env.knobs[Port].repair_time_cycles = RepairCycles;
    lane_start(ok, round_trip);
    if (!ok) return;
    env.write_register(port_reg(Port, PortRepairTime), RepairUs);
    watch[Port][ToPartner] = 1;
    start_pins_monitor();
    if (from_lanes == 2) begin
      fail_lane(Port, ToPort, 1);
      fail_lane(Port, ToPartner, 6);
    end else fail_lane(Port, ToPort, 5);
    wait_width(Port, DegradeCycles, ok);
    check_lanes({"repair ", figure, ", degraded"}, Port, 1, 8);
    if (!ok) begin
      lane_finish();
      return;
    end

    // Within a microsecond, so that the seed also moves the heal against REPAIR_TIME's tick
    env.wait_cycles($urandom_range(CyclesPerMicrosecond - 1));
    if (from_lanes == 2) begin
      heal(Port, ToPort, 1);
      if (to_lanes == 8) heal(Port, ToPartner, 6);
    end else heal(Port, ToPort, 5);
    expected_now(Port, lanes, group);
    if (lanes != to_lanes) error($sformatf("repair %s: the healed lanes give x%0d", figure, lanes));
    arm_change(lanes, group);
    healed_at = stamp;

    wait_change({"repair ", figure}, 4 * RepairCycles + DegradeCycles, ok);
    if (ok) begin
      due_at = test_start();
      $display(
          "repair %s: port's first LT1 %0d and partner's lane test %0d cycles after the heal, port's first flit at x%0d after %0d, partner in L0 after %0d",
          figure, port_lt1_at - healed_at, partner_test_at - healed_at, lanes,
          port_l0_at - healed_at, partner_l0_at - healed_at);
      if (due_at == 0) error($sformatf("repair %s: no lane test seen on either side", figure));
      else
        check_bound({"lane_repair_time_", figure}, change_end() - due_at, change_bound(
                    0, from_lanes, lanes, round_trip));
      check_bound({"lane_repair_heal_", figure}, change_end() - healed_at, heal_bound(
                  from_lanes, lanes, round_trip));
      if (change_end() - healed_at < longint'(RepairCycles))
        error($sformatf(
              "repair %s: L0 at x%0d %0d cycles after the heal, REPAIR_TIME is %0d",
              figure,
              lanes,
              change_end() - healed_at,
              RepairCycles
              ));
    end
    wait_width(Port, DegradeCycles, ok);
    check_lanes({"repair ", figure}, Port, 2, from_lanes);
    error_count(Port, ErrRecovery, count);
    if (recoveries(Port, count) != 2)
      error($sformatf(
            "repair %s: %0d recoveries, expected one for the loss and one for the repair",
            figure,
            recoveries(
                Port, count
            )
            ));
    lane_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "lane_latency_x4": lane_latency(4);
      "lane_latency_x2": lane_latency(2);
      "lane_change_x8_x4_port_rt8": lane_change_time(LostAtPort, 8);
      "lane_change_x8_x4_port_rt100": lane_change_time(LostAtPort, 100);
      "lane_change_x8_x4_partner_rt8": lane_change_time(LostAtPartner, 8);
      "lane_change_x8_x4_partner_rt100": lane_change_time(LostAtPartner, 100);
      "lane_change_x8_x2_rt8": lane_change_time(LostBothGroups, 8);
      "lane_change_x8_x2_rt100": lane_change_time(LostBothGroups, 100);
      "lane_change_x4_x2_rt8": lane_change_time(LostAtX4, 8);
      "lane_change_x4_x2_rt100": lane_change_time(LostAtX4, 100);
      "lane_change_x8_x4_mark_rt8": lane_change_time(MarkedBad, 8);
      "lane_change_x8_x4_mark_rt100": lane_change_time(MarkedBad, 100);
      "lane_repair_time_x4_x8_rt8": lane_repair_time(4, 8, 8);
      "lane_repair_time_x4_x8_rt100": lane_repair_time(4, 8, 100);
      "lane_repair_time_x2_x8_rt8": lane_repair_time(2, 8, 8);
      "lane_repair_time_x2_x8_rt100": lane_repair_time(2, 8, 100);
      "lane_repair_time_x2_x4_rt8": lane_repair_time(2, 4, 8);
      "lane_repair_time_x2_x4_rt100": lane_repair_time(2, 4, 100);
      default: super.dispatch(name, found);
    endcase
  endtask
endclass
// verilator lint_on UNUSEDSIGNAL
