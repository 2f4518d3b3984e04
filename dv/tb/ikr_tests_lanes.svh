// Lane loss, degrade, repair and retraining at each width under traffic

// Port numbers are ints used as indices, so their upper bits go unread.
// verilator lint_off UNUSEDSIGNAL
class ikr_tests_lanes extends ikr_tests_round_trip;
  localparam bit [15:0] PortLaneControl = 16'h0C8;
  localparam bit [15:0] PortLaneCommand = 16'h0CC;
  localparam bit [15:0] PortRepairTime = 16'h0D0;
  localparam bit [15:0] PortLaneRecovery = 16'h0D8;
  localparam bit [15:0] PortLaneStatus = 16'h0DC;
  localparam bit [15:0] PortLaneCorrected = 16'h0E0;
  localparam int unsigned ErrWidthChanged = 16;
  localparam int unsigned LaneControlReset = 32'h0000_1013;
  localparam bit ToPort = 1'b1;
  localparam bit ToPartner = 1'b0;
  localparam int Port = 0;
  localparam int unsigned SettleCycles = 3000;
  localparam int unsigned DegradeCycles = 40000;
  localparam int unsigned RepairUs = 10;
  localparam int unsigned RepairCycles = RepairUs * CyclesPerMicrosecond;
  localparam int unsigned StatusPollCycles = 32;

  typedef struct {
    int unsigned lanes;
    int unsigned group;
    int unsigned old_lanes;
    bit lane_test;
    bit long_test;
    bit [7:0] receive_mask;
    bit [7:0] partner_mask;
    bit [7:0] bad_lanes;
  } lane_status_t;

  // Lanes that carry data in each direction of each port, index ToPort or ToPartner
  bit [7:0] working[PortCount][2];
  int unsigned cap[PortCount][2];  // lane count caps, index ToPort for the partner's
  int unsigned changes_before[PortCount];
  int unsigned recoveries_before[PortCount];
  int unsigned partner_tests_before[PortCount];

  function new(ikr_env environment);
    super.new(environment);
    for (int p = 0; p < PortCount; p++) begin
      working[p] = '{8'hFF, 8'hFF};
      cap[p] = '{8, 8};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Width rule and register fields
  // ---------------------------------------------------------------------------
  // Widest width within both caps with a group of lanes that work both ways, lowest group first
  static function void expected_width(bit [7:0] usable, int unsigned limit, output int unsigned lanes,
                                      output int unsigned group);
    for (lanes = 8; lanes >= 2; lanes /= 2) begin
      if (lanes > limit) continue;
      for (group = 0; group < 8 / lanes; group++)
        if (((usable >> (lanes * group)) & ((1 << lanes) - 1)) == (1 << lanes) - 1) return;
    end
    lanes = 0;
    group = 0;
  endfunction

  static function int unsigned lanes_of_code(bit [1:0] code);
    return code == 0 ? 0 : 1 << code;
  endfunction

  static function bit [1:0] code_of_lanes(int unsigned lanes);
    return lanes == 8 ? 2'd3 : lanes == 4 ? 2'd2 : lanes == 2 ? 2'd1 : 2'd0;
  endfunction

  task read_lanes(int port, output lane_status_t status);
    bit [31:0] value;
    read_port(port, PortLaneStatus, value);
    status.lanes = lanes_of_code(value[1:0]);
    status.group = value[3:2];
    status.old_lanes = lanes_of_code(value[5:4]);
    status.lane_test = value[6];
    status.long_test = value[7];
    status.receive_mask = value[15:8];
    status.partner_mask = value[23:16];
    status.bad_lanes = value[31:24];
  endtask

  function void expected_now(int port, output int unsigned lanes, output int unsigned group);
    int unsigned limit = cap[port][ToPartner] < cap[port][ToPort] ? cap[port][ToPartner] :
        cap[port][ToPort];
    expected_width(working[port][ToPort] & working[port][ToPartner], limit, lanes, group);
  endfunction

  // ---------------------------------------------------------------------------
  // Lane faults and knobs on both sides
  // ---------------------------------------------------------------------------
  function void fail_lane(int port, bit to_port, int unsigned lane,
                          ikr_lane_fault_e fault = LaneIdle, int unsigned ppm = 0);
    env.phy[port].set_lane_fault(to_port, lane, fault, ppm);
    working[port][to_port][lane] = 1'b0;
  endfunction

  function void heal(int port, bit to_port, int unsigned lane);
    env.phy[port].heal_lane(to_port, lane);
    working[port][to_port][lane] = 1'b1;
  endfunction

  // MAX_WIDTH, REPAIR_ENABLE and STABLE_BLOCKS of a port
  task lane_control(int port, int unsigned lanes, bit repair = 1, int unsigned stable = 16);
    env.write_register(port_reg(port, PortLaneControl),
                       {16'd0, 8'(stable), 3'd0, repair, 2'd0, code_of_lanes(lanes)});
    cap[port][ToPartner] = lanes;
  endtask

  function void partner_lanes(int port, int unsigned lanes, bit repair = 1, int unsigned stable = 16);
    env.knobs[port].max_width = lanes;
    env.knobs[port].repair_enable = repair;
    env.knobs[port].stable_blocks = stable;
    cap[port][ToPort] = lanes;
  endfunction

  task retrain(int port);
    env.write_register(port_reg(port, PortLaneCommand), 32'h1);
  endtask

  task baseline();
    for (int p = 0; p < PortCount; p++) begin
      error_count(p, ErrWidthChanged, changes_before[p]);
      error_count(p, ErrRecovery, recoveries_before[p]);
      partner_tests_before[p] = env.partner[p].lanes.lane_tests;
    end
  endtask

  // Bring-up with mixed traffic on both ports, at the 8-flit round trip unless given
  task lane_start(output bit ok, input int unsigned round_trip = 8);
    set_round_trip(round_trip);
    bring_up(ok);
    if (!ok) return;
    backpressure();
    start_traffic();
    env.wait_cycles(2000);
    baseline();
  endtask

  task lane_finish();
    bit ok;
    env.wait_cycles(SettleCycles);
    stop_traffic(ok);
    check_all();
    for (int p = 0; p < PortCount; p++)
      if (env.partner[p].link_downs != 0)
        error($sformatf("partner %0d took the link down %0d times", p, env.partner[p].link_downs));
  endtask

  // Wait until a port and its partner are in L0 at the width the faults and caps give
  task wait_width(int port, int unsigned max_cycles, output bit ok, input bit any_group = 0);
    int unsigned lanes;
    int unsigned group;
    bit [31:0] link;
    lane_status_t status;
    longint unsigned start = env.host.cycle;
    expected_now(port, lanes, group);
    ok = 0;
    while (env.host.cycle - start < longint'(max_cycles)) begin
      read_port(port, ikr_env::PortLinkStatus, link);
      read_lanes(port, status);
      if (any_group) group = status.group;
      if (link[2:0] == 3'd3 && !status.lane_test && status.lanes == lanes &&
          (lanes == 8 || status.group == group) && env.partner[port].link_up() &&
          env.partner[port].width() == lanes && (lanes == 8 || env.partner[port].group() == group)) begin
        ok = 1;
        return;
      end
      env.wait_cycles(StatusPollCycles);
    end
    error($sformatf(
          "port %0d not in L0 at x%0d group %0d within %0d cycles: LINK_STATE %0d, x%0d group %0d, lane test %0d, partner %s at x%0d group %0d",
          port, lanes, group, max_cycles, link[2:0], status.lanes, status.group, status.lane_test,
          env.partner[port].state.name(), env.partner[port].width(), env.partner[port].group()));
  endtask

  // LANE_STATUS, error 16 and its counter against the faults applied so far. Without masks the
  // group and the masks go unchecked.
  task check_lanes(string label, int port, int unsigned changes, int unsigned old_lanes,
                   bit masks = 1);
    int unsigned lanes;
    int unsigned group;
    int unsigned count;
    bit [31:0] errors;
    lane_status_t status;
    expected_now(port, lanes, group);
    read_lanes(port, status);
    read_port(port, ikr_env::PortErrorStatus, errors);
    error_count(port, ErrWidthChanged, count);
    $display("%s: port %0d at x%0d group %0d, masks %02h %02h, old x%0d, %0d width changes",
             label, port, status.lanes, status.group, status.receive_mask, status.partner_mask,
             status.old_lanes, count - changes_before[port]);
    if (status.lanes != lanes || (masks && lanes != 8 && status.group != group))
      error($sformatf("%s: port %0d at x%0d group %0d, expected x%0d group %0d", label, port,
                      status.lanes, status.group, lanes, group));
    if (masks && (status.receive_mask != working[port][ToPort] ||
                  status.partner_mask != working[port][ToPartner]))
      error($sformatf("%s: port %0d RECEIVE_MASK %02h PARTNER_MASK %02h, expected %02h %02h", label,
                      port, status.receive_mask, status.partner_mask, working[port][ToPort],
                      working[port][ToPartner]));
    if (status.old_lanes != old_lanes)
      error($sformatf("%s: port %0d OLD_WIDTH x%0d, expected x%0d", label, port, status.old_lanes,
                      old_lanes));
    if (count - changes_before[port] != changes)
      error($sformatf("%s: port %0d ERROR_COUNT16 went up by %0d, expected %0d", label, port,
                      count - changes_before[port], changes));
    if (errors[ErrWidthChanged] != (changes != 0))
      error($sformatf("%s: port %0d ERROR_STATUS bit 16 is %0d after %0d width changes", label,
                      port, errors[ErrWidthChanged], changes));
    if (errors[ErrSurpriseLinkDown])
      error($sformatf("%s: port %0d reported surprise link down", label, port));
  endtask

  function int unsigned recoveries(int port, int unsigned count);
    return count - recoveries_before[port];
  endfunction

  // One lane test block kind on lane 0 of the port's transmitter
  task wait_block(int port, bit [7:0] kind, int unsigned max_cycles, output bit seen);
    seen = 0;
    for (int unsigned i = 0; i < max_cycles; i++) begin
      ikr_link_pipe_tx_t tx = env.pipe_vif[port].tx;
      if (tx.data_valid === 1'b1 && tx.start_flit === 1'b1 && tx.data[7:0] === kind &&
          tx.data[15:8] === 8'h00) begin
        seen = 1;
        return;
      end
      @(posedge env.pipe_vif[port].clk);
    end
  endtask

  task wait_partner_state(int port, ikr_partner_state_e state, int unsigned max_cycles,
                          output bit seen);
    seen = 0;
    for (int unsigned i = 0; i < max_cycles; i++) begin
      if (env.partner[port].state == state && !env.partner[port].in_lane_test()) begin
        seen = 1;
        return;
      end
      @(posedge env.pipe_vif[port].clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Degrade
  // ---------------------------------------------------------------------------
  // A receive lane of the port or of its partner lost at x8, ending at x4
  task lane_lost(bit to_port, int unsigned lane);
    bit ok;
    lane_start(ok);
    if (!ok) return;
    fail_lane(Port, to_port, lane);
    wait_width(Port, DegradeCycles, ok);
    check_lanes(to_port ? "port receive lane lost" : "partner receive lane lost", Port, 1, 8);
    check_lanes("other port", 1, 0, 0);
    lane_finish();
  endtask

  // Lanes lost in both x4 groups at once end at x2
  task lane_lost_both_groups();
    bit ok;
    lane_start(ok);
    if (!ok) return;
    fail_lane(Port, ToPort, 1);
    fail_lane(Port, ToPartner, 6);
    wait_width(Port, DegradeCycles, ok);
    check_lanes("lanes 1 and 6 lost", Port, 1, 8);
    lane_finish();
  endtask

  // A second loss at x4 takes the active group, ending at x2
  task lane_second_loss();
    bit ok;
    lane_start(ok);
    if (!ok) return;
    fail_lane(Port, ToPort, 5);
    wait_width(Port, DegradeCycles, ok);
    check_lanes("lane 5 lost", Port, 1, 8);
    env.wait_cycles(SettleCycles);
    fail_lane(Port, ToPartner, 0);
    wait_width(Port, DegradeCycles, ok);
    check_lanes("lane 0 lost at x4", Port, 2, 4);
    lane_finish();
  endtask

  // No pair left: surprise link down, containment, release and training at MAX_WIDTH
  task lane_no_pair();
    bit ok;
    bit [31:0] status;
    longint unsigned seen;
    lane_start(ok);
    if (!ok) return;
    for (int lane = 1; lane < 8; lane += 2) fail_lane(Port, ToPort, lane);
    wait_contained(Port, DegradeCycles, ok, seen);
    if (!ok) begin
      traffic_on = 0;
      return;
    end
    port_traffic[Port] = 0;
    read_port(Port, ikr_env::PortErrorStatus, status);
    if (!status[ErrSurpriseLinkDown])
      error($sformatf("port %0d ERROR_STATUS %05h lacks surprise link down", Port, status[16:0]));
    if (status[ErrWidthChanged]) error("width change reported for a lane test that failed");
    for (int unsigned i = 0; i < 20000 && host_pending(Port, 1) + host_pending(Port, 0) != 0; i++)
      @(posedge env.pipe_vif[0].clk);

    // Lanes back, release, retraining from detect at x8
    for (int lane = 1; lane < 8; lane += 2) heal(Port, ToPort, lane);
    restore_partner(Port);
    release_port(Port, ok);
    if (!ok) begin
      traffic_on = 0;
      return;
    end
    wait_width(Port, DegradeCycles, ok);
    wait_writes_delivered(Port);
    sb.check_host_requests(Port, 1);
    sb.restart(Port);
    port_traffic[Port] = 1;
    env.wait_cycles(SettleCycles);
    check_lanes("after release", Port, 0, 0);
    env.partner[Port].link_downs = 0;
    lane_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Repair, caps and RETRAIN
  // ---------------------------------------------------------------------------
  // Design review L3: lanes healed at x4 or x2 bring the link back to x8 after REPAIR_TIME. With
  // equal times the partner's repair comes first, so port_first gives it four times as long and
  // the port's lane test meets the partner's LT0 and flits instead.
  task lane_repair(int unsigned round_trip, bit from_x2, bit port_first = 0);
    bit ok;
    int unsigned count;
    int unsigned partner_repairs;
    longint unsigned healed;
    string label = $sformatf("repair from x%0d at the %0d-flit round trip%s", from_x2 ? 2 : 4,
                             round_trip, port_first ? ", port first" : "");
    env.knobs[Port].repair_time_cycles = port_first ? 4 * RepairCycles : RepairCycles;
    lane_start(ok, round_trip);
    if (!ok) return;
    env.write_register(port_reg(Port, PortRepairTime), RepairUs);
    if (from_x2) begin
      fail_lane(Port, ToPort, 1);
      fail_lane(Port, ToPartner, 6);
    end else fail_lane(Port, ToPort, 5);
    wait_width(Port, DegradeCycles, ok);
    check_lanes({label, ", degraded"}, Port, 1, 8);
    if (!ok) begin
      lane_finish();
      return;
    end

    healed = env.host.cycle;
    partner_repairs = env.partner[Port].lanes.repairs_started;
    if (from_x2) begin
      heal(Port, ToPort, 1);
      heal(Port, ToPartner, 6);
    end else heal(Port, ToPort, 5);
    wait_width(Port, 4 * RepairCycles + DegradeCycles, ok);
    $display("MEASURE lane_repair_%s_rt%0d %0d cycles %0d", from_x2 ? "x2" : "x4", round_trip,
             env.host.cycle - healed, RepairCycles);
    if (ok && env.host.cycle - healed < longint'(RepairCycles))
      error($sformatf("%s: back at x8 %0d cycles after the heal, REPAIR_TIME is %0d cycles",
                      label, env.host.cycle - healed, RepairCycles));
    check_lanes({label, ", repaired"}, Port, 2, from_x2 ? 2 : 4);
    error_count(Port, ErrRecovery, count);
    if (recoveries(Port, count) != 2)
      error($sformatf("%s: %0d recoveries, expected one for the loss and one for the repair", label,
                      recoveries(Port, count)));
    if (port_first && env.partner[Port].lanes.repairs_started != partner_repairs)
      error($sformatf("%s: the partner started the repair", label));
    lane_finish();
  endtask

  // Healed lanes stay unused with REPAIR_ENABLE clear on both sides
  task lane_repair_off();
    bit ok;
    int unsigned count;
    env.knobs[Port].repair_time_cycles = RepairCycles;
    partner_lanes(Port, 8, 0);
    lane_start(ok);
    if (!ok) return;
    lane_control(Port, 8, 0);
    env.write_register(port_reg(Port, PortRepairTime), RepairUs);
    fail_lane(Port, ToPort, 5);
    wait_width(Port, DegradeCycles, ok);
    heal(Port, ToPort, 5);
    working[Port][ToPort] = 8'hDF;
    env.wait_cycles(3 * RepairCycles);
    wait_width(Port, 1000, ok);
    check_lanes("repair off", Port, 1, 8);
    error_count(Port, ErrRecovery, count);
    if (recoveries(Port, count) != 1)
      error($sformatf("repair off: %0d recoveries after the loss, expected 1", recoveries(Port,
                                                                                        count)));
    lane_finish();
  endtask

  // Design review L7: MAX_WIDTH 4 on one side with every lane good never starts a repair
  task lane_cap_no_repair();
    bit ok;
    int unsigned count;
    env.knobs[Port].repair_time_cycles = RepairCycles;
    lane_control(Port, 4);
    env.write_register(port_reg(Port, PortRepairTime), RepairUs);
    lane_start(ok);
    if (!ok) return;
    wait_width(Port, 1000, ok);
    env.wait_cycles(3 * RepairCycles);
    check_lanes("MAX_WIDTH 4", Port, 0, 0);
    error_count(Port, ErrRecovery, count);
    if (recoveries(Port, count) != 0 || env.partner[Port].lanes.lane_tests != partner_tests_before[Port])
      error($sformatf("MAX_WIDTH 4 with every lane good: %0d recoveries, %0d partner lane tests",
                      recoveries(Port, count),
                      env.partner[Port].lanes.lane_tests - partner_tests_before[Port]));
    lane_finish();
  endtask

  // RETRAIN at x8, x2 and x4, with MAX_WIDTH written before it
  task lane_retrain();
    bit ok;
    int unsigned count;
    int unsigned caps[5] = '{8, 2, 2, 4, 8};
    int unsigned changes[5] = '{0, 1, 1, 2, 3};
    int unsigned old[5] = '{0, 8, 8, 2, 4};
    lane_start(ok);
    if (!ok) return;
    foreach (caps[i]) begin
      lane_control(Port, caps[i]);
      retrain(Port);
      env.wait_cycles(200);
      wait_width(Port, DegradeCycles, ok);
      check_lanes($sformatf("RETRAIN %0d with MAX_WIDTH x%0d", i, caps[i]), Port, changes[i],
                  old[i]);
      env.wait_cycles(1000);
    end
    error_count(Port, ErrRecovery, count);
    if (recoveries(Port, count) != 5)
      error($sformatf("%0d recoveries for five RETRAIN writes", recoveries(Port, count)));
    lane_finish();
  endtask

  // Design review L9: a MAX_WIDTH write during LT2 waits for the next lane test
  task lane_max_width_in_lt2();
    bit ok;
    bit seen;
    lane_start(ok);
    if (!ok) return;
    retrain(Port);
    wait_block(Port, 8'hC2, DegradeCycles, seen);
    if (!seen) error("port sent no LT2 after RETRAIN");
    env.write_register(port_reg(Port, PortLaneControl), {16'd0, 8'd16, 8'h11});
    wait_width(Port, DegradeCycles, ok);
    check_lanes("MAX_WIDTH x2 written in LT2", Port, 0, 0);
    cap[Port][ToPartner] = 2;
    retrain(Port);
    env.wait_cycles(200);
    wait_width(Port, DegradeCycles, ok);
    check_lanes("RETRAIN after the write", Port, 1, 8);
    lane_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Losses during training
  // ---------------------------------------------------------------------------
  // Design review L2 and L6 (in LT2): a second lane lost at each step of the recovery that the
  // first loss began. Lanes 1 and 5 out leave lanes 2 and 3 at x2.
  task lane_lost_in_step(string step);
    bit ok;
    bit seen;
    lane_start(ok);
    if (!ok) return;
    fail_lane(Port, ToPort, 5);
    case (step)
      "lt1": wait_block(Port, 8'hC1, DegradeCycles, seen);
      "lt2": wait_block(Port, 8'hC2, DegradeCycles, seen);
      "lock": wait_partner_state(Port, PartnerRecoveryLock, DegradeCycles, seen);
      "config": wait_partner_state(Port, PartnerRecoveryConfig, DegradeCycles, seen);
      default: error({"unknown step ", step});
    endcase
    if (!seen) error($sformatf("the recovery never reached step %s", step));
    fail_lane(Port, step == "lt1" || step == "config" ? ToPartner : ToPort, 1);
    wait_width(Port, DegradeCycles, ok);
    check_lanes($sformatf("lane 1 lost in step %s", step), Port, 1, 8);
    lane_finish();
  endtask

  // A lane lost in the lock step of a recovery at x2 moves the link to the next pair
  task lane_lost_in_x2_recovery();
    bit ok;
    bit seen;
    lane_control(Port, 2);
    lane_start(ok);
    if (!ok) return;
    wait_width(Port, 1000, ok);
    retrain(Port);
    wait_partner_state(Port, PartnerRecoveryLock, DegradeCycles, seen);
    if (!seen) error("the recovery at x2 never reached its lock step");
    fail_lane(Port, ToPort, 0);
    wait_width(Port, DegradeCycles, ok);
    check_lanes("lane 0 lost in a recovery at x2", Port, 0, 0);
    lane_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Lanes that keep lock but corrupt data
  // ---------------------------------------------------------------------------
  // Design review L4: a noisy lane, or one with repeated bursts, ends outside the active group
  task lane_bad_data(bit bursts);
    bit ok;
    lane_status_t status;
    lane_start(ok);
    if (!ok) return;
    if (bursts) begin
      env.phy[Port].set_lane_bursts(ToPort, 3, 2500, 6);
      working[Port][ToPort][3] = 1'b0;
    end else fail_lane(Port, ToPort, 3, LaneNoisy, 5000);
    wait_width(Port, 4 * DegradeCycles, ok);
    read_lanes(Port, status);
    $display("%s on lane 3: x%0d group %0d, long test %0d, bad lanes %02h",
             bursts ? "bursts" : "noise", status.lanes, status.group, status.long_test,
             status.bad_lanes);
    check_lanes(bursts ? "bursts on lane 3" : "noisy lane 3", Port, 1, 8);
    lane_finish();
  endtask

  // Design review L4 in the lite build: a lane with a bit error rate of 1e-4 passes most short
  // lane tests but fails one flit in 40 at x8. With RECOVERY_RUN 2 and LANE_RECOVERY.LIMIT 1 the
  // first recovery of the run is long, and one failed block drops the lane.
  task lane_noisy_long();
    bit ok;
    lane_status_t status;
    env.write_register(port_reg(Port, PortRecoveryRun), 2);
    env.write_register(port_reg(Port, PortLaneRecovery), {16'd10000, 16'd1});
    lane_start(ok);
    if (!ok) return;
    fail_lane(Port, ToPort, 3, LaneNoisy, 100);
    wait_width(Port, 4 * DegradeCycles, ok);
    read_lanes(Port, status);
    if (!status.long_test) error("the lane test that dropped the noisy lane was not long");
    check_lanes("noisy lane 3 and a long lane test", Port, 1, 8);
    lane_finish();
  endtask

  // LANE_CORRECTED of the noisy lane against the bytes the channel changed
  task compare_corrected(string label, int unsigned lane, int unsigned cycles);
    bit [31:0] value;
    int unsigned counted[LaneCount];
    int unsigned corrupted;
    env.write_register(port_reg(Port, PortLaneCommand), 32'h2);
    env.phy[Port].clear_lane_counts();
    env.wait_cycles(cycles);
    corrupted = env.phy[Port].corrupted_bytes[ToPort][lane];
    for (int k = 0; k < LaneCount / 2; k++) begin
      read_port(Port, PortLaneCorrected + 16'(4 * k), value);
      counted[2*k] = value[15:0];
      counted[2*k+1] = value[31:16];
    end
    $display("MEASURE lane_corrected_%s %0d symbols %0d", label, counted[lane], corrupted);
    foreach (counted[k]) begin
      int unsigned expected = env.cfg.fec_enable && k == lane ? corrupted : 0;
      if (counted[k] > expected || counted[k] + expected / 20 + 2 < expected)
        error($sformatf("%s: LANE_CORRECTED of lane %0d is %0d, the channel changed %0d bytes",
                        label, k, counted[k], expected));
    end
  endtask

  task lane_corrected_counts();
    bit ok;
    lane_start(ok);
    if (!ok) return;
    fail_lane(Port, ToPort, 2, LaneNoisy, 100);
    working[Port][ToPort][2] = 1'b1;
    compare_corrected("x8_lane2", 2, 20000);
    heal(Port, ToPort, 2);
    fail_lane(Port, ToPort, 0);
    wait_width(Port, DegradeCycles, ok);
    fail_lane(Port, ToPort, 6, LaneNoisy, 100);
    working[Port][ToPort][6] = 1'b1;
    compare_corrected("x4_lane6", 6, 20000);
    heal(Port, ToPort, 6);
    check_lanes("counters", Port, 1, 8);
    lane_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Handshake cases of the design review
  // ---------------------------------------------------------------------------
  // Design review L1: one side freezes first, from detect and in a recovery
  task lane_freeze_first(bit port_first, int unsigned round_trip);
    bit ok;
    int unsigned count;
    bit [31:0] errors;
    if (port_first) partner_lanes(Port, 8, 1, 200);
    lane_control(Port, 8, 1, port_first ? 2 : 200);
    if (!port_first) partner_lanes(Port, 8, 1, 2);
    lane_start(ok, round_trip);
    if (!ok) return;
    retrain(Port);
    env.wait_cycles(200);
    wait_width(Port, DegradeCycles, ok);
    env.wait_cycles(4 * round_trip * FlitBeats + 2000);
    error_count(Port, ErrRecovery, count);
    if (recoveries(Port, count) != 1 ||
        env.partner[Port].lanes.lane_tests - partner_tests_before[Port] != 1)
      error($sformatf("%s froze first: %0d recoveries and %0d partner lane tests after RETRAIN",
                      port_first ? "port" : "partner", recoveries(Port, count),
                      env.partner[Port].lanes.lane_tests - partner_tests_before[Port]));
    check_lanes($sformatf("%s froze first", port_first ? "port" : "partner"), Port, 0, 0);
    lane_finish();
  endtask

  // Every seventh TS2 the port sends is lost on its way, so that the partner never sees eight in
  // a row. Ends with the port's first flit that is not a training flit; stuck tells whether the
  // partner was still in its config step just before that flit reached it. Flits enter the
  // channel as the port sends them and are due at the partner a latency later.
  bit ts2_done;

  task lose_ts2(bit from_detect, output int unsigned lost, output bit stuck);
    ikr_channel channel = env.downstream[Port];
    ikr_partner_state_e config_state = from_detect ? PartnerConfig : PartnerRecoveryConfig;
    int unsigned scanned = channel.flits;
    int unsigned ts2_seen = 0;
    longint unsigned due = 0;
    lost = 0;
    stuck = 0;
    for (int unsigned i = 0; i < 4 * DegradeCycles && due == 0; i++) begin
      while (scanned < channel.flits && due == 0) begin
        int index = int'(channel.pipeline.size()) - int'(channel.flits - scanned);
        ikr_flit_t flit;
        ikr_codeword_status_e status[FecCodewords];
        ikr_link_control_t control;
        scanned++;
        if (index < 0) continue;
        flit = channel.pipeline[index].flit;
        if (!ikr_flit_codec::decode(flit, env.cfg.fec_enable, status)) continue;
        control = ikr_flit_codec::get_control(flit);
        if (control.flit_type == FlitTraining && flit[0] == 8'h02 && flit[3][7] == from_detect) begin
          ts2_seen++;
          if (ts2_seen % 7 == 0) begin
            // A copy, because a queue element cannot be passed by reference in every simulator
            ikr_flit_t damaged = channel.pipeline[index].flit;
            channel.corrupt_whole(damaged);
            channel.pipeline[index].flit = damaged;
            lost++;
          end
        end else if (control.flit_type != FlitTraining && ts2_seen != 0)
          due = channel.pipeline[index].due;
      end
      @(posedge env.pipe_vif[0].clk);
    end
    while (due != 0 && env.phy[Port].cycle + 2 < due) @(posedge env.pipe_vif[0].clk);
    stuck = due != 0 && env.partner[Port].state == config_state;
    ts2_done = 1;
  endtask

  // Design review L5: TS2 lost at the end of a training or a recovery at x2 and the 100-flit
  // round trip leave the partner in its config step. The link must return to L0 at x2 without a
  // surprise link down, well inside RECOVERY_TIMEOUT.
  task lane_ts2_lost_x2(bit from_detect);
    bit ok;
    bit stuck;
    int unsigned lost;
    int unsigned count;
    string label = from_detect ? "TS2 lost in training at x2" : "TS2 lost in a recovery at x2";
    lane_control(Port, 2);
    if (from_detect) begin
      set_round_trip(100);
      ts2_done = 0;
      fork
        lose_ts2(1, lost, stuck);
      join_none
      bring_up(ok);
      if (!ok) return;
      backpressure();
      start_traffic();
      wait (ts2_done);
      baseline();
      recoveries_before[Port] = 0;
    end else begin
      lane_start(ok, 100);
      if (!ok) return;
      wait_width(Port, 1000, ok);
      retrain(Port);
      lose_ts2(0, lost, stuck);
    end
    $display("%s: %0d TS2 of the port lost, partner left in its config step: %0d", label, lost,
             stuck);
    if (!stuck || lost == 0) error($sformatf("%s: the partner was not left in its config step", label));
    wait_width(Port, DegradeCycles, ok, 1);
    env.wait_cycles(SettleCycles);
    error_count(Port, ErrRecovery, count);
    if (recoveries(Port, count) < (from_detect ? 1 : 2) || recoveries(Port, count) > 3)
      error($sformatf("%s: %0d recoveries", label, recoveries(Port, count)));
    // At x2 the frozen masks, and so the group, depend on when the LT0 of the unused lanes stop
    // arriving, which other tests check, so only the width is checked here
    check_lanes(label, Port, 0, 0, 0);
    lane_finish();
  endtask

  // Design review L10: a lost resend at x2 and the 100-flit round trip is recovered by the NAK
  // timer, so the port's automatic ack timeout never goes back a second time
  task lane_lost_resend_x2();
    bit ok;
    int unsigned stalls_before;
    int unsigned stalls_after;
    lane_control(Port, 2);
    set_round_trip(100);
    bring_up(ok);
    if (!ok) return;
    wait_width(Port, 1000, ok);
    backpressure(1000, 1000, 8);
    posted_writes_only();
    for (int p = 0; p < PortCount; p++) port_traffic[p] = p == Port;
    host_write_window[Port] = 48;
    start_traffic();
    env.wait_cycles(WarmupCycles);
    error_count(Port, CountReplayStall, stalls_before);
    env.downstream[Port].lose_flit(2);
    env.wait_cycles(12000);
    if (env.downstream[Port].lose_copies != 0)
      error($sformatf("%0d copies of the flit were not lost", env.downstream[Port].lose_copies));
    error_count(Port, CountReplayStall, stalls_after);
    $display("MEASURE lane_lost_resend_x2_ack_timeouts %0d events 0", stalls_after - stalls_before);
    if (stalls_after != stalls_before)
      error($sformatf("port's ack timer went back %0d times for one lost resend at x2",
                      stalls_after - stalls_before));
    stop_traffic(ok, 400000);
    wait_posted_delivered();
    check_all();
  endtask

  // ---------------------------------------------------------------------------
  // Resets and the other port
  // ---------------------------------------------------------------------------
  // Wait for a lane test of the port, started by lane 5 lost
  task lose_lane_into_test(output bit ok);
    lane_status_t status;
    fail_lane(Port, ToPort, 5);
    ok = 0;
    for (int i = 0; i < 2000 && !ok; i++) begin
      read_lanes(Port, status);
      ok = status.lane_test;
    end
    if (!ok) error("port started no lane test after lane 5 was lost");
  endtask

  // Port soft reset in a lane test or at x4, with accesses in the first cycle after it
  task lane_soft_reset(bit in_test);
    bit ok;
    ikr_host_request write;
    ikr_host_request read;
    bring_up(ok);
    if (!ok) return;
    backpressure();
    dma_write_window[Port] = 0;
    dma_read_window[Port] = 0;
    start_traffic();
    env.wait_cycles(2000);
    baseline();
    if (in_test) lose_lane_into_test(ok);
    else begin
      fail_lane(Port, ToPort, 5);
      wait_width(Port, DegradeCycles, ok);
      env.wait_cycles(1000);
    end

    port_traffic[Port] = 0;
    env.write_register(port_reg(Port, ikr_env::PortControl), ikr_env::ControlEnable | ControlSoftReset);
    env.wait_cycles(500);
    forget_port(Port);
    first_cycle_requests(Port, write, read);
    env.write_register(port_reg(Port, ikr_env::PortControl), ikr_env::ControlEnable);
    wait_done(write, 5000);
    wait_done(read, 5000);
    if (!write.transfer.done || !read.transfer.done)
      error("accesses right after the soft reset were not answered");
    else if (write.transfer.resp != AxiRespSlverr || read.transfer.resp != AxiRespSlverr)
      error("accesses to the untrained port after soft reset not answered with SLVERR");

    // Training from detect finds lane 5 out; the first L0 after a port reset is no change
    wait_width(Port, DegradeCycles, ok);
    check_lanes(in_test ? "soft reset in a lane test" : "soft reset at x4", Port, in_test ? 0 : 1, 0);
    stop_traffic(ok);
    sb.check_host_requests(Port, 1);
    sb.restart(Port);
    port_traffic[Port] = 1;
    dma_write_window[Port] = 8;
    dma_read_window[Port] = 4;
    env.partner[Port].link_downs = 0;
    start_traffic();
    lane_finish();
  endtask

  // presetn alone in a lane test or at x4: the port keeps its lanes, the registers reset
  task lane_presetn(bit in_test);
    bit ok;
    bit slverr;
    bit [31:0] value;
    bring_up(ok);
    if (!ok) return;
    backpressure();
    start_traffic();
    env.wait_cycles(2000);
    baseline();
    for (int p = 0; p < PortCount; p++) begin
      dma_write_window[p] = 0;
      dma_read_window[p]  = 0;
    end
    while (env.requester[0].reads_outstanding() + env.requester[1].reads_outstanding() +
           dma_writes_pending(0) + dma_writes_pending(1) != 0)
      @(posedge env.pipe_vif[0].clk);
    lane_control(Port, 8, 1, 40);
    if (in_test) lose_lane_into_test(ok);
    else begin
      fail_lane(Port, ToPort, 5);
      wait_width(Port, DegradeCycles, ok);
    end

    @(posedge env.pipe_vif[0].clk);
    #1ps;
    ikr_hold_presetn = 1;
    env.wait_cycles(8);
    fork
      begin
        @(posedge env.pipe_vif[0].clk);
        #1ps;
        ikr_hold_presetn = 0;
      end
      env.apb.read(ikr_env::RegId, value, slverr);
    join
    if (slverr || value != 32'h494B_0100)
      error($sformatf("APB read right after presetn: %08h, PSLVERR %0d", value, slverr));
    read_port(Port, PortLaneControl, value);
    if (value != LaneControlReset)
      error($sformatf("LANE_CONTROL %08h after presetn, reset value %08h", value, LaneControlReset));
    cap[Port][ToPartner] = 8;

    // The link finishes its lane test or stays at x4 without ENABLE
    wait_width(Port, DegradeCycles, ok);
    check_lanes(in_test ? "presetn in a lane test" : "presetn at x4", Port, 1, 8);
    stop_traffic(ok);
    check_all(0, 1);
    env.configure(1);
    configure_msi();
    for (int p = 0; p < PortCount; p++) begin
      dma_write_window[p] = 8;
      dma_read_window[p]  = 4;
      sb.restart(p);
    end
    start_traffic();
    lane_finish();
  endtask

  // The other port's rate over one port's degrade, measured as the containment tests do
  task lane_other_port_rate();
    bit ok;
    real rate_before;
    real after;
    longint unsigned injected;
    bring_up(ok);
    if (!ok) return;
    backpressure();
    baseline();
    steady_writes = 12;
    steady_reads = host_read_window[HealthyPort];
    steady_dma_writes = 12;
    host_write_window[FaultyPort] = 12;
    dma_write_window[FaultyPort] = 12;
    start_steady_traffic(HealthyPort);
    start_paced_load(FaultyPort);
    fork
      record_link_bytes(HealthyPort);
    join_none
    env.wait_cycles(3000);
    measure_port(HealthyPort, WindowCycles, rate_before);
    injected = env.host.cycle;
    fail_lane(FaultyPort, ToPort, 5);
    measure_after(HealthyPort, injected, 1, WindowCycles, after);
    $display("MEASURE lane_degrade_healthy_port_rate %.1f percent_of_before 95",
             rate_before > 0 ? 100.0 * after / rate_before : 0.0);
    if (after < 0.95 * rate_before)
      error($sformatf("port %0d moved %.1f bytes a cycle during the other port's degrade, %.1f before",
                      HealthyPort, after, rate_before));
    wait_width(FaultyPort, DegradeCycles, ok);
    check_lanes("degrade beside a busy port", FaultyPort, 1, 8);
    history_on = 0;
    paced_on[FaultyPort] = 0;
    port_traffic[FaultyPort] = 1;
    lane_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "lane_port_rx_lost": lane_lost(ToPort, 5);
      "lane_partner_rx_lost": lane_lost(ToPartner, 2);
      "lane_lost_both_groups": lane_lost_both_groups();
      "lane_second_loss": lane_second_loss();
      "lane_no_pair": lane_no_pair();
      "lane_repair_x4_rt8": lane_repair(8, 0);
      "lane_repair_x4_rt100": lane_repair(100, 0);
      "lane_repair_x2_rt8": lane_repair(8, 1);
      "lane_repair_x2_rt100": lane_repair(100, 1);
      "lane_repair_x4_rt100_port_first": lane_repair(100, 0, 1);
      "lane_repair_x2_rt100_port_first": lane_repair(100, 1, 1);
      "lane_repair_off": lane_repair_off();
      "lane_cap_no_repair": lane_cap_no_repair();
      "lane_retrain": lane_retrain();
      "lane_max_width_in_lt2": lane_max_width_in_lt2();
      "lane_lost_in_lt1": lane_lost_in_step("lt1");
      "lane_lost_in_lt2": lane_lost_in_step("lt2");
      "lane_lost_in_lock": lane_lost_in_step("lock");
      "lane_lost_in_config": lane_lost_in_step("config");
      "lane_lost_in_x2_recovery": lane_lost_in_x2_recovery();
      "lane_noisy": lane_bad_data(0);
      "lane_bursts": lane_bad_data(1);
      "lane_noisy_long": lane_noisy_long();
      "lane_corrected_counts": lane_corrected_counts();
      "lane_port_freezes_first_rt8": lane_freeze_first(1, 8);
      "lane_port_freezes_first_rt100": lane_freeze_first(1, 100);
      "lane_partner_freezes_first_rt8": lane_freeze_first(0, 8);
      "lane_partner_freezes_first_rt100": lane_freeze_first(0, 100);
      "lane_ts2_lost_x2": lane_ts2_lost_x2(0);
      "lane_ts2_lost_x2_detect": lane_ts2_lost_x2(1);
      "lane_lost_resend_x2": lane_lost_resend_x2();
      "lane_soft_reset_in_test": lane_soft_reset(1);
      "lane_soft_reset_at_x4": lane_soft_reset(0);
      "lane_presetn_in_test": lane_presetn(1);
      "lane_presetn_at_x4": lane_presetn(0);
      "lane_other_port_rate": lane_other_port_rate();
      default: super.dispatch(name, found);
    endcase
  endtask
endclass
// verilator lint_on UNUSEDSIGNAL
