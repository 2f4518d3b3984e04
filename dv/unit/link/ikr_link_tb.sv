`timescale 1ns / 10ps
// Link state machine test against a behavioural partner and PHY written from the link chapter
module ikr_link_tb;
  import ikr_pkg::*;

  logic clk = 0;
  logic rst_n;
  ikr_port_control_t control;
  logic contained;
  ikr_credit_t advertised_posted, advertised_non_posted, advertised_completion;
  logic partner_credit_valid;
  ikr_credit_t partner_posted, partner_non_posted, partner_completion;
  logic transmit_enable, training_enable;
  ikr_training_set_t training_set_tx;
  logic training_sent;
  logic training_started;
  logic transmit_idle;
  logic training_valid;
  ikr_training_set_t training_set_rx;
  logic flit_valid, flit_half, flit_good;
  ikr_link_control_t flit_control;
  logic pipe_elec_idle;
  logic [1:0] pipe_power_down;
  logic pipe_phy_reset_n;
  logic [LaneCount-1:0] pipe_rx_valid, pipe_rx_elec_idle;
  logic pipe_phy_status;
  ikr_link_state_e link_state;
  ikr_link_state_e reported_state;
  logic link_up, tlp_enable, link_trained, recovery_exit;
  ikr_error_report_t report;
  logic tick_us;
  logic lane_test_start, lane_test_active, long_request;
  logic lane_test_done, lane_test_failed, long_test;
  ikr_lane_choice_t choice;
  logic lt1_seen, lanes_some_lost, lanes_all_lost, lane_marked, repair_due;
  ikr_width_e old_width;
  int errors = 0;
  int checks = 0;

  always #1 clk = ~clk;

  ikr_link_training dut (.*);

  // ---------------------------------------------------------------------------
  // Lane unit model: a lane test of fixed length ending at next_width, lane loss after 4 cycles
  // ---------------------------------------------------------------------------
  int lane_test_cycles = 48;
  int lane_test_left;
  ikr_width_e next_width = WidthX8;
  bit fail_lane_test;
  int lane_tests, long_lane_tests;
  logic [LaneCount-1:0][2:0] lost_cycles;
  ikr_lane_mask_t lost_mask, active_mask;
  int tick_count;

  assign active_mask = ikr_group_mask(choice);
  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      lost_mask[lane] = lost_cycles[lane] >= 4;
    end
  end
  assign lanes_all_lost = !lane_test_active && (active_mask != '0)
      && ((lost_mask & active_mask) == active_mask);
  assign lanes_some_lost = !lane_test_active && ((lost_mask & active_mask) != '0)
      && !lanes_all_lost;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      choice <= '{width: WidthNone, group: '0};
      lane_test_left <= 0;
      lane_test_done <= 0;
      lane_test_failed <= 0;
      long_test <= 0;
      lost_cycles <= '0;
      tick_count <= 0;
      tick_us <= 0;
    end else begin
      lane_test_done <= 0;
      lane_test_failed <= 0;
      tick_count <= (tick_count + 1) % 10;
      tick_us <= tick_count == 9;
      for (int lane = 0; lane < LaneCount; lane++) begin
        if (pipe_rx_valid[lane] && !pipe_rx_elec_idle[lane]) lost_cycles[lane] <= 0;
        else if (lost_cycles[lane] < 7) lost_cycles[lane] <= lost_cycles[lane] + 1;
      end
      if (lane_test_start) begin
        lane_tests++;
        if (long_request) long_lane_tests++;
        long_test <= long_request;
        lane_test_left <= lane_test_cycles;
      end else if (lane_test_active && lane_test_left > 0) begin
        lane_test_left <= lane_test_left - 1;
        if (lane_test_left == 1) begin
          if (fail_lane_test) lane_test_failed <= 1;
          else begin
            lane_test_done <= 1;
            choice <= '{width: next_width, group: '0};
          end
        end
      end
    end
  end

  task automatic check(input bit cond, input string what);
    checks++;
    if (!cond) begin
      $error("%s (state %s)", what, link_state.name());
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // PHY model: phy_status high in reset, low 10 cycles after, pulse 5 cycles after power change
  // ---------------------------------------------------------------------------
  int phy_ready_count;
  logic [1:0] power_seen;
  int power_count;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_phy_status <= 1;
      phy_ready_count <= 0;
      power_seen <= PipePowerOff;
      power_count <= 0;
    end else if (!pipe_phy_reset_n) begin
      pipe_phy_status <= 1;
      phy_ready_count <= 0;
      power_seen <= pipe_power_down;
      power_count <= 0;
    end else begin
      pipe_phy_status <= 0;
      if (phy_ready_count < 10) begin
        phy_ready_count <= phy_ready_count + 1;
        pipe_phy_status <= 1;
      end else if (pipe_power_down != power_seen) begin
        power_count <= power_count + 1;
        if (power_count == 5) begin
          pipe_phy_status <= 1;
          power_seen <= pipe_power_down;
          power_count <= 0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Packer model and partner, one flit slot every flit time (4, 8 or 16 cycles)
  // ---------------------------------------------------------------------------
  // The packer reports a training flit's start the cycle after its first beat and its end the
  // cycle after its last beat, and finishes every flit it has begun. Its four beats come one flit
  // time apart divided by four.
  typedef enum {
    PDetect,
    PPolling,
    PConfig,
    PL0,
    PRecLock,
    PRecConfig
  } partner_e;
  partner_e pstate;
  int slot;
  int slot_cycles;
  int slot_length;
  bit slot_active, slot_training, slot_disable;
  int p_run, p_sent_ts2, p_waited;
  bit p_ts2_seen, p_run_done;
  logic [7:0] p_link;
  bit partner_silent, partner_from_detect_in_recovery, partner_force_recovery;
  bit partner_send_from_detect;
  int partner_stale_ts2;
  int partner_wrong_link;
  bit partner_lose_ts2;
  int p_config_ts2;
  int corrupt_count;
  int p_sent_target = 16;
  bit lane_loss;
  int dut_disable_flits, dut_ts_from_detect_bad, dut_nop_sent;
  int credit_valid_pulses, recovery_events, surprise_events, recovery_exits;
  int width_change_events;
  ikr_training_set_t tx_capture;
  bit tx_is_training, tx_is_nop;

  localparam ikr_credit_t PartnerP = '{header: 8'h40, data: 12'h7C0};
  localparam ikr_credit_t PartnerNp = '{header: 8'h20, data: 12'h100};
  localparam ikr_credit_t PartnerCpl = '{header: 8'h00, data: 12'h000};

  function automatic ikr_training_set_t partner_set(bit ts2, bit from_detect);
    ikr_training_set_t s;
    s = '0;
    s.kind = ts2 ? TrainingTs2 : TrainingTs1;
    s.link_number = p_link;
    s.lane_count = 8'(ikr_width_lanes(choice.width));
    s.control.from_detect = from_detect;
    s.posted = PartnerP;
    s.non_posted = PartnerNp;
    s.completion = PartnerCpl;
    return s;
  endfunction

  // partner receive: what the DUT sent in this slot
  task automatic partner_receive();
    bit counted;
    if (pstate == PDetect) return;
    if (!tx_is_training) begin
      if (pstate != PL0) p_run = 0;
      return;
    end
    if (tx_capture.control.disable_link) begin
      pstate = PDetect;
      return;
    end
    case (pstate)
      PPolling: begin
        p_link = tx_capture.link_number;
        p_run++;
        if (p_run >= 8) begin
          pstate = PConfig;
          p_run = 0;
          p_ts2_seen = 0;
          p_sent_ts2 = 0;
          p_run_done = 0;
        end
      end
      PConfig, PRecConfig: begin
        counted = tx_capture.kind == TrainingTs2;
        // every fifth TS2 lost keeps the partner short of its run of 8
        if (counted && pstate == PConfig && partner_lose_ts2) begin
          p_config_ts2++;
          if (p_config_ts2 % 5 == 0) counted = 0;
        end
        if (counted) begin
          p_ts2_seen = 1;
          p_run++;
          if (p_run >= 8) p_run_done = 1;
        end else p_run = 0;
      end
      PL0: begin
        if (tx_capture.kind != TrainingTs1) return;
        pstate = PRecLock;
        p_run = 1;
        p_ts2_seen = 0;
        p_sent_ts2 = 0;
        p_run_done = 0;
      end
      PRecLock: begin
        p_run++;
        if (p_run >= 8) begin
          pstate = PRecConfig;
          p_run = 0;
          p_ts2_seen = 0;
          p_sent_ts2 = 0;
          p_run_done = 0;
        end
      end
      default: ;
    endcase
  endtask

  // A slot keeps the flit time of its start
  assign slot_length = (slot == 0) ? ((choice.width == WidthNone) ? 4 : ikr_flit_cycles(
      choice.width
  )) : slot_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot <= 0;
      slot_cycles <= 4;
      training_sent <= 0;
      training_started <= 0;
      slot_active <= 0;
      slot_training <= 0;
      slot_disable <= 0;
      flit_valid <= 0;
      flit_half <= 0;
      flit_good <= 0;
      flit_control <= '0;
      training_valid <= 0;
      training_set_rx <= '0;
    end else begin
      slot <= (slot + 1) % slot_length;
      slot_cycles <= slot_length;
      training_sent <= slot == 3 * slot_length / 4 && slot_active && slot_training;
      training_started <= 0;
      flit_valid <= 0;
      training_valid <= 0;

      // DUT transmit side
      if (slot == 0) begin
        tx_is_training = training_enable;
        tx_is_nop = transmit_enable && !training_enable;
        tx_capture = training_set_tx;
        slot_active   <= transmit_enable;
        slot_training <= training_enable;
        slot_disable  <= training_enable && training_set_tx.control.disable_link;
        if (training_enable) begin
          training_started <= 1;
          if (training_set_tx.control.disable_link) dut_disable_flits++;
          if ((link_state == LinkRecovery) && training_set_tx.control.from_detect)
            dut_ts_from_detect_bad++;
          if ((link_state inside {LinkPolling, LinkConfig}) && !training_set_tx.control.from_detect)
            dut_ts_from_detect_bad++;
        end
        if (transmit_enable && !training_enable) dut_nop_sent++;
        if (!pipe_elec_idle) partner_receive();

        // partner transmit toward the DUT
        if (pstate != PDetect && !partner_silent) begin
          // A stale TS2 stands for the tail of the partner's first config step
          automatic bit stale = partner_stale_ts2 > 0;
          automatic bit ts = pstate != PL0 || stale;
          automatic bit ts2 = pstate inside {PConfig, PRecConfig} || stale;
          automatic
          bit
          fd = (pstate inside {PPolling, PConfig}) || partner_send_from_detect || stale;
          if (stale) partner_stale_ts2--;
          flit_valid <= 1;
          flit_half <= 0;
          flit_good <= corrupt_count == 0;
          flit_control <= '0;
          flit_control.flit_type <= ts ? FlitTraining : FlitNop;
          if (ts && corrupt_count == 0) begin
            automatic ikr_training_set_t sent_set = partner_set(ts2, fd);
            if (ts2 && partner_wrong_link > 0) begin
              sent_set.link_number = ~p_link;
              partner_wrong_link--;
            end
            training_set_rx <= sent_set;
          end
          if (ts2 && !stale && p_ts2_seen) p_sent_ts2++;
          if (corrupt_count > 0) corrupt_count--;
          if (pstate inside {PConfig, PRecConfig} && p_run_done && p_sent_ts2 >= p_sent_target)
            pstate = PL0;
        end
      end
      if (slot == 1 && flit_valid) begin
        flit_valid <= 1;
        flit_half <= 1;
        training_valid <= flit_good && flit_control.flit_type == FlitTraining;
      end
    end
  end

  // partner leaves detect once the DUT transmits
  always @(posedge clk) begin
    if (rst_n && pstate == PDetect && !pipe_elec_idle && !partner_silent) begin
      pstate = PPolling;
      p_run  = 0;
    end
    if (partner_force_recovery && pstate == PL0) begin
      pstate = PRecLock;
      p_run = 0;
      partner_force_recovery = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Transmit pipeline from the packer to PIPE, pipe_depth cycles a beat
  // ---------------------------------------------------------------------------
  int pipe_depth = 7;
  logic beat_now, beat_first, beat_disable;
  logic [31:0] line_valid, line_first, line_disable;
  logic line_out, line_out_first, line_out_disable;
  bit disabling;
  logic elec_idle_before;
  int pipe_disable_flits;
  ikr_link_state_e state_seen;

  assign beat_now = (slot == 0) ? transmit_enable : slot_active;
  assign beat_first = (slot == 0);
  assign beat_disable = (slot == 0) ? training_enable && training_set_tx.control.disable_link
      : slot_disable;
  assign line_out = line_valid[pipe_depth-1];
  assign line_out_first = line_first[pipe_depth-1];
  assign line_out_disable = line_disable[pipe_depth-1];

  // Busy while a begun slot has beats to come or a beat has not yet reached the PIPE cycle
  always_comb begin
    logic [31:0] ahead;
    ahead = line_valid & ((32'd1 << (pipe_depth - 1)) - 1);
    transmit_idle = !((slot != 0) && slot_active) && (ahead == '0);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid   <= '0;
      line_first   <= '0;
      line_disable <= '0;
    end else begin
      line_valid   <= {line_valid[30:0], beat_now};
      line_first   <= {line_first[30:0], beat_now && beat_first};
      line_disable <= {line_disable[30:0], beat_now && beat_disable};
    end
  end

  // From the entry to disabled out of an active state: every disable flit leaves PIPE with the PHY
  // on, and electrical idle and power-off come only after the last one, with nothing after it
  always @(posedge clk) begin
    elec_idle_before <= pipe_elec_idle;
    if (!rst_n) begin
      disabling  <= 0;
      state_seen <= LinkDetect;
    end else begin
      state_seen <= link_state;
      if (link_state == LinkDisabled && state_seen inside {LinkPolling, LinkConfig, LinkL0,
                                                           LinkRecovery}) begin
        disabling <= 1;
        pipe_disable_flits <= 0;
      end else if (link_state != LinkDisabled) begin
        disabling <= 0;
      end
      if (disabling && line_out && line_out_first && line_out_disable) begin
        pipe_disable_flits <= pipe_disable_flits + 1;
      end
    end
  end

  // Every flit cycle leaves PIPE with the PHY on and out of reset, and power-off or PHY reset come
  // only after a cycle of electrical idle, on the way to disabled and to detect alike
  logic [1:0] power_before;
  logic reset_n_before;
  always @(posedge clk) begin
    power_before   <= pipe_power_down;
    reset_n_before <= pipe_phy_reset_n;
    if (rst_n) begin
      if (line_out && (pipe_elec_idle || pipe_power_down != PipePowerOn || !pipe_phy_reset_n)) begin
        $error("flit cycle on PIPE with electrical idle %0b, power down %0d, PHY reset_n %0b",
               pipe_elec_idle, pipe_power_down, pipe_phy_reset_n);
        errors++;
      end
      if (((pipe_power_down == PipePowerOff && power_before != PipePowerOff)
           || (!pipe_phy_reset_n && reset_n_before)) && !(pipe_elec_idle && elec_idle_before)) begin
        $error("power-off or PHY reset before a cycle of electrical idle");
        errors++;
      end
    end
  end

  // The register view shows detect or disabled only with nothing left on its way to PIPE and the
  // PHY off for a cycle, and disabled only after every disable flit has left
  int reported_disabled_cycles;
  always @(posedge clk) begin
    if (!rst_n) begin
      reported_disabled_cycles <= 0;
    end else if (reported_state inside {LinkDetect, LinkDisabled}
                 && !(link_state inside {LinkDetect, LinkDisabled})) begin
      $error("register view %s while the link is in %s", reported_state.name(), link_state.name());
      errors++;
    end else if (reported_state == LinkDisabled) begin
      reported_disabled_cycles <= reported_disabled_cycles + 1;
      if (link_state != LinkDisabled || !transmit_idle
          || (line_valid & ((32'd1 << pipe_depth) - 1)) != '0
          || pipe_power_down != PipePowerOff || power_before != PipePowerOff) begin
        $error("disabled in the register view with flits on their way or the PHY on");
        errors++;
      end
      if (disabling && pipe_disable_flits != dut_disable_flits) begin
        $error("disabled in the register view after %0d of %0d disable flits on PIPE",
               pipe_disable_flits, dut_disable_flits);
        errors++;
      end
    end
  end

  bit lane_loss_all;
  assign pipe_rx_valid = lane_loss_all ? 8'h00 : lane_loss ? 8'h7F : 8'hFF;
  assign pipe_rx_elec_idle = '0;

  // monitors
  always @(posedge clk) begin
    if (rst_n) begin
      if (partner_credit_valid) credit_valid_pulses++;
      if (report.events[ErrRecovery]) recovery_events++;
      if (report.events[ErrSurpriseDown]) surprise_events++;
      if (recovery_exit) recovery_exits++;
      if (report.events[ErrWidthChange]) width_change_events++;
    end
  end

  // TLPs go only in L0 and only once a good payload or NOP flit of the partner has arrived in L0
  // or recovery since the link left detect
  bit partner_seen;
  int tlp_enable_faults, tlp_early_cycles;
  always @(posedge clk) begin
    if (!rst_n || link_state == LinkDetect) begin
      partner_seen <= 0;
    end else if (link_state inside {LinkL0, LinkRecovery} && flit_valid && !flit_half && flit_good
                 && flit_control.flit_type != FlitTraining) begin
      partner_seen <= 1;
    end
    if (rst_n && tlp_enable && !partner_seen) tlp_early_cycles++;
    if (rst_n && tlp_enable != (link_state == LinkL0 && partner_seen)) begin
      tlp_enable_faults++;
      errors++;
      if (tlp_enable_faults <= 5) begin
        $error("tlp_enable %0b in %s with the partner seen %0b", tlp_enable, link_state.name(),
               partner_seen);
      end
    end
  end

  // TS2 sent since the first counted TS2 of each config step, checked at every L0 entry
  bit config_step;
  bit counted_ts2_seen;
  int ts2_sent_since;
  int l0_entries;
  ikr_link_state_e state_before;
  always @(negedge clk) begin
    if (rst_n && link_state == LinkL0 && state_before inside {LinkConfig, LinkRecovery}) begin
      l0_entries++;
      check(ts2_sent_since >= 16, $sformatf(
            "L0 entered %0d TS2 after the first counted TS2", ts2_sent_since));
    end
    config_step = rst_n && (link_state inside {LinkConfig, LinkRecovery})
        && training_set_tx.kind == TrainingTs2;
    if (!config_step) begin
      counted_ts2_seen = 0;
      ts2_sent_since   = 0;
    end else begin
      if (counted_ts2_seen && training_sent) ts2_sent_since++;
      if (training_valid && training_set_rx.kind == TrainingTs2
          && training_set_rx.lane_count == ikr_width_lanes(
              choice.width
          ) && training_set_rx.link_number == control.link_number &&
              !training_set_rx.control.disable_link && !training_set_rx.control.hot_reset) begin
        counted_ts2_seen = 1;
      end
    end
    state_before = link_state;
  end

  // quiet step holds PHY reset for at least 16 cycles
  int reset_low;
  always @(posedge clk) begin
    if (!pipe_phy_reset_n) reset_low++;
    else if (reset_low != 0) begin
      if (reset_low < 16 && rst_n && link_state == LinkDetect) begin
        $error("PHY reset only %0d cycles", reset_low);
        errors++;
      end
      reset_low = 0;
    end
  end

  // partner back from detect, in polling or (its TS1 lost) already in config
  task automatic partner_restart(partner_e step);
    pstate = step;
    p_run = 0;
    p_ts2_seen = 0;
    p_sent_ts2 = 0;
    p_run_done = 0;
  endtask

  task automatic wait_surprise(int limit);
    int n = 0;
    while (surprise_events == 0 && n < limit) begin
      @(negedge clk);
      n++;
    end
  endtask

  task automatic restart();
    rst_n = 0;
    pstate = PDetect;
    partner_silent = 0;
    partner_lose_ts2 = 0;
    p_config_ts2 = 0;
    partner_send_from_detect = 0;
    partner_stale_ts2 = 0;
    partner_force_recovery = 0;
    partner_wrong_link = 0;
    corrupt_count = 0;
    lane_loss = 0;
    lane_loss_all = 0;
    fail_lane_test = 0;
    next_width = WidthX8;
    lt1_seen = 0;
    lane_marked = 0;
    repair_due = 0;
    lane_tests = 0;
    long_lane_tests = 0;
    width_change_events = 0;
    contained = 0;
    control.disable_link = 0;
    credit_valid_pulses = 0;
    recovery_events = 0;
    surprise_events = 0;
    recovery_exits = 0;
    dut_disable_flits = 0;
    tlp_early_cycles = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
  endtask

  task automatic wait_partner_seen(int limit);
    int n = 0;
    while (!partner_seen && n < limit) begin
      @(negedge clk);
      n++;
    end
  endtask

  task automatic wait_state(ikr_link_state_e s, int limit, string what);
    int n = 0;
    while (link_state != s && n < limit) begin
      @(negedge clk);
      n++;
    end
    check(link_state == s, what);
  endtask

  task automatic wait_partner(partner_e step, int limit);
    int n = 0;
    while (pstate != step && n < limit) begin
      @(negedge clk);
      n++;
    end
  endtask

  task automatic train(string what);
    int n = 0;
    wait_state(LinkL0, 4000, what);
    while (pstate != PL0 && n < 500) begin
      @(negedge clk);
      n++;
    end
    repeat (40) @(negedge clk);
    check(link_up && link_trained && pstate == PL0, {what, ": both sides in L0"});
  endtask

  initial begin
    int cycles;
    int depths[];
    ikr_width_e widths[];
    control = '0;
    control.enable = 1;
    control.link_number = 8'h5A;
    control.recovery_run = 4;
    control.recovery_timeout = 16'd4000;
    advertised_posted = '{header: 8'd64, data: 12'd1856};
    advertised_non_posted = '{header: 8'd32, data: 12'd0};
    advertised_completion = '0;
    restart();

    // detect waits for enable
    control.enable = 0;
    repeat (100) @(negedge clk);
    check(
        link_state == LinkDetect && !pipe_phy_reset_n && pipe_elec_idle
          && pipe_power_down == PipePowerOff,
        "quiet without enable");
    check(!link_trained, "not trained before the first L0");
    control.enable = 1;

    // training from detect
    wait_state(LinkPolling, 200, "reach polling");
    check(pipe_power_down == PipePowerOn && pipe_phy_reset_n && !pipe_elec_idle,
          "PHY on in polling");
    check(lane_test_active && !transmit_enable, "polling starts with the lane test");
    check(!link_trained, "not trained in polling");
    while (lane_test_active) @(negedge clk);
    check(link_state == LinkPolling && transmit_enable && choice.width == WidthX8,
          "TS1 after the lane test");
    check(
        training_set_tx.kind == TrainingTs1 && training_set_tx.link_number == 8'h5A
          && training_set_tx.lane_count == 8 && training_set_tx.posted == advertised_posted,
        "TS1 content");
    wait_state(LinkConfig, 200, "reach config");
    check(training_set_tx.kind == TrainingTs2 && training_set_tx.control.from_detect,
          "TS2 content");
    check(!link_trained, "not trained in config");
    train("first training");
    check(credit_valid_pulses == 1, "one credit pulse");
    check(
        partner_posted == PartnerP && partner_non_posted == PartnerNp
          && partner_completion == PartnerCpl,
        "partner credits");
    check(transmit_enable && !training_enable, "L0 transmit");
    check(dut_ts_from_detect_bad == 0, "from_detect in sent sets");

    // short run of bad flits does not start recovery
    corrupt_count = 3;
    repeat (80) @(negedge clk);
    check(link_up && recovery_events == 0, "three bad flits");

    // recovery after four consecutive bad flits
    corrupt_count = 4;
    wait_state(LinkRecovery, 100, "recovery after bad run");
    repeat (2) @(negedge clk);
    check(link_trained, "trained through recovery");
    check(recovery_events == 1, "recovery event");
    wait_state(LinkL0, 2000, "back to L0");
    repeat (40) @(negedge clk);
    check(recovery_exits == 1 && credit_valid_pulses == 1 && pstate == PL0, "recovery exit");
    check(dut_ts_from_detect_bad == 0, "recovery TS without from_detect");

    // partner-initiated recovery
    partner_force_recovery = 1;
    wait_state(LinkRecovery, 100, "recovery from partner TS1");
    wait_state(LinkL0, 2000, "back to L0 after partner recovery");
    repeat (2) @(negedge clk);
    check(recovery_exits == 2 && recovery_events == 2, "second recovery");

    // recovery_run of zero turns the trigger off
    control.recovery_run = 0;
    corrupt_count = 10;
    repeat (80) @(negedge clk);
    check(link_up && recovery_events == 2, "recovery run zero");
    control.recovery_run = 4;
    repeat (20) @(negedge clk);

    // lane loss for three cycles is filtered, four on some lanes is a recovery
    @(negedge clk);
    lane_loss = 1;
    repeat (3) @(negedge clk);
    lane_loss = 0;
    repeat (10) @(negedge clk);
    check(link_up && surprise_events == 0 && recovery_events == 2, "short lane loss");
    lane_loss = 1;
    repeat (6) @(negedge clk);
    lane_loss = 0;
    check(surprise_events == 0 && link_state == LinkRecovery && recovery_events == 3,
          "some lanes lost, recovery");
    wait_state(LinkL0, 2000, "back to L0 after some lanes lost");

    // every active lane lost is surprise link down
    lane_loss_all = 1;
    repeat (6) @(negedge clk);
    lane_loss_all = 0;
    check(surprise_events == 1 && link_state == LinkDetect, "lane loss surprise down");
    check(link_trained, "trained kept after surprise down");

    // from_detect during recovery is surprise link down, then containment disables
    restart();
    train("training 2");
    corrupt_count = 4;
    wait_state(LinkRecovery, 100, "recovery 2");
    partner_send_from_detect = 1;
    cycles = 0;
    while (surprise_events == 0 && cycles < 200) begin
      @(negedge clk);
      cycles++;
    end
    check(surprise_events == 1, "from_detect in recovery");
    @(negedge clk);
    contained = 1;
    repeat (3) @(negedge clk);
    check(link_state == LinkDisabled, "contained from detect goes straight to disabled");
    cycles = 0;
    while (!pipe_elec_idle && cycles < 32) begin
      @(negedge clk);
      cycles++;
    end
    check(pipe_elec_idle && (line_valid & ((32'd1 << pipe_depth) - 1)) == '0,
          "idle once the flits on their way have left");
    check(dut_disable_flits == 0, "no disable flits from detect");

    // the tail of the partner's first config step during an early recovery is counted as usual
    restart();
    wait_partner(PL0, 4000);
    partner_stale_ts2 = 40;
    wait_state(LinkL0, 400, "L0 with the partner's TS2 still arriving");
    check(partner_stale_ts2 > 4, "early recovery within the TS2 tail");
    corrupt_count = 4;
    wait_state(LinkRecovery, 100, "early recovery");
    wait_state(LinkL0, 3000, "L0 after early recovery");
    repeat (200) @(negedge clk);
    check(partner_stale_ts2 == 0, "stale TS2 all sent");
    check(link_up && pstate == PL0 && surprise_events == 0 && recovery_events == 1,
          "late config TS2 in recovery");

    // partner stuck in its first config step: rule 1 recovery, then the handshake completes
    restart();
    partner_lose_ts2 = 1;
    wait_state(LinkL0, 4000, "L0 with the partner short of its run");
    check(pstate == PConfig, "partner stuck in config");
    wait_state(LinkRecovery, 1000, "recovery after the TS2 tail limit");
    repeat (2) @(negedge clk);
    check(recovery_events == 1 && surprise_events == 0 && pstate == PConfig, "tail limit recovery");
    partner_lose_ts2 = 0;
    wait_state(LinkL0, 3000, "L0 after the tail limit recovery");
    cycles = 0;
    while (pstate != PL0 && cycles < 3000) begin
      @(negedge clk);
      cycles++;
    end
    repeat (200) @(negedge clk);
    check(link_up && pstate == PL0 && surprise_events == 0 && recovery_exits >= 1,
          "first config from_detect TS2 counted in recovery");
    check(credit_valid_pulses == 1, "one credit pulse through the tail limit recovery");

    // partner stuck in config goes back to polling on our lane test: counted, no link down
    restart();
    partner_lose_ts2 = 1;
    wait_state(LinkL0, 4000, "L0 with the partner short of its run, polling again");
    wait_state(LinkRecovery, 1000, "recovery after the TS2 tail limit, polling again");
    partner_lose_ts2 = 0;
    partner_restart(PPolling);
    wait_state(LinkL0, 3000, "L0 after the partner polled again");
    cycles = 0;
    while (pstate != PL0 && cycles < 3000) begin
      @(negedge clk);
      cycles++;
    end
    repeat (200) @(negedge clk);
    check(link_up && pstate == PL0 && surprise_events == 0 && recovery_events == 1,
          "partner polling again after our tail limit recovery");

    // TLPs wait in L0 for the partner's first good payload or NOP flit. The partner stays seen
    // through a recovery and is unseen again after a return to detect.
    restart();
    p_sent_target = 40;
    wait_state(LinkL0, 4000, "L0 ahead of the partner");
    repeat (20) @(negedge clk);
    check(link_up && !tlp_enable && pstate == PConfig, "no TLPs while the partner is in config");
    wait_partner(PL0, 1000);
    corrupt_count = 3;
    while (corrupt_count > 0) @(negedge clk);
    repeat (2) @(negedge clk);
    check(link_up && !tlp_enable && recovery_events == 0, "no TLPs while the partner's NOPs fail");
    wait_partner_seen(100);
    check(partner_seen && tlp_enable, "TLPs once the partner's first NOP has arrived");
    corrupt_count = 4;
    wait_state(LinkRecovery, 100, "recovery with the partner seen");
    check(!tlp_enable, "no TLPs in recovery");
    wait_state(LinkL0, 3000, "L0 ahead of the partner after recovery");
    check(tlp_enable && pstate == PRecConfig, "TLPs at once on the return to L0");
    wait_partner(PL0, 1000);
    repeat (40) @(negedge clk);
    lane_loss_all = 1;
    wait_surprise(20);
    lane_loss_all = 0;
    check(surprise_events == 1 && !tlp_enable, "no TLPs after surprise link down");
    wait_state(LinkL0, 4000, "L0 ahead of the partner after detect");
    repeat (20) @(negedge clk);
    check(link_up && !tlp_enable && pstate == PRecConfig, "no TLPs in L0 after detect");
    wait_partner_seen(1000);
    check(tlp_enable, "TLPs once the partner's first NOP after detect has arrived");
    check(tlp_early_cycles == 0, $sformatf("TLPs enabled %0d cycles early", tlp_early_cycles));
    p_sent_target = 16;

    // RETRAIN takes the port out of L0 before any flit of the partner's L0 has arrived. The
    // partner enters L0 with every NOP failing and restarts from detect, and our recovery takes its
    // from_detect TS1 as a partner polling again. No TLP was enabled before its first NOP.
    restart();
    p_sent_target = 40;
    wait_state(LinkL0, 4000, "L0 ahead of the partner before RETRAIN");
    repeat (60) @(negedge clk);
    check(pstate == PConfig, "partner still in config at RETRAIN");
    control.retrain = 1;
    @(negedge clk);
    control.retrain = 0;
    @(negedge clk);
    check(link_state == LinkRecovery && recovery_events == 1, "recovery on RETRAIN");
    p_sent_target = 16;
    // the partner reaches L0 without a NOP getting through
    pstate = PL0;
    corrupt_count = 3;
    while (corrupt_count > 0) @(negedge clk);
    partner_restart(PPolling);
    wait_state(LinkL0, 3000, "L0 after the restarted partner trained back");
    wait_partner(PL0, 3000);
    wait_partner_seen(200);
    repeat (40) @(negedge clk);
    check(
        link_up && tlp_enable && surprise_events == 0 && recovery_events == 1
          && recovery_exits == 1,
        "restarted partner trained back in our recovery");
    check(tlp_early_cycles == 0, $sformatf(
          "TLPs enabled %0d cycles before the restarted partner's first NOP", tlp_early_cycles));

    // partner restart in L0 before its first NOP reached us: its TS1 in L0
    restart();
    p_sent_target = 40;
    wait_state(LinkL0, 4000, "L0 ahead of the partner");
    check(pstate == PConfig, "partner still in config");
    partner_restart(PPolling);
    wait_surprise(200);
    check(surprise_events == 1 && recovery_events == 0,
          "restart before the partner was seen in L0");
    p_sent_target = 16;

    // partner in L0 whose payload and NOP flits all fail, then restarts: no recovery
    restart();
    control.recovery_run = 0;
    wait_partner(PL0, 4000);
    corrupt_count = 12;
    wait_state(LinkL0, 400, "L0 with the partner's flits failing");
    while (corrupt_count > 0) @(negedge clk);
    check(link_up && recovery_events == 0, "failed partner flits with RECOVERY_RUN 0");
    check(!tlp_enable, "no TLPs while every partner flit fails");
    partner_restart(PPolling);
    wait_surprise(200);
    check(surprise_events == 1 && recovery_events == 0 && recovery_exits == 0,
          "restart after failed flits in L0");
    control.recovery_run = 4;

    // the same in a recovery we started on those failed flits
    restart();
    wait_partner(PL0, 4000);
    corrupt_count = 6;
    wait_state(LinkRecovery, 200, "run recovery on the partner's failed flits");
    partner_restart(PPolling);
    wait_surprise(400);
    check(surprise_events == 1 && recovery_events == 1 && recovery_exits == 0,
          "restart in our recovery after failed flits");

    // partner restart after L0: its polling TS1
    restart();
    train("training before restart TS1");
    partner_restart(PPolling);
    wait_surprise(200);
    check(surprise_events == 1 && recovery_events == 0, "restart TS1 in L0");

    // partner restart after L0 whose TS1 were lost: its config TS2, in L0 and in recovery
    restart();
    train("training before restart TS2");
    partner_restart(PConfig);
    wait_surprise(200);
    check(surprise_events == 1 && recovery_events == 0, "restart TS2 in L0");

    restart();
    train("training before restart TS2 in recovery");
    corrupt_count = 4;
    wait_state(LinkRecovery, 100, "recovery before restart TS2");
    partner_restart(PConfig);
    wait_surprise(200);
    check(surprise_events == 1, "restart TS2 in recovery");

    // recovery timeout
    restart();
    control.recovery_timeout = 16'd600;
    train("training 3");
    corrupt_count = 4;
    wait_state(LinkRecovery, 100, "recovery 3");
    partner_silent = 1;
    cycles = 0;
    while (surprise_events == 0 && cycles < 800) begin
      @(negedge clk);
      cycles++;
    end
    check(surprise_events == 1 && cycles > 500, $sformatf("recovery timeout after %0d", cycles));
    control.recovery_timeout = 16'd4000;

    // from_detect training flit in L0
    restart();
    train("training 4");
    partner_send_from_detect = 1;
    partner_force_recovery = 1;
    cycles = 0;
    while (surprise_events == 0 && cycles < 100) begin
      @(negedge clk);
      cycles++;
    end
    check(surprise_events == 1 && recovery_events == 0, "from_detect in L0");

    // containment from L0 sends sixteen disable flits, then idle and power off, whatever the
    // depth of the transmit pipeline
    depths = '{2, 7, 13};
    foreach (depths[index]) begin
      pipe_depth = depths[index];
      restart();
      train($sformatf("training 5, pipeline of %0d", pipe_depth));
      contained = 1;
      wait_state(LinkDisabled, 10, "contained to disabled");
      check(
          transmit_enable && training_enable && training_set_tx.control.disable_link
            && !training_set_tx.control.from_detect,
          "disable flits");
      repeat (100) @(negedge clk);
      check(dut_disable_flits == 16, $sformatf("disable flits %0d", dut_disable_flits));
      check(pipe_disable_flits == 16, $sformatf(
            "disable flits on PIPE %0d, pipeline of %0d", pipe_disable_flits, pipe_depth));
      check(pipe_elec_idle && pipe_power_down == PipePowerOff && !transmit_enable, "disabled idle");
      check(link_trained && !link_up, "trained after disable");
    end
    pipe_depth = 7;

    // software disable and re-enable trains again. The register view keeps L0 until the last
    // disable flit has left and the PHY is off.
    restart();
    train("training 6");
    control.disable_link = 1;
    wait_state(LinkDisabled, 10, "software disable");
    check(reported_state == LinkL0, "register view still L0 while disable flits are sent");
    cycles = 0;
    while (reported_state != LinkDisabled && cycles < 200) begin
      @(negedge clk);
      cycles++;
    end
    check(reported_state == LinkDisabled && pipe_disable_flits == 16 && cycles > 64, $sformatf(
          "register view disabled after %0d cycles, %0d disable flits on PIPE",
          cycles,
          pipe_disable_flits
          ));
    repeat (100) @(negedge clk);
    check(reported_disabled_cycles >= 100, "register view stays disabled");
    check(dut_disable_flits == 16 && pipe_disable_flits == 16, $sformatf(
          "software disable flits %0d, on PIPE %0d", dut_disable_flits, pipe_disable_flits));
    check(pipe_elec_idle && pipe_power_down == PipePowerOff, "software disabled idle");
    control.disable_link = 0;
    @(negedge clk);
    @(negedge clk);
    check(link_state == LinkDetect, "disable cleared to detect");
    train("retrain after disable");

    // the same at x4 and x2, where a flit slot lasts 8 and 16 cycles
    widths = '{WidthX4, WidthX2};
    foreach (widths[index]) begin
      restart();
      next_width = widths[index];
      train($sformatf("training at %s", next_width.name()));
      check(choice.width == next_width, "trained at the narrow width");
      if (index == 0) contained = 1;
      else control.disable_link = 1;
      wait_state(LinkDisabled, 10, "disable at a narrow width");
      repeat (400) @(negedge clk);
      check(dut_disable_flits == 16 && pipe_disable_flits == 16, $sformatf(
            "disable flits at %s %0d, on PIPE %0d",
            next_width.name(),
            dut_disable_flits,
            pipe_disable_flits
            ));
      check(pipe_elec_idle && pipe_power_down == PipePowerOff && !transmit_enable,
            "disabled idle at a narrow width");
    end
    control.disable_link = 0;

    // containment just after L0 gave way to a lane test: no disable flits, but the flit on its
    // way still leaves before electrical idle
    pipe_depth = 13;
    restart();
    train("training before a lane test and containment");
    lane_marked = 1;
    @(negedge clk);
    lane_marked = 0;
    contained   = 1;
    wait_state(LinkDisabled, 10, "contained in a lane test");
    repeat (40) @(negedge clk);
    check(dut_disable_flits == 0 && pipe_disable_flits == 0, "no disable flits from a lane test");
    check(pipe_elec_idle && pipe_power_down == PipePowerOff, "disabled idle after a lane test");
    pipe_depth = 7;

    // surprise link down with flits on their way: they leave PIPE first, then the quiet step holds
    // PHY reset for its 16 cycles
    pipe_depth = 13;
    restart();
    train("training before a surprise link down");
    lane_loss_all = 1;
    wait_surprise(20);
    lane_loss_all = 0;
    check(surprise_events == 1 && link_state == LinkDetect,
          "surprise down with flits on their way");
    check(pipe_phy_reset_n && pipe_power_down == PipePowerOn && reported_state == LinkL0,
          "PHY reset and power-off wait for the flits on their way");
    cycles = 0;
    while (pipe_phy_reset_n && cycles < 40) begin
      @(negedge clk);
      cycles++;
    end
    check(
        !pipe_phy_reset_n && pipe_elec_idle && pipe_power_down == PipePowerOff
            && (line_valid & ((32'd1 << pipe_depth) - 1)) == '0,
        "quiet once the transmitter is idle");
    cycles = 0;
    while (!pipe_phy_reset_n && cycles < 100) begin
      @(negedge clk);
      cycles++;
    end
    check(cycles >= 16, $sformatf("PHY reset %0d cycles after a surprise link down", cycles));
    train("retrain after a surprise link down");
    pipe_depth = 7;

    // partner finishing config and recovery late: its TS2 tail in L0 is ignored
    restart();
    p_sent_target = 40;
    train("late partner config");
    check(recovery_events == 0 && surprise_events == 0, "late config tail ignored");
    corrupt_count = 4;
    wait_state(LinkRecovery, 100, "recovery with late partner");
    wait_state(LinkL0, 3000, "L0 before the late partner");
    check(pstate == PRecConfig, "partner still in recovery config");
    repeat (200) @(negedge clk);
    check(link_up && pstate == PL0 && recovery_events == 1 && surprise_events == 0,
          "late recovery tail ignored");
    p_sent_target = 16;

    // TS2 with another link number do not count, so the sent TS2 count starts at the first match
    restart();
    p_sent_target = 40;
    partner_wrong_link = 20;
    train("TS2 with a wrong link number first");
    check(partner_wrong_link == 0, "wrong link TS2 all sent");
    p_sent_target = 16;

    // lock step without its run of 8 goes back to the lane test, the recovery timer runs on
    restart();
    control.recovery_timeout = 16'd8000;
    train("training before a silent partner");
    corrupt_count = 4;
    wait_state(LinkRecovery, 100, "recovery with a silent partner");
    partner_silent = 1;
    cycles = 0;
    while (lane_tests < 3 && cycles < 3000) begin
      @(negedge clk);
      cycles++;
    end
    check(lane_tests == 3 && link_state == LinkRecovery && lane_test_active && cycles > 2048,
          $sformatf("lane test again %0d cycles into the recovery", cycles));
    wait_surprise(6000);
    check(surprise_events == 1 && lane_tests == 5, $sformatf(
          "recovery timeout over the lane tests, %0d lane tests", lane_tests));
    control.recovery_timeout = 16'd4000;

    // polling without its run of 8 goes back to the lane test, detect after 16,384 cycles
    restart();
    partner_silent = 1;
    wait_state(LinkPolling, 200, "polling with a silent partner");
    cycles = 0;
    while (link_state != LinkDetect && cycles < 20000) begin
      @(negedge clk);
      cycles++;
    end
    check(link_state == LinkDetect && lane_tests == 8 && cycles > 16384 && cycles < 16500,
          $sformatf("polling timeout after %0d cycles and %0d lane tests", cycles, lane_tests));

    // a lane test from detect that does not end, or fails, goes back to detect
    restart();
    lane_test_cycles = 20000;
    wait_state(LinkPolling, 200, "lane test from detect");
    cycles = 0;
    while (link_state != LinkDetect && cycles < 20000) begin
      @(negedge clk);
      cycles++;
    end
    check(link_state == LinkDetect && cycles > 16300 && cycles < 16400, $sformatf(
          "lane test timeout after %0d cycles", cycles));
    lane_test_cycles = 48;
    restart();
    fail_lane_test = 1;
    wait_state(LinkPolling, 200, "lane test from detect that fails");
    wait_state(LinkDetect, 100, "failed lane test from detect");
    check(surprise_events == 0, "failed lane test from detect is no link down");
    fail_lane_test = 0;
    train("training after a failed lane test");
    fail_lane_test = 1;
    corrupt_count  = 4;
    wait_surprise(300);
    check(surprise_events == 1 && recovery_events == 1, "failed lane test in recovery");
    fail_lane_test = 0;

    // LT1 from the partner: from L0 a recovery, from config back to the lane test
    restart();
    train("training before LT1");
    lt1_seen = 1;
    @(negedge clk);
    lt1_seen = 0;
    @(negedge clk);
    check(link_state == LinkRecovery && lane_test_active && recovery_events == 1, "LT1 in L0");
    wait_state(LinkL0, 2000, "L0 after LT1");
    restart();
    wait_state(LinkConfig, 400, "config before LT1");
    lt1_seen = 1;
    @(negedge clk);
    lt1_seen = 0;
    @(negedge clk);
    check(link_state == LinkPolling && lane_test_active && lane_tests == 2, "LT1 in config");
    train("training after LT1 in config");

    // a marked lane, a due repair and RETRAIN each start one recovery from L0
    restart();
    train("training before lane triggers");
    lane_marked = 1;
    @(negedge clk);
    lane_marked = 0;
    @(negedge clk);
    check(link_state == LinkRecovery && recovery_events == 1, "lane marked bad");
    wait_state(LinkL0, 2000, "L0 after a marked lane");
    repeat (40) @(negedge clk);
    repair_due = 1;
    @(negedge clk);
    repair_due = 0;
    @(negedge clk);
    check(link_state == LinkRecovery && recovery_events == 2, "repair due");
    wait_state(LinkL0, 2000, "L0 after a repair");
    repeat (40) @(negedge clk);
    check(width_change_events == 0 && old_width == WidthNone, "no width change at one width");

    // RETRAIN to x4 changes the width
    next_width = WidthX4;
    control.retrain = 1;
    @(negedge clk);
    control.retrain = 0;
    @(negedge clk);
    check(link_state == LinkRecovery && recovery_events == 3, "retrain");
    wait_state(LinkL0, 2000, "L0 at x4");
    repeat (2) @(negedge clk);
    check(width_change_events == 1 && old_width == WidthX8 && training_set_tx.lane_count == 4,
          "width change to x4");
    wait_state(LinkL0, 2000, "L0 at x4");
    repeat (100) @(negedge clk);
    check(link_up && width_change_events == 1, "L0 at x4 holds");

    // run recoveries: every second one in a window has a long lane test
    restart();
    control.run_recovery_limit = 2;
    control.run_recovery_window_us = 16'd1000;
    train("training before run recoveries");
    for (int n = 1; n <= 3; n++) begin
      corrupt_count = 4;
      wait_state(LinkRecovery, 100, "run recovery");
      wait_state(LinkL0, 2000, "L0 after a run recovery");
      repeat (40) @(negedge clk);
      check(long_lane_tests == n / 2, $sformatf("run recovery %0d, %0d long", n, long_lane_tests));
    end
    lt1_seen = 1;
    @(negedge clk);
    lt1_seen = 0;
    wait_state(LinkL0, 2000, "L0 after an LT1 recovery");
    repeat (40) @(negedge clk);
    corrupt_count = 4;
    wait_state(LinkRecovery, 100, "run recovery after LT1");
    @(negedge clk);
    check(long_lane_tests == 2, "only run recoveries count toward a long lane test");
    wait_state(LinkL0, 2000, "L0 after the long lane test");

    // a short window clears the count between run recoveries
    restart();
    control.run_recovery_window_us = 16'd5;
    train("training before a short window");
    for (int n = 1; n <= 3; n++) begin
      corrupt_count = 4;
      wait_state(LinkRecovery, 100, "run recovery, short window");
      wait_state(LinkL0, 2000, "L0 after a run recovery, short window");
      repeat (100) @(negedge clk);
    end
    check(long_lane_tests == 0, "window clears the run recovery count");

    // a long lane test gives the recovery 4,096 more cycles
    restart();
    control.run_recovery_limit = 1;
    control.run_recovery_window_us = 16'd1000;
    control.recovery_timeout = 16'd600;
    train("training before a long recovery");
    corrupt_count = 4;
    wait_state(LinkRecovery, 100, "long recovery");
    partner_silent = 1;
    cycles = 0;
    while (surprise_events == 0 && cycles < 6000) begin
      @(negedge clk);
      cycles++;
    end
    check(
        long_lane_tests == lane_tests - 1 && surprise_events == 1 && cycles > 4600 && cycles < 4800,
        $sformatf("long recovery timeout after %0d cycles", cycles));
    control.recovery_timeout = 16'd4000;
    control.run_recovery_limit = 0;

    // reset in L0
    rst_n = 0;
    @(negedge clk);
    check(!link_up && !link_trained && link_state == LinkDetect && !pipe_phy_reset_n, "reset");
    rst_n = 1;
    repeat (3) @(negedge clk);
    check(!link_trained && link_state == LinkDetect, "not trained after reset");
    check(l0_entries >= 10, $sformatf("TS2 count checked at %0d L0 entries", l0_entries));

    $display("%0d passed, %0d failed", (checks > errors) ? checks - errors : 0, errors);
    if (errors != 0) $error("%s failed", "ikr_link_tb");
    $finish;
  end
endmodule
