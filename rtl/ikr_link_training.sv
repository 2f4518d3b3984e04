// Link state machine of one port. It brings the PHY out of reset, runs the lane test that picks
// the width, trains the link with TS1 and TS2 training flits and takes the partner's initial
// credits in config. In L0 the packer sends NOP flits at once and TLPs only after the partner's
// first good payload or NOP flit. Recovery starts with its own lane test and keeps the replay and
// sequence state, so a partner that restarts from detect after it may have left its first config
// step, a lane test that finds no usable group or a recovery that overruns is surprise link down.
module ikr_link_training
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input ikr_port_control_t control,
    input logic contained,
    input logic tick_us,
    input ikr_credit_t advertised_posted,
    input ikr_credit_t advertised_non_posted,
    input ikr_credit_t advertised_completion,
    output logic partner_credit_valid,
    output ikr_credit_t partner_posted,
    output ikr_credit_t partner_non_posted,
    output ikr_credit_t partner_completion,
    output logic transmit_enable,
    output logic training_enable,
    output ikr_training_set_t training_set_tx,
    input logic training_sent,
    input logic training_started,
    input logic transmit_idle,
    input logic training_valid,
    input ikr_training_set_t training_set_rx,
    input logic flit_valid,
    input logic flit_half,
    input logic flit_good,
    input ikr_link_control_t flit_control,
    output logic lane_test_start,
    output logic lane_test_active,
    output logic long_request,
    input logic lane_test_done,
    input logic lane_test_failed,
    input logic long_test,
    input ikr_lane_choice_t choice,
    input logic lt1_seen,
    input logic lanes_some_lost,
    input logic lanes_all_lost,
    input logic lane_marked,
    input logic repair_due,
    output logic pipe_elec_idle,
    output logic [1:0] pipe_power_down,
    output logic pipe_phy_reset_n,
    input logic pipe_phy_status,
    output ikr_link_state_e link_state,
    output ikr_link_state_e reported_state,
    output logic link_up,
    output logic tlp_enable,
    output logic link_trained,
    output logic recovery_exit,
    output ikr_width_e old_width,
    output ikr_error_report_t report
);

  localparam int unsigned TimerWidth = 17;
  localparam int unsigned QuietCycles = 16;
  localparam int unsigned TrainingTimeout = 16384;
  localparam int unsigned LockCycles = 2048;
  localparam int unsigned LongTestExtra = 4096;
  localparam int unsigned RunTarget = 8;  // consecutive training flits received
  localparam int unsigned SentTarget = 16;  // TS2 sent after the first one received
  localparam int unsigned DisableFlits = 16;
  localparam int unsigned RunWidth = $clog2(RunTarget + 1);
  localparam int unsigned SentWidth = $clog2(SentTarget + 1);
  localparam int unsigned LockWidth = $clog2(LockCycles);
  localparam int unsigned BadRunWidth = 8;
  localparam int unsigned CycleLimitWidth = 11;
  localparam int unsigned RunRecoveryWidth = 4;

  typedef enum logic [3:0] {
    StateQuiet,
    StatePhyReady,
    StatePowerUp,
    StatePollingLaneTest,
    StatePolling,
    StateConfig,
    StateL0,
    StateRecoveryLaneTest,
    StateRecoveryLock,
    StateRecoveryConfig,
    StateDisableSend,
    StateDisabled
  } state_e;

  state_e state_q;
  state_e state_next;

  logic   link_active;
  logic   in_recovery;
  logic   lane_testing;
  logic   lock_step;

  assign in_recovery = state_q inside {StateRecoveryLaneTest, StateRecoveryLock,
                                       StateRecoveryConfig};
  assign link_active = in_recovery || (state_q == StateL0);
  assign lane_testing = state_q inside {StatePollingLaneTest, StateRecoveryLaneTest};
  assign lock_step = state_q inside {StatePolling, StateRecoveryLock};

  // Limits that scale with the flit time at the width in use
  logic [CycleLimitWidth-1:0] tail_limit;
  logic [CycleLimitWidth-1:0] disable_limit;

  assign tail_limit = CycleLimitWidth'(16 * ikr_flit_cycles(choice.width) + 448);
  assign disable_limit = CycleLimitWidth'(64 * ikr_flit_cycles(choice.width));

  // ---------------------------------------------------------------------------
  // Received flits
  // ---------------------------------------------------------------------------
  logic flit_start;
  logic flit_bad;
  logic flit_other;
  logic rx_ts1;
  logic rx_ts2;
  logic rx_shape_ok;
  logic rx_link_ok;
  logic rx_restarted;
  logic rx_partner_lost;
  logic rx_partner_gone;
  logic rx_counted;
  logic run_break;
  logic partner_up_q;
  logic partner_left_q;
  logic partner_flit_lost_q;

  assign flit_start = flit_valid && !flit_half;
  assign flit_bad = flit_start && !flit_good;
  assign flit_other = flit_start && flit_good && (flit_control.flit_type != FlitTraining);

  assign rx_ts1 = (training_set_rx.kind == TrainingTs1);
  assign rx_ts2 = (training_set_rx.kind == TrainingTs2);
  assign rx_shape_ok = (training_set_rx.lane_count == 8'(ikr_width_lanes(choice.width)));
  assign rx_link_ok = (training_set_rx.link_number == control.link_number);

  // Partner seen in L0 since detect
  //
  // The partner's flits arrive in the order sent, so its first payload or NOP flit follows the
  // last training flit of its first config step. After that flit TLPs may go, and every
  // from_detect means a restart. Before it, from_detect TS2 can be the tail of that config step
  // (which can overlap an early recovery) and are counted like any other training flit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partner_up_q <= 1'b0;
    end else if (state_q == StateQuiet) begin
      partner_up_q <= 1'b0;
    end else if (link_active && flit_other) begin
      partner_up_q <= 1'b1;
    end
  end

  // Partner past its first config step
  //
  // The tail of that step is TS2, so once we are in L0 a TS1 or a lane test of the partner means
  // it has left the step on its own. A failed flit in L0 with no TS2 after it may be a lost payload
  // or NOP flit, and then a TS1 with from_detect is a restart too, even in a recovery that we
  // started. No TLP has gone to such a partner, because TLPs wait until it is seen, but it may have
  // reached L0 and restarted on its own, so we report a surprise link down rather than train it
  // back in our recovery.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partner_left_q <= 1'b0;
      partner_flit_lost_q <= 1'b0;
    end else if (state_q == StateQuiet) begin
      partner_left_q <= 1'b0;
      partner_flit_lost_q <= 1'b0;
    end else if (state_q == StateL0) begin
      if (lt1_seen || (training_valid && rx_ts1)) begin
        partner_left_q <= 1'b1;
      end
      if (flit_bad) begin
        partner_flit_lost_q <= 1'b1;
      end else if (training_valid && rx_ts2) begin
        partner_flit_lost_q <= 1'b0;
      end
    end
  end

  assign rx_restarted = training_set_rx.control.from_detect && (partner_up_q || partner_left_q
      || (rx_ts1 && partner_flit_lost_q));
  assign rx_partner_lost = rx_restarted || training_set_rx.control.disable_link
      || training_set_rx.control.hot_reset;

  always_comb begin
    rx_counted = 1'b0;
    unique case (state_q)
      StatePolling:
      rx_counted = (rx_ts1 || rx_ts2) && rx_shape_ok && !training_set_rx.control.disable_link
          && !training_set_rx.control.hot_reset;
      StateConfig:
      rx_counted = rx_ts2 && rx_shape_ok && rx_link_ok && !training_set_rx.control.disable_link
          && !training_set_rx.control.hot_reset;
      StateRecoveryLock:
      rx_counted = (rx_ts1 || rx_ts2) && rx_shape_ok && rx_link_ok && !rx_partner_lost;
      StateRecoveryConfig: rx_counted = rx_ts2 && rx_shape_ok && rx_link_ok && !rx_partner_lost;
      default: rx_counted = 1'b0;
    endcase
    rx_counted = rx_counted && training_valid;
  end

  // A later bad or non-training flit in the same cycle ends the run
  assign run_break = flit_bad || flit_other || (training_valid && !rx_counted);

  // ---------------------------------------------------------------------------
  // Run, sent and state counters
  // ---------------------------------------------------------------------------
  logic [RunWidth-1:0] run_q;
  logic run_done_q;
  logic run_completes;
  logic ts2_seen_q;
  logic [SentWidth-1:0] sent_q;
  logic sent_done;
  logic [TimerWidth-1:0] timer_q;
  logic [LockWidth-1:0] lock_timer_q;
  logic lock_expired;
  logic [BadRunWidth-1:0] bad_run_q;
  logic bad_run_reached;
  logic state_change;
  logic timer_keep;
  logic polling_seen_q;
  logic [CycleLimitWidth-1:0] l0_cycles_q;
  logic partner_in_l0_q;
  logic tail_exceeded;
  logic partner_skipped;
  logic quiet_waiting;

  assign run_completes = rx_counted && !run_break && (run_q == RunWidth'(RunTarget - 1));
  assign sent_done = (state_q == StateDisableSend) ? (sent_q == SentWidth'(DisableFlits))
      : (sent_q == SentWidth'(SentTarget));
  assign bad_run_reached = flit_bad && (control.recovery_run != '0)
      && ({1'b0, bad_run_q} + 1'b1 >= {1'b0, control.recovery_run});

  assign state_change = (state_next != state_q);

  // The recovery timer spans every step of a recovery, lane tests included. The polling timer
  // runs on through a return to the lane test, which itself is timed from its own start.
  assign timer_keep = (in_recovery && (state_next inside {StateRecoveryLaneTest, StateRecoveryLock,
                                                          StateRecoveryConfig}))
      || (state_q == StatePolling && state_next == StatePollingLaneTest)
      || (state_q == StatePollingLaneTest && state_next == StatePolling && polling_seen_q);

  // Last cycle of the lock step's 2,048 without a run of 8
  assign lock_expired = lock_step && (lock_timer_q == '1) && !run_completes;

  // A partner still sending TS2 this long after our L0 entry never finished its config step
  assign tail_exceeded = (state_q == StateL0) && !partner_in_l0_q && training_valid && rx_ts2
      && (l0_cycles_q > tail_limit);

  // Payload or NOP before our run of TS2 means the partner left without us
  assign partner_skipped = (state_q == StateRecoveryConfig) && flit_other && !run_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
      run_done_q <= 1'b0;
      ts2_seen_q <= 1'b0;
      sent_q <= '0;
      timer_q <= '0;
      lock_timer_q <= '0;
      bad_run_q <= '0;
      l0_cycles_q <= '0;
      partner_in_l0_q <= 1'b0;
    end else if (state_change) begin
      run_q <= '0;
      run_done_q <= 1'b0;
      ts2_seen_q <= 1'b0;
      sent_q <= '0;
      lock_timer_q <= '0;
      bad_run_q <= '0;
      l0_cycles_q <= '0;
      partner_in_l0_q <= 1'b0;
      if (!timer_keep) begin
        timer_q <= '0;
      end else if (timer_q != '1) begin
        timer_q <= timer_q + 1'b1;
      end
    end else begin
      if (quiet_waiting) begin
        timer_q <= '0;
      end else if (timer_q != '1) begin
        timer_q <= timer_q + 1'b1;
      end
      if (lock_timer_q != '1) begin
        lock_timer_q <= lock_timer_q + 1'b1;
      end

      if (run_break) begin
        run_q <= '0;
      end else if (rx_counted && !run_done_q) begin
        run_q <= run_q + 1'b1;
      end
      if (run_completes) begin
        run_done_q <= 1'b1;
      end

      if (rx_counted && rx_ts2) begin
        ts2_seen_q <= 1'b1;
      end

      // TS2 sent after the first TS2 received, or disable flits sent
      if (training_sent && !sent_done && (ts2_seen_q || state_q == StateDisableSend)) begin
        sent_q <= sent_q + 1'b1;
      end

      if (flit_start && flit_good) begin
        bad_run_q <= '0;
      end else if (flit_bad && bad_run_q != '1) begin
        bad_run_q <= bad_run_q + 1'b1;
      end

      // TS2 tail in L0, until the partner's first payload or NOP flit
      if (flit_other) begin
        partner_in_l0_q <= 1'b1;
      end
      if (l0_cycles_q != '1) begin
        l0_cycles_q <= l0_cycles_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      polling_seen_q <= 1'b0;
    end else if (state_q == StatePolling) begin
      polling_seen_q <= 1'b1;
    end else if (state_q != StatePollingLaneTest) begin
      polling_seen_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Long lane test
  // ---------------------------------------------------------------------------
  logic [RunRecoveryWidth-1:0] run_recoveries_q;
  logic [RunRecoveryWidth-1:0] run_recoveries_next;
  logic [15:0] window_us_q;
  logic window_end;
  logic recovery_entry;
  logic run_recovery;
  logic long_due;
  logic long_recovery_q;
  logic width_change;

  assign window_end = tick_us && (window_us_q >= control.run_recovery_window_us - 16'd1);
  assign recovery_entry = (state_q == StateL0) && (state_next == StateRecoveryLaneTest);
  assign run_recovery = recovery_entry && bad_run_reached;
  assign run_recoveries_next = (window_end || width_change) ? RunRecoveryWidth'(1)
      : run_recoveries_q + 1'b1;
  assign long_due = run_recovery && (control.run_recovery_limit != '0)
      && (run_recoveries_next >= control.run_recovery_limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_us_q <= '0;
      run_recoveries_q <= '0;
      long_recovery_q <= 1'b0;
    end else begin
      if (window_end) begin
        window_us_q <= '0;
      end else if (tick_us) begin
        window_us_q <= window_us_q + 1'b1;
      end

      if (long_due) begin
        run_recoveries_q <= '0;
      end else if (run_recovery && run_recoveries_q != '1) begin
        run_recoveries_q <= run_recoveries_next;
      end else if (window_end || width_change) begin
        run_recoveries_q <= '0;
      end

      // Every lane test of that recovery is long, returns from the lock step included
      if (recovery_entry) begin
        long_recovery_q <= long_due;
      end else if (!in_recovery) begin
        long_recovery_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  logic go_disable;
  logic surprise_down;
  logic enter_recovery;
  logic [TimerWidth-1:0] recovery_limit_q;
  logic recovery_overrun;
  logic transmitting;
  logic rx_acts;
  logic training_lanes_changed;
  logic training_timeout;
  logic draining_q;

  assign go_disable = contained || control.disable_link;
  assign transmitting = state_q inside {StatePolling, StateConfig, StateL0, StateRecoveryLock,
                                        StateRecoveryConfig};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recovery_limit_q <= '0;
    end else begin
      recovery_limit_q <= TimerWidth'(control.recovery_timeout)
          + ((long_recovery_q || long_test) ? TimerWidth'(LongTestExtra) : '0);
    end
  end

  assign recovery_overrun = in_recovery && (timer_q >= recovery_limit_q);
  assign training_timeout = timer_q >= TimerWidth'(TrainingTimeout - 1);

  // In L0 only a TS1 acts, because a TS2 is the tail of the partner's own config or recovery
  assign rx_acts = training_valid && (rx_ts1 || state_q != StateL0);

  // A TS1 with from_detect in L0 can only follow the partner's first config step. A TS2 with
  // from_detect after the partner left that step is a restart whose TS1 were lost.
  assign rx_partner_gone = (rx_acts && (rx_partner_lost || (state_q == StateL0
      && training_set_rx.control.from_detect))) || (training_valid && rx_restarted);

  assign surprise_down = !go_disable && link_active
      && (lanes_all_lost || rx_partner_gone || recovery_overrun
          || (state_q == StateRecoveryLaneTest && lane_test_failed));

  // Lanes lost or a partner lane test, outside our own lane test
  assign training_lanes_changed = lanes_some_lost || lanes_all_lost || lt1_seen;

  assign enter_recovery = !go_disable && !surprise_down && (state_q == StateL0)
      && (rx_acts || bad_run_reached || tail_exceeded || lanes_some_lost || lt1_seen
          || lane_marked || repair_due || control.retrain);

  always_comb begin
    state_next = state_q;
    if (go_disable && !(state_q inside {StateDisableSend, StateDisabled})) begin
      state_next = transmitting ? StateDisableSend : StateDisabled;
    end else if (surprise_down) begin
      state_next = StateQuiet;
    end else begin
      unique case (state_q)
        StateQuiet: begin
          if (control.enable && timer_q >= TimerWidth'(QuietCycles - 1)) begin
            state_next = StatePhyReady;
          end
        end
        StatePhyReady: begin
          if (!pipe_phy_status) begin
            state_next = StatePowerUp;
          end else if (training_timeout) begin
            state_next = StateQuiet;
          end
        end
        StatePowerUp: begin
          if (pipe_phy_status) begin
            state_next = StatePollingLaneTest;
          end else if (training_timeout) begin
            state_next = StateQuiet;
          end
        end
        StatePollingLaneTest: begin
          if (lane_test_failed || training_timeout) begin
            state_next = StateQuiet;
          end else if (lane_test_done) begin
            state_next = StatePolling;
          end
        end
        StatePolling: begin
          if (training_timeout) begin
            state_next = StateQuiet;
          end else if (training_lanes_changed || lock_expired) begin
            state_next = StatePollingLaneTest;
          end else if (run_completes) begin
            state_next = StateConfig;
          end
        end
        StateConfig: begin
          if (training_timeout) begin
            state_next = StateQuiet;
          end else if (training_lanes_changed) begin
            state_next = StatePollingLaneTest;
          end else if (run_done_q && sent_done) begin
            state_next = StateL0;
          end
        end
        StateL0: begin
          if (enter_recovery) begin
            state_next = StateRecoveryLaneTest;
          end
        end
        StateRecoveryLaneTest: begin
          if (lane_test_done) begin
            state_next = StateRecoveryLock;
          end
        end
        StateRecoveryLock: begin
          if (lanes_some_lost || lt1_seen || lock_expired) begin
            state_next = StateRecoveryLaneTest;
          end else if (run_completes) begin
            state_next = StateRecoveryConfig;
          end
        end
        StateRecoveryConfig: begin
          if (lanes_some_lost || lt1_seen) begin
            state_next = StateRecoveryLaneTest;
          end else if (partner_skipped) begin
            state_next = StateRecoveryLock;
          end else if (run_done_q && sent_done) begin
            state_next = StateL0;
          end
        end
        StateDisableSend: begin
          if (sent_done || timer_q >= TimerWidth'(disable_limit - 1'b1)) begin
            state_next = StateDisabled;
          end
        end
        StateDisabled: begin
          if (!go_disable && !draining_q) begin
            state_next = StateQuiet;
          end
        end
        default: state_next = StateQuiet;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StateQuiet;
    end else begin
      state_q <= state_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane test handshake
  // ---------------------------------------------------------------------------
  logic lane_test_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_test_start_q <= 1'b0;
    end else begin
      lane_test_start_q <= state_change
          && (state_next inside {StatePollingLaneTest, StateRecoveryLaneTest});
    end
  end

  assign lane_test_start = lane_test_start_q;
  assign lane_test_active = lane_testing;
  assign long_request = long_recovery_q && (state_q == StateRecoveryLaneTest);

  // ---------------------------------------------------------------------------
  // Partner credits, trained flag, width and events
  // ---------------------------------------------------------------------------
  logic credits_taken_q;
  logic credit_valid_q;
  logic trained_q;
  logic recovery_exit_q;
  ikr_width_e l0_width_q;
  ikr_width_e old_width_q;
  logic [ErrorCount-1:0] events_q;

  // Entry to L0 at another width than the previous L0 since the port reset
  assign width_change = (state_q != StateL0) && (state_next == StateL0)
      && (l0_width_q != WidthNone) && (l0_width_q != choice.width);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_taken_q <= 1'b0;
      credit_valid_q <= 1'b0;
      partner_posted <= '0;
      partner_non_posted <= '0;
      partner_completion <= '0;
      trained_q <= 1'b0;
      recovery_exit_q <= 1'b0;
      l0_width_q <= WidthNone;
      old_width_q <= WidthNone;
      events_q <= '0;
    end else begin
      credit_valid_q <= 1'b0;
      if (state_q == StateConfig && run_completes && !credits_taken_q) begin
        credits_taken_q <= 1'b1;
        credit_valid_q <= 1'b1;
        partner_posted <= training_set_rx.posted;
        partner_non_posted <= training_set_rx.non_posted;
        partner_completion <= training_set_rx.completion;
      end
      if (state_q == StateQuiet) begin
        credits_taken_q <= 1'b0;
      end

      if (state_next == StateL0) begin
        trained_q <= 1'b1;
      end
      recovery_exit_q <= (state_q == StateRecoveryConfig) && (state_next == StateL0);

      if ((state_q != StateL0) && (state_next == StateL0)) begin
        l0_width_q <= choice.width;
      end
      if (width_change) begin
        old_width_q <= l0_width_q;
      end

      events_q <= '0;
      events_q[ErrSurpriseDown] <= surprise_down;
      events_q[ErrRecovery] <= recovery_entry;
      events_q[ErrWidthChange] <= width_change;
    end
  end

  assign partner_credit_valid = credit_valid_q;
  assign link_trained = trained_q;
  assign recovery_exit = recovery_exit_q;
  assign old_width = old_width_q;

  assign report = '{events: events_q, header_valid: 1'b0, header: '0};

  // ---------------------------------------------------------------------------
  // Outputs to the packer and the PHY
  // ---------------------------------------------------------------------------
  // The packer fills every slot while transmit_enable is high, with training flits while
  // training_enable is high too. In a lane test the lane unit sends its blocks instead.
  //
  // The packer finishes every flit it has begun, so we lower transmit_enable once the last disable
  // flit has begun. A start reported in the first cycle of the step belongs to the state before.
  logic disable_slot_q;
  logic [SentWidth-1:0] disable_begun_q;
  logic disable_begun_all;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disable_slot_q  <= 1'b0;
      disable_begun_q <= '0;
    end else begin
      disable_slot_q <= (state_q == StateDisableSend);
      if (state_q != StateDisableSend) begin
        disable_begun_q <= '0;
      end else if (training_started && disable_slot_q && !disable_begun_all) begin
        disable_begun_q <= disable_begun_q + 1'b1;
      end
    end
  end

  assign disable_begun_all = (disable_begun_q == SentWidth'(DisableFlits));
  assign transmit_enable   = transmitting || (state_q == StateDisableSend && !disable_begun_all);
  assign training_enable   = transmit_enable && (state_q != StateL0);

  always_comb begin
    training_set_tx = '0;
    training_set_tx.kind = (state_q inside {StateConfig, StateRecoveryConfig}) ? TrainingTs2
        : TrainingTs1;
    training_set_tx.link_number = control.link_number;
    training_set_tx.lane_count = 8'(ikr_width_lanes(choice.width));
    training_set_tx.control.from_detect = state_q inside {StatePolling, StateConfig};
    training_set_tx.control.disable_link = (state_q == StateDisableSend);
    training_set_tx.posted = advertised_posted;
    training_set_tx.non_posted = advertised_non_posted;
    training_set_tx.completion = advertised_completion;
  end

  // PHY controls
  //
  // Flits and lane blocks still in the packer and the lane unit at the entry to detect quiet or
  // disabled must reach PIPE before electrical idle, so it waits for transmit_idle, and power-off
  // and PHY reset follow one cycle later. The quiet step's 16 cycles start with the PHY reset.
  // Lane steering registers data and controls in one stage, which keeps this order at the pins.
  logic transmitter_on;
  logic elec_idle_q;
  logic phy_idle;

  assign transmitter_on = transmitting || lane_testing || (state_q == StateDisableSend);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elec_idle_q <= 1'b1;
    end else begin
      elec_idle_q <= pipe_elec_idle;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining_q <= 1'b0;
    end else if (state_change) begin
      draining_q <= (state_next inside {StateQuiet, StateDisabled})
          && (transmitter_on || draining_q);
    end else if (transmit_idle) begin
      draining_q <= 1'b0;
    end
  end

  assign phy_idle = !draining_q && elec_idle_q;
  assign quiet_waiting = (state_q == StateQuiet) && !phy_idle;

  assign pipe_phy_reset_n = !((state_q == StateQuiet) && phy_idle);
  assign pipe_power_down = ((state_q == StatePhyReady)
      || ((state_q inside {StateQuiet, StateDisabled}) && phy_idle)) ? PipePowerOff : PipePowerOn;
  assign pipe_elec_idle = !(transmitter_on || draining_q);

  always_comb begin
    unique case (state_q)
      StatePollingLaneTest, StatePolling: link_state = LinkPolling;
      StateConfig: link_state = LinkConfig;
      StateL0: link_state = LinkL0;
      StateRecoveryLaneTest, StateRecoveryLock, StateRecoveryConfig: link_state = LinkRecovery;
      StateDisableSend, StateDisabled: link_state = LinkDisabled;
      default: link_state = LinkDetect;
    endcase
  end

  // Reported state
  //
  // Software and the lane steering see detect or disabled only once power_down has been off for a
  // cycle, which is when it is off at the pins. A mode command therefore cannot reset the core
  // while disable flits are on their way. Until then we keep reporting the state the link left.
  logic power_off_q;
  logic report_hold;
  ikr_link_state_e reported_state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_off_q <= 1'b1;
      reported_state_q <= LinkDetect;
    end else begin
      power_off_q <= (pipe_power_down == PipePowerOff);
      reported_state_q <= reported_state;
    end
  end

  assign report_hold = (state_q == StateDisableSend)
      || ((state_q inside {StateQuiet, StateDisabled}) && !power_off_q);
  assign reported_state = report_hold ? reported_state_q : link_state;

  assign link_up = (state_q == StateL0);

  // TLPs wait in L0 until the partner has been seen there. A partner that restarts from detect
  // before that has then taken none, so training it back in our recovery delivers nothing twice.
  assign tlp_enable = link_up && partner_up_q;

  // Only a few control fields and the flit type matter here
  logic unused_inputs;
  assign unused_inputs = ^{control, flit_control, choice.group, Cfg.fec_enable};

`ifndef SYNTHESIS
  // Legal transitions
  a_from_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == StateQuiet |=> state_q inside {StateQuiet, StatePhyReady, StateDisabled});
  a_from_phy_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == StatePhyReady |=> state_q inside {StatePhyReady, StatePowerUp, StateQuiet,
      StateDisabled});
  a_from_power_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == StatePowerUp |=> state_q inside {StatePowerUp, StatePollingLaneTest, StateQuiet,
      StateDisabled});
  a_from_polling_lane_test :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == StatePollingLaneTest |=> state_q inside {StatePollingLaneTest, StatePolling,
      StateQuiet, StateDisabled});
  a_from_polling :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == StatePolling |=> state_q inside {StatePolling, StatePollingLaneTest, StateConfig,
      StateQuiet, StateDisableSend});
  a_from_config :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == StateConfig |=> state_q inside {StateConfig, StatePollingLaneTest, StateL0,
      StateQuiet, StateDisableSend});
  a_from_l0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == StateL0 |=> state_q inside {StateL0, StateRecoveryLaneTest, StateQuiet,
      StateDisableSend});
  a_from_recovery_lane_test :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == StateRecoveryLaneTest |=> state_q inside {StateRecoveryLaneTest,
      StateRecoveryLock, StateQuiet, StateDisabled});
  a_from_recovery_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == StateRecoveryLock |=> state_q inside {StateRecoveryLock, StateRecoveryLaneTest,
      StateRecoveryConfig, StateQuiet, StateDisableSend});
  a_from_recovery_config :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == StateRecoveryConfig |=> state_q inside {StateRecoveryConfig, StateL0,
      StateRecoveryLock, StateRecoveryLaneTest, StateQuiet, StateDisableSend});
  a_from_disable_send :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == StateDisableSend |=> state_q inside {StateDisableSend, StateDisabled});
  a_from_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == StateDisabled |=> state_q inside {StateDisabled, StateQuiet});

  // Outputs
  a_training_transmits :
  assert property (@(posedge clk) disable iff (!rst_n) training_enable |-> transmit_enable);
  a_trained_sticks :
  assert property (@(posedge clk) disable iff (!rst_n) link_trained |=> link_trained);
  a_up_is_trained :
  assert property (@(posedge clk) disable iff (!rst_n) link_up |-> link_trained);
  a_exit_into_l0 :
  assert property (@(posedge clk) disable iff (!rst_n) recovery_exit |-> link_up);
  a_credit_in_config :
  assert property (@(posedge clk) disable iff (!rst_n) partner_credit_valid |-> $past(
      state_q == StateConfig
  ));
  a_contained_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      contained |-> ##[0:2] (state_q inside {StateDisableSend, StateDisabled}));
  a_idle_when_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      !transmit_enable && !lane_test_active && state_q != StateDisableSend && !draining_q
      |-> pipe_elec_idle);

  // Lane test
  a_no_flits_in_lane_test :
  assert property (@(posedge clk) disable iff (!rst_n) lane_test_active |-> !transmit_enable);
  a_lane_test_start_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_test_start |-> lane_test_active && !$past(
      lane_test_active
  ));
  a_lane_test_starts :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(lane_test_active) |-> lane_test_start);
  a_long_in_recovery :
  assert property (@(posedge clk) disable iff (!rst_n)
      long_request |-> state_q == StateRecoveryLaneTest);
  a_trained_at_a_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      transmit_enable |-> choice.width != WidthNone);
  a_lock_step_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_expired && !go_disable && !surprise_down && !training_timeout
      |=> state_q inside {StatePollingLaneTest, StateRecoveryLaneTest});

  // Handshake convergence
  a_tail_reenters_recovery :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_exceeded |=> state_q inside {StateRecoveryLaneTest, StateQuiet, StateDisableSend});
  a_skipped_config_retries :
  assert property (@(posedge clk) disable iff (!rst_n)
      partner_skipped && !go_disable && !surprise_down && !lanes_some_lost && !lt1_seen
      |=> state_q == StateRecoveryLock);
  a_l0_needs_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == StateRecoveryConfig && state_next == StateL0 |-> run_done_q && sent_done);

  // from_detect is a restart only once the partner has been seen in L0
  a_partner_up_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == StateQuiet |=> !partner_up_q);
  a_partner_up_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      partner_up_q && state_q != StateQuiet |=> partner_up_q);
  a_partner_up_from_link :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      partner_up_q
  ) |-> $past(
      link_active && flit_other
  ));
  a_early_from_detect_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      !partner_up_q && !partner_left_q && training_valid && link_active
      && (rx_ts2 || (rx_ts1 && in_recovery && !partner_flit_lost_q))
      && training_set_rx.control.from_detect && !training_set_rx.control.disable_link
      && !training_set_rx.control.hot_reset
      |-> !surprise_down || lanes_all_lost || recovery_overrun || lane_test_failed);
  a_restart_ts1_in_l0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == StateL0 && training_valid && rx_ts1 && training_set_rx.control.from_detect
      && !go_disable |-> surprise_down);
  a_restart_ts1_after_lost_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_recovery && (partner_flit_lost_q || partner_left_q) && training_valid && rx_ts1
      && training_set_rx.control.from_detect && !go_disable |-> surprise_down);
  a_partner_left_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == StateQuiet |=> !partner_left_q && !partner_flit_lost_q);
  a_partner_left_from_l0 :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      partner_left_q
  ) || $rose(
      partner_flit_lost_q
  ) |-> $past(
      state_q == StateL0
  ));

  // Disable flits, then electrical idle, then power-off and PHY reset
  int disable_flits_begun;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disable_flits_begun <= 0;
    end else if (!(state_q inside {StateDisableSend, StateDisabled})) begin
      disable_flits_begun <= 0;
    end else if (training_started && disable_slot_q) begin
      disable_flits_begun <= disable_flits_begun + 1;
    end
  end

  int reset_low_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_low_cycles <= 0;
    end else if (pipe_phy_reset_n) begin
      reset_low_cycles <= 0;
    end else begin
      reset_low_cycles <= reset_low_cycles + 1;
    end
  end

  a_disable_flits_at_most :
  assert property (@(posedge clk) disable iff (!rst_n) disable_flits_begun <= DisableFlits);
  a_phy_on_while_sending :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == StateDisableSend |-> !pipe_elec_idle && pipe_power_down == PipePowerOn);
  a_idle_after_last_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q inside {StateQuiet, StateDisabled} && $rose(
      pipe_elec_idle
  ) |-> $past(
      transmit_idle
  ));
  a_off_after_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q inside {StateQuiet, StateDisabled}
      && (pipe_power_down == PipePowerOff || !pipe_phy_reset_n)
      |-> pipe_elec_idle && $past(
      pipe_elec_idle
  ));
  a_quiet_reset_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == StateQuiet && state_next == StatePhyReady
      |-> !pipe_phy_reset_n && reset_low_cycles >= QuietCycles - 1);

  // Detect and disabled reported once the PHY is off
  a_reported_when_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      reported_state inside {LinkDetect, LinkDisabled}
      && !(reported_state_q inside {LinkDetect, LinkDisabled})
      |-> !draining_q && pipe_power_down == PipePowerOff && $past(
      pipe_power_down == PipePowerOff
  ));
  a_reported_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      reported_state == LinkDisabled
      |-> state_q == StateDisabled && !draining_q && pipe_power_down == PipePowerOff && $past(
      pipe_power_down == PipePowerOff
  ));
  a_reported_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(state_q inside {StateQuiet, StateDisableSend, StateDisabled}) |-> reported_state == link_state);
  // Two flit times at x2 cover a flit begun in the last cycle of the step and the stages after it
  a_drain_ends :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(draining_q) |-> ##[1:32] !draining_q);

  // TLPs only in L0 and only to a partner seen there
  a_tlp_needs_partner :
  assert property (@(posedge clk) disable iff (!rst_n) tlp_enable |-> link_up && partner_up_q);
  a_tlp_after_partner_flit :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      tlp_enable
  ) |-> $past(
      (link_active && flit_other) || (partner_up_q && state_q != StateL0)
  ));

  // Width change
  a_width_change_in_l0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      report.events[ErrWidthChange] |-> link_up && old_width != WidthNone);
`endif

endmodule
