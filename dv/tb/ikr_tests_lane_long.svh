// Use case 1 across width changes

// Port numbers are ints used as indices, so their upper bits go unread.
// verilator lint_off UNUSEDSIGNAL
class ikr_tests_lane_long extends ikr_tests_lane_time;
  localparam int unsigned ShortFlitGoal = 3000;
  localparam int unsigned ShortEpochCycles = 5000;
  localparam int unsigned WidthStages = 4;

  function new(ikr_env environment);
    super.new(environment);
  endfunction

  // ---------------------------------------------------------------------------
  // Width stages
  // ---------------------------------------------------------------------------
  // Percent of the flit goal at which each stage begins: x4, repair, x2, repair
  function int unsigned stage_percent(int unsigned stage);
    int unsigned percent[WidthStages] = '{10, 30, 50, 60};
    return percent[stage];
  endfunction

  // Port 0 loses lane 5 at its receiver and port 1 lane 2 at the partner's, which leaves group 0
  // and group 1 at x4. The second loss takes one lane in each x4 group and one of the pair
  // beside the last, so port 0 ends on lanes 4-5 and port 1 on lanes 6-7.
  function void apply_stage(int unsigned stage);
    case (stage)
      0: begin
        fail_lane(0, ToPort, 5);
        fail_lane(1, ToPartner, 2);
      end
      2: begin
        fail_lane(0, ToPort, 0);
        fail_lane(0, ToPartner, 2);
        fail_lane(0, ToPort, 6);
        fail_lane(1, ToPartner, 1);
        fail_lane(1, ToPort, 3);
        fail_lane(1, ToPartner, 5);
      end
      default:
      for (int p = 0; p < PortCount; p++)
      for (int d = 0; d < 2; d++)
      for (int lane = 0; lane < LaneCount; lane++) if (!working[p][d][lane]) heal(p, d, lane);
    endcase
  endfunction

  // One stage on both ports at once, under traffic. A heal waits for the repair.
  task width_stage(int unsigned stage, output bit ok);
    int unsigned old_lanes[PortCount];
    int unsigned group;
    bit port_ok[PortCount];
    int unsigned limit = stage % 2 == 0 ? DegradeCycles : 4 * RepairCycles + DegradeCycles;
    for (int p = 0; p < PortCount; p++) expected_now(p, old_lanes[p], group);
    apply_stage(stage);
    fork
      wait_width(0, limit, port_ok[0]);
      wait_width(1, limit, port_ok[1]);
    join
    for (int p = 0; p < PortCount; p++)
      check_lanes($sformatf("stage %0d at %0d flits", stage, fewest_flits()), p, stage + 1,
                  old_lanes[p]);
    ok = port_ok[0] && port_ok[1];
  endtask

  // ---------------------------------------------------------------------------
  // The run
  // ---------------------------------------------------------------------------
  // Traffic and channels as in uc1_long, with REPAIR_TIME short on both sides. The partners wait
  // twice as long, so that the repairs are the design's own and not answers to the partner's LT1.
  task lanes_setup(output bit ok);
    for (int p = 0; p < PortCount; p++) env.knobs[p].repair_time_cycles = 2 * RepairCycles;
    start_replay(ok);
    if (!ok) return;
    for (int p = 0; p < PortCount; p++) env.write_register(port_reg(p, PortRepairTime), RepairUs);
    use_case_1_setup();
    baseline();
  endtask

  // Each epoch drains and runs the full scoreboard as uc1_long does. A stage falls in the first
  // epoch that starts past its share of the goal, a quarter of the way in, so that the width
  // changes under traffic and the epoch then drains at the new width.
  task uc1_lanes(string name, int unsigned default_goal, int unsigned epoch_cycles);
    bit ok;
    int unsigned goal;
    int unsigned epoch;
    int unsigned stage;
    bit stage_now;
    longint unsigned started;
    if (!$value$plusargs("flits=%d", goal)) goal = default_goal;
    lanes_setup(ok);
    if (!ok) return;
    started = env.host.cycle;

    while (fewest_flits() < goal || stage < WidthStages) begin
      stage_now = stage < WidthStages && fewest_flits() >= goal / 100 * stage_percent(stage);
      if (epoch == EpochLimit) begin
        error($sformatf(
              "%0d payload flits and %0d stages after %0d epochs, goal %0d",
              fewest_flits(),
              stage,
              epoch,
              goal
              ));
        break;
      end
      for (int p = 0; p < PortCount; p++) check_sequence[p] = 0;
      start_long_traffic();
      ok = 1;
      fork
        env.wait_cycles(epoch_cycles);
        if (stage_now) begin
          env.wait_cycles(epoch_cycles / 4);
          width_stage(stage, ok);
          stage++;
        end
      join
      stop_traffic(ok);
      wait_posted_delivered();
      finish_replay();
      epoch++;
      $display("EPOCH %0d cycle %0d stage %0d flits %0d %0d %0d %0d errors %0d", epoch,
               env.host.cycle - started, stage, env.partner[0].payload_flits_received,
               env.partner[0].payload_flits_sent, env.partner[1].payload_flits_received,
               env.partner[1].payload_flits_sent, env.errors);
      if (env.errors != 0) break;
      forget_epoch();
    end

    for (int p = 0; p < PortCount; p++) begin
      check_lanes("end of run", p, WidthStages, 2);
      if (env.partner[p].link_downs != 0)
        error($sformatf("partner %0d took the link down %0d times", p, env.partner[p].link_downs));
      $display(
          "MEASURE %s_port%0d payload_flits to_partner %0d from_partner %0d uncorrectable %0d %0d flits %0d",
          name, p, env.partner[p].payload_flits_received, env.partner[p].payload_flits_sent,
          env.downstream[p].uncorrectable_flits, env.upstream[p].uncorrectable_flits, goal);
    end
    if (fewest_flits() < goal)
      error($sformatf("%0d payload flits in the fewest direction, goal %0d", fewest_flits(), goal));
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "uc1_long_lanes": uc1_lanes(name, FlitGoal, EpochCycles);
      "uc1_lanes_short": uc1_lanes(name, ShortFlitGoal, ShortEpochCycles);
      default: super.dispatch(name, found);
    endcase
  endtask
endclass
// verilator lint_on UNUSEDSIGNAL
