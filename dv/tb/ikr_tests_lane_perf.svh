// Payload share at x4 and x2

class ikr_tests_lane_perf extends ikr_tests_lanes;
  // Caps and lost lanes of one port, set before training from detect
  typedef struct {
    int unsigned port_cap;
    int unsigned partner_cap;
    bit [7:0] lost_to_port;
    bit [7:0] lost_to_partner;
  } lane_setup_t;

  // Channel and partner counters of one port, for the line that shows where a share went
  typedef struct {
    int unsigned tx_flits;
    int unsigned tx_uncorrectable;
    int unsigned tx_new;
    int unsigned selective_naks;
    int unsigned go_back_naks;
    int unsigned nak_timer;
    int unsigned rx_flits;
    int unsigned rx_uncorrectable;
    int unsigned rx_resent;
    int unsigned rx_go_backs;
  } window_tally_t;

  // Host W beats of the window by the port of the write they belong to, index PortCount for a
  // beat offered before its AW
  bit w_watch_on;
  int unsigned w_port_taken[PortCount+1];
  int unsigned w_port_refused[PortCount+1];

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

  function window_tally_t tally(int port);
    window_tally_t counts;
    counts.tx_flits = env.downstream[port].flits;
    counts.tx_uncorrectable = env.downstream[port].uncorrectable_flits;
    counts.tx_new = env.partner[port].payload_flits_received;
    counts.selective_naks = env.partner[port].replay_rx.selective_naks;
    counts.go_back_naks = env.partner[port].replay_rx.go_back_naks;
    counts.nak_timer = env.partner[port].replay_rx.timer_expiries;
    counts.rx_flits = env.upstream[port].flits;
    counts.rx_uncorrectable = env.upstream[port].uncorrectable_flits;
    counts.rx_resent = env.partner[port].replay_tx.resent_flits;
    counts.rx_go_backs = env.partner[port].replay_tx.go_backs;
    return counts;
  endfunction

  function void print_tally(int port, window_tally_t opened, window_tally_t closed);
    $display(
        "port %0d tx: %0d flits, %0d uncorrectable, %0d new payload flits, partner NAKs %0d selective %0d go-back, %0d NAK timer expiries",
        port, closed.tx_flits - opened.tx_flits, closed.tx_uncorrectable - opened.tx_uncorrectable,
        closed.tx_new - opened.tx_new, closed.selective_naks - opened.selective_naks,
        closed.go_back_naks - opened.go_back_naks, closed.nak_timer - opened.nak_timer);
    $display(
        "port %0d rx: %0d flits, %0d uncorrectable, partner resent %0d flits and went back %0d times",
        port, closed.rx_flits - opened.rx_flits, closed.rx_uncorrectable - opened.rx_uncorrectable,
        closed.rx_resent - opened.rx_resent, closed.rx_go_backs - opened.rx_go_backs);
  endfunction

  function int port_of(bit [AddrWidth-1:0] address);
    for (int p = 0; p < PortCount; p++)
    if (address >= ikr_env::MmioBase[p] && address < ikr_env::MmioBase[p] + ikr_env::MmioSize)
      return p;
    return PortCount;
  endfunction

  // W follows AW order on the shared slave, so the write at the head of W is the oldest accepted
  // AW whose last beat has not been taken
  task watch_w_heads();
    int heads[$];
    forever begin
      int head;
      @(posedge env.pipe_vif[0].clk);
      if (env.host.vif.req.aw_valid && env.host.vif.resp.aw_ready)
        heads.push_back(port_of(env.host.vif.req.aw.addr));
      head = heads.size() != 0 ? heads[0] : PortCount;
      if (env.host.vif.req.w_valid && w_watch_on) begin
        if (env.host.vif.resp.w_ready) w_port_taken[head]++;
        else w_port_refused[head]++;
      end
      if (env.host.vif.req.w_valid && env.host.vif.resp.w_ready && env.host.vif.req.w.last &&
          heads.size() != 0)
        void'(heads.pop_front());
    end
  endtask

  function int unsigned nop_flits(int port);
    int unsigned count = 0;
    foreach (env.downstream[port].records[i])
    if (env.downstream[port].records[i].control.flit_type == FlitNop) count++;
    return count;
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
    int unsigned w_taken;
    int unsigned w_refused;
    window_tally_t opened[PortCount];
    string random_state;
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
    // A new thread draws from the test's random stream, so the stream is put back
    random_state = process::self().get_randstate();
    fork
      watch_w_heads();
    join_none
    process::self().set_randstate(random_state);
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
      opened[p]   = tally(p);
      env.downstream[p].records.delete();
      env.downstream[p].keep_records = 1;
    end
    w_watch_on = 1;
    count_w_beats(MeasureCycles, w_taken, w_refused);
    w_watch_on = 0;
    for (int p = 0; p < PortCount; p++) env.downstream[p].keep_records = 0;
    for (int p = 0; p < PortCount; p++) begin
      check_narrowed_share($sformatf("tx_payload_share_%s_port%0d", name, p),
                           sb.tx_payload_bytes[p] - tx_start[p], lanes, target);
      check_narrowed_share($sformatf("rx_payload_share_%s_port%0d", name, p),
                           sb.rx_payload_bytes[p] - rx_start[p], lanes, target);
      print_tally(p, opened[p], tally(p));
      $display("port %0d tx: %0d NOP flits, host W beats of its writes taken %0d, refused %0d", p,
               nop_flits(p), w_port_taken[p], w_port_refused[p]);
      env.downstream[p].records.delete();
    end
    $display("host W beats taken in %0d of %0d cycles, offered and refused in %0d", w_taken,
             MeasureCycles, w_refused);
    $display("host W beats offered before their AW: taken %0d, refused %0d",
             w_port_taken[PortCount], w_port_refused[PortCount]);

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
