// Payload share at x4 and x2

class ikr_tests_lane_perf extends ikr_tests_lanes;
  // Caps and lost lanes of one port, set before training from detect
  typedef struct {
    int unsigned port_cap;
    int unsigned partner_cap;
    bit [7:0] lost_to_port;
    bit [7:0] lost_to_partner;
  } lane_setup_t;

  function new(ikr_env environment);
    super.new(environment);
  endfunction

  // ---------------------------------------------------------------------------
  // Width set-up
  // ---------------------------------------------------------------------------
  task apply_setup(int port, lane_setup_t setup);
    if (setup.port_cap != 8) lane_control(port, setup.port_cap);
    if (setup.partner_cap != 8) partner_lanes(port, setup.partner_cap);
    for (int lane = 0; lane < LaneCount; lane++) begin
      if (setup.lost_to_port[lane]) fail_lane(port, ToPort, lane);
      if (setup.lost_to_partner[lane]) fail_lane(port, ToPartner, lane);
    end
  endtask

  // The testbench's width rule must give the width the test is named for
  function void check_setup(int port, int unsigned lanes, int unsigned group);
    int unsigned expected_lanes;
    int unsigned expected_group;
    expected_now(port, expected_lanes, expected_group);
    if (expected_lanes != lanes || expected_group != group)
      error($sformatf(
            "port %0d set up for x%0d group %0d, the width rule gives x%0d group %0d",
            port,
            lanes,
            group,
            expected_lanes,
            expected_group
            ));
  endfunction

  // Share of the raw rate narrowed to the width, 64 bytes a cycle times w/8
  function void check_narrowed_share(string figure, longint unsigned bytes, int unsigned lanes,
                                     int unsigned target);
    real share = 100.0 * real'(bytes) / real'(RawBytesPerCycle * lanes / 8 * MeasureCycles);
    $display("MEASURE %s %.1f percent %0d", figure, share, target);
    if (share < real'(target))
      error($sformatf(
            "%s is %.1f%% of the x%0d raw rate, target %0d%%", figure, share, lanes, target));
  endfunction

  // ---------------------------------------------------------------------------
  // Posted writes at a narrow width
  // ---------------------------------------------------------------------------
  // The traffic of perf_writes, measured in both directions in one window, because at x4 and x2
  // both ports together fit the host slave's W channel
  task lane_perf_writes(string name, int unsigned lanes, int unsigned round_trip, bit noisy,
                        lane_setup_t setup[PortCount], int unsigned group[PortCount]);
    bit ok;
    int unsigned target = noisy ? 84 : 85;
    longint unsigned tx_start[PortCount];
    longint unsigned rx_start[PortCount];
    int unsigned changes_start[PortCount];
    int unsigned recoveries_start[PortCount];
    int unsigned partner_changes[PortCount];
    int unsigned partner_tests[PortCount];
    int unsigned count;
    lane_status_t status;

    for (int p = 0; p < PortCount; p++) begin
      apply_setup(p, setup[p]);
      check_setup(p, lanes, group[p]);
    end
    set_round_trip(round_trip);
    bring_up(ok);
    if (!ok) return;
    for (int p = 0; p < PortCount; p++) begin
      wait_width(p, DegradeCycles, ok);
      if (!ok) return;
    end
    backpressure(1000, 1000, 8);
    if (noisy)
      for (int p = 0; p < PortCount; p++) begin
        env.downstream[p].set_noisy();
        env.upstream[p].set_noisy();
      end
    posted_writes_only();
    for (int p = 0; p < PortCount; p++) begin
      host_write_window[p] = 48;
      dma_write_window[p]  = 96;
    end
    start_traffic();
    env.wait_cycles(WarmupCycles);

    // Window
    for (int p = 0; p < PortCount; p++) begin
      error_count(p, ErrWidthChanged, changes_start[p]);
      error_count(p, ErrRecovery, recoveries_start[p]);
      partner_changes[p] = env.partner[p].width_change_count();
      partner_tests[p]   = env.partner[p].lane_test_count();
    end
    for (int p = 0; p < PortCount; p++) begin
      tx_start[p] = sb.tx_payload_bytes[p];
      rx_start[p] = sb.rx_payload_bytes[p];
    end
    env.wait_cycles(MeasureCycles);
    for (int p = 0; p < PortCount; p++) begin
      check_narrowed_share($sformatf("tx_payload_share_%s_port%0d", name, p),
                           sb.tx_payload_bytes[p] - tx_start[p], lanes, target);
      check_narrowed_share($sformatf("rx_payload_share_%s_port%0d", name, p),
                           sb.rx_payload_bytes[p] - rx_start[p], lanes, target);
    end

    // Width through the window
    for (int p = 0; p < PortCount; p++) begin
      read_lanes(p, status);
      error_count(p, ErrWidthChanged, count);
      if (count != changes_start[p] || env.partner[p].width_change_count() != partner_changes[p])
        error($sformatf(
              "port %0d width changed in the window: %0d changes, partner %0d",
              p,
              count - changes_start[p],
              env.partner[p].width_change_count() - partner_changes[p]
              ));
      if (status.lanes != lanes || status.group != group[p] || env.partner[p].width() != lanes ||
          env.partner[p].group() != group[p])
        error($sformatf(
              "port %0d at x%0d group %0d after the window, partner x%0d group %0d, expected x%0d group %0d",
              p,
              status.lanes,
              status.group,
              env.partner[p].width(),
              env.partner[p].group(),
              lanes,
              group[p]
              ));
      error_count(p, ErrRecovery, count);
      $display(
          "port %0d at x%0d group %0d: %0d recoveries and %0d partner lane tests in the window", p,
          status.lanes, status.group, count - recoveries_start[p],
          env.partner[p].lane_test_count() - partner_tests[p]);
    end

    stop_traffic(ok, 400000);
    wait_posted_delivered();
    check_all();
    for (int p = 0; p < PortCount; p++)
      if (env.partner[p].link_downs != 0)
        error($sformatf("partner %0d took the link down %0d times", p, env.partner[p].link_downs));
  endtask

  // Port 0 capped by its own MAX_WIDTH or the partner's, port 1 narrowed by lost lanes, so that
  // each test has a group other than 0
  task lane_perf_case(string name, output bit found);
    lane_setup_t setup[PortCount];
    int unsigned group[PortCount];
    found = 1;
    for (int p = 0; p < PortCount; p++) setup[p] = '{8, 8, 8'h00, 8'h00};
    case (name)
      "lane_perf_writes_x4_rt8": begin
        setup[0].port_cap = 4;
        setup[1].lost_to_port = 8'h04;
        group = '{0, 1};
        lane_perf_writes("x4_rt8", 4, 8, 0, setup, group);
      end
      "lane_perf_writes_x4_rt100": begin
        setup[0].partner_cap = 4;
        setup[1].lost_to_partner = 8'h02;
        group = '{0, 1};
        lane_perf_writes("x4_rt100", 4, 100, 0, setup, group);
      end
      "lane_perf_writes_x4_rt8_noisy": begin
        setup[0].lost_to_port = 8'h40;
        setup[1].lost_to_partner = 8'h08;
        group = '{0, 1};
        lane_perf_writes("x4_rt8_noisy", 4, 8, 1, setup, group);
      end
      "lane_perf_writes_x2_rt8": begin
        setup[0].port_cap = 2;
        setup[1].lost_to_port = 8'h01;
        setup[1].lost_to_partner = 8'h20;
        group = '{0, 1};
        lane_perf_writes("x2_rt8", 2, 8, 0, setup, group);
      end
      "lane_perf_writes_x2_rt100": begin
        setup[0].partner_cap = 2;
        setup[0].lost_to_port = 8'h02;
        setup[0].lost_to_partner = 8'h04;
        setup[1].lost_to_port = 8'h22;
        setup[1].lost_to_partner = 8'h08;
        group = '{2, 3};
        lane_perf_writes("x2_rt100", 2, 100, 0, setup, group);
      end
      default: found = 0;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual task dispatch(string name, output bit found);
    lane_perf_case(name, found);
    if (!found) super.dispatch(name, found);
  endtask
endclass
