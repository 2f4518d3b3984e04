// Two replay engines back to back through a lossy channel model
module ikr_replay_tb
  import ikr_pkg::*;
#(
    parameter bit Lite = 1'b0
);

  localparam ikr_cfg_t Cfg = Lite ? IkrLiteCfg : IkrDefaultCfg;
  localparam int unsigned Sides = 2;
  localparam int unsigned FlitDwords = FlitTlpBytes / 4;
  localparam int unsigned ChannelLimit = 4096;

  typedef logic [FlitWidth-1:0] flit_data_t;

  typedef struct {
    ikr_link_control_t control;
    flit_data_t        data;
    longint            due_slot;
    bit                corrupt;
  } channel_entry_t;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Engines
  // ---------------------------------------------------------------------------
  ikr_port_control_t                      control              [Sides];
  logic                                   link_up              [Sides];
  ikr_width_e                             width                [Sides];
  logic                                   recovery_exit        [Sides];
  logic                                   replay_write_valid   [Sides];
  logic              [      SeqWidth-1:0] replay_write_sequence[Sides];
  logic              [               1:0] replay_write_index   [Sides];
  logic              [     BeatWidth-1:0] replay_write_data    [Sides];
  logic                                   resend_valid         [Sides];
  logic                                   resend_ready         [Sides];
  logic              [      SeqWidth-1:0] resend_sequence      [Sides];
  logic              [               1:0] resend_index         [Sides];
  logic              [     BeatWidth-1:0] resend_data          [Sides];
  logic              [      SeqWidth-1:0] next_sequence        [Sides];
  logic                                   window_full          [Sides];
  logic                                   new_flit_sent        [Sides];
  logic              [      SeqWidth-1:0] control_ack          [Sides];
  ikr_nak_kind_e                          control_nak_kind     [Sides];
  logic              [NakOffsetWidth-1:0] control_nak_offset   [Sides];
  logic                                   nak_sent             [Sides];
  logic                                   flit_valid           [Sides];
  logic                                   flit_half            [Sides];
  logic              [     WideWidth-1:0] flit_data            [Sides];
  ikr_link_control_t                      flit_control         [Sides];
  logic                                   flit_good            [Sides];
  logic                                   hold_available       [Sides];
  logic                                   hold_read_enable     [Sides];
  logic                                   hold_read_half       [Sides];
  logic              [     WideWidth-1:0] hold_read_data       [Sides];
  logic                                   hold_release         [Sides];
  logic              [      SeqWidth-1:0] acked_sequence       [Sides];
  logic              [      SeqWidth-1:0] expected_sequence    [Sides];
  ikr_error_report_t                      report               [Sides];

  // Resend source and the pick checks, read from inside the transmit half
  logic                                   resend_start_probe   [Sides];
  logic                                   request_resend_probe [Sides];
  logic              [      SeqWidth-1:0] candidate_probe      [Sides];
  logic                                   pick_usable_probe    [Sides];
  logic                                   pick_requested_probe [Sides];
  logic                                   clear_pending_probe  [Sides];

  for (genvar side = 0; side < Sides; side++) begin : g_side
    ikr_replay_engine #(
        .Cfg(Cfg)
    ) u_dut (
        .clk                  (clk),
        .rst_n                (rst_n),
        .control              (control[side]),
        .width                (width[side]),
        .link_up              (link_up[side]),
        .recovery_exit        (recovery_exit[side]),
        .replay_write_valid   (replay_write_valid[side]),
        .replay_write_sequence(replay_write_sequence[side]),
        .replay_write_index   (replay_write_index[side]),
        .replay_write_data    (replay_write_data[side]),
        .resend_valid         (resend_valid[side]),
        .resend_ready         (resend_ready[side]),
        .resend_sequence      (resend_sequence[side]),
        .resend_index         (resend_index[side]),
        .resend_data          (resend_data[side]),
        .next_sequence        (next_sequence[side]),
        .window_full          (window_full[side]),
        .new_flit_sent        (new_flit_sent[side]),
        .control_ack          (control_ack[side]),
        .control_nak_kind     (control_nak_kind[side]),
        .control_nak_offset   (control_nak_offset[side]),
        .nak_sent             (nak_sent[side]),
        .flit_valid           (flit_valid[side]),
        .flit_half            (flit_half[side]),
        .flit_data            (flit_data[side]),
        .flit_control         (flit_control[side]),
        .flit_good            (flit_good[side]),
        .hold_available       (hold_available[side]),
        .hold_read_enable     (hold_read_enable[side]),
        .hold_read_half       (hold_read_half[side]),
        .hold_read_data       (hold_read_data[side]),
        .hold_release         (hold_release[side]),
        .acked_sequence       (acked_sequence[side]),
        .expected_sequence    (expected_sequence[side]),
        .report               (report[side])
    );

    assign resend_start_probe[side] = u_dut.u_transmit.resend_start;
    assign request_resend_probe[side] = u_dut.u_transmit.resend_from_request;
    assign candidate_probe[side] = u_dut.u_transmit.candidate;
    assign clear_pending_probe[side] = u_dut.u_transmit.clear_valid;
    assign pick_requested_probe[side] = u_dut.u_transmit.requested[u_dut.u_transmit.pick[$clog2(
        Cfg.replay_depth
    )-1:0]];
    // A pick in the window that the reader could take in this cycle
    assign pick_usable_probe[side] = u_dut.u_transmit.pick_valid &&
        (!u_dut.u_transmit.flit_active || u_dut.u_transmit.flit_done) &&
        ((u_dut.u_transmit.pick - u_dut.u_transmit.oldest) < u_dut.u_transmit.unacked);
  end

  // ---------------------------------------------------------------------------
  // Test knobs and counters
  // ---------------------------------------------------------------------------
  int unsigned                      passed;
  int unsigned                      failed;
  int unsigned                      test_errors;
  string                            test_name;

  longint                           cycle;
  longint                           slot;
  int                               phase;

  // traffic
  int                               tx_budget            [Sides];
  int                               tx_load_permille     [Sides];
  int                               tx_new_count         [Sides];
  int                               rx_count             [Sides];

  // channel from side d to side 1 - d
  channel_entry_t                   channel              [Sides]                            [  $];
  int                               channel_delay        [Sides];
  int                               corrupt_permille     [Sides];
  int                               drop_permille        [Sides];
  int                               burst_permille       [Sides];
  int                               burst_left           [Sides];
  bit                               blackout             [Sides];
  bit                               stale_control        [Sides];
  bit                               recovery_on_write    [Sides];
  bit                               target_valid         [Sides];
  logic              [        31:0] loss_pattern         [Sides]                            [256];
  int                               copies_sent          [Sides]                            [256];
  logic              [SeqWidth-1:0] target_sequence      [Sides];
  int                               target_times         [Sides];

  // unpacker
  int                               unpack_stall_permille[Sides];
  bit                               unpack_hold          [Sides];

  // observations
  int                               selective_naks       [Sides]                            [256];
  int                               go_back_naks         [Sides];
  int                               repeat_naks          [Sides];
  int                               lose_naks            [Sides];
  logic                             lose_nak_named       [Sides];
  logic              [SeqWidth-1:0] lose_nak_sequence    [Sides];
  int                               resends              [Sides]                            [256];
  int                               resend_total         [Sides];
  int                               replay_events        [Sides];
  int                               stall_events         [Sides];
  int                               max_ack_step         [Sides];
  int                               ack_steps_of_depth   [Sides];
  logic              [SeqWidth-1:0] last_acked           [Sides];

  // packer model state
  int                               packer_mode          [Sides];  // 0 NOP, 1 new, 2 resend
  flit_data_t                       packer_data          [Sides];
  ikr_link_control_t                packer_control       [Sides];
  int                               packer_new_number    [Sides];

  // unpacker model state
  int                               unpack_state         [Sides];
  flit_data_t                       unpack_data          [Sides];

  localparam int PackerNop = 0;
  localparam int PackerNew = 1;
  localparam int PackerResend = 2;

  // ---------------------------------------------------------------------------
  // Reference content of payload flit n from side s
  // ---------------------------------------------------------------------------
  function automatic flit_data_t flit_content(int side, int number);
    flit_data_t content;
    logic [31:0] word;
    content = '0;
    for (int w = 0; w < int'(FlitDwords); w++) begin
      word = (32'(number) * 32'h9E37_79B1) ^ (32'(w) * 32'h85EB_CA6B) ^ (32'(side) << 31) ^ 32'(w);
      content[32*w+:32] = word;
    end
    content[31:0]  = 32'(number);
    content[63:32] = 32'(side);
    return content;
  endfunction

  function automatic bit tlp_region_equal(flit_data_t left, flit_data_t right);
    return left[FlitTlpWidth-1:0] == right[FlitTlpWidth-1:0];
  endfunction

  task automatic fail(string message);
    test_errors++;
    if (test_errors <= 10) begin
      $display("ERROR [%s] cycle %0d: %s", test_name, cycle, message);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Packer model: one flit slot every four cycles
  // ---------------------------------------------------------------------------
  task automatic packer_step(int side);
    replay_write_valid[side] = 1'b0;
    replay_write_index[side] = '0;
    new_flit_sent[side] = 1'b0;
    nak_sent[side] = 1'b0;
    resend_ready[side] = 1'b0;

    if (phase == 0) begin
      packer_control[side] = '0;
      packer_control[side].ack = control_ack[side];
      packer_control[side].nak_kind = control_nak_kind[side];
      packer_control[side].nak_offset = control_nak_offset[side];
      // Side 1 reports the NAK a cycle after sampling it, as a registered packer does
      if (control_nak_kind[side] != NakNone) begin
        nak_sent[side] = (side == 0);
        if (control_nak_kind[side] == NakSelective) begin
          selective_naks[side][8'(control_ack[side]+1+control_nak_offset[side])]++;
        end else if (control_nak_kind[side] == NakRepeat) begin
          repeat_naks[side]++;
        end else begin
          go_back_naks[side]++;
        end
      end

      if (resend_valid[side]) begin
        packer_mode[side] = PackerResend;
        packer_control[side].flit_type = FlitPayload;
        packer_control[side].sequence_number = resend_sequence[side];
        resends[side][resend_sequence[side]]++;
        resend_total[side]++;
      end else if (tx_budget[side] > 0 && !window_full[side] && ($urandom_range(
              999
          ) < tx_load_permille[side])) begin
        packer_mode[side] = PackerNew;
        packer_new_number[side] = tx_new_count[side];
        packer_data[side] = flit_content(side, tx_new_count[side]);
        packer_control[side].flit_type = FlitPayload;
        packer_control[side].sequence_number = next_sequence[side];
        tx_new_count[side]++;
        tx_budget[side]--;
        new_flit_sent[side] = 1'b1;
        if (next_sequence[side] != 8'(packer_new_number[side])) begin
          fail($sformatf(
               "side %0d new flit %0d got sequence %0d",
               side,
               packer_new_number[side],
               next_sequence[side]
               ));
        end
      end else begin
        packer_mode[side] = PackerNop;
        packer_data[side] = '0;
        packer_control[side].flit_type = FlitNop;
        packer_control[side].sequence_number = next_sequence[side];
      end
    end

    // Recovery exit while beat 1 of a new flit is written, when A may be that flit
    if (recovery_on_write[side]) begin
      recovery_exit[side] = (packer_mode[side] == PackerNew) && (phase == 1);
    end

    if (phase == 1 && side == 1 && packer_control[side].nak_kind != NakNone) begin
      nak_sent[side] = 1'b1;
    end

    if (packer_mode[side] == PackerNew) begin
      replay_write_valid[side] = 1'b1;
      replay_write_sequence[side] = packer_control[side].sequence_number;
      replay_write_index[side] = 2'(phase);
      replay_write_data[side] = packer_data[side][BeatWidth*phase+:BeatWidth];
    end

    if (packer_mode[side] == PackerResend) begin
      resend_ready[side] = 1'b1;
      if (!resend_valid[side] || resend_index[side] != 2'(phase) ||
          resend_sequence[side] != packer_control[side].sequence_number) begin
        fail($sformatf("side %0d resend beat %0d missing or out of order", side, phase));
      end
      packer_data[side][BeatWidth*phase+:BeatWidth] = resend_data[side];
    end

    if (phase == 3) begin
      channel_push(side);
    end
  endtask

  task automatic channel_push(int side);
    channel_entry_t entry;
    entry.control = packer_control[side];
    entry.data = packer_data[side];
    entry.due_slot = slot + longint'(channel_delay[side]);
    entry.corrupt = 1'b0;

    if (blackout[side]) begin
      entry.corrupt = 1'b1;
    end
    // A partner repeating an old ack and NAKing beyond what was sent
    if (stale_control[side]) begin
      entry.control.ack = acked_sequence[1-side] - 8'd2;
      entry.control.nak_kind = (slot % 2 == 0) ? NakSelective : NakGoBackN;
      entry.control.nak_offset = 5'd31;
    end
    if (entry.control.flit_type == FlitPayload) begin
      if (loss_pattern[side][entry.control.sequence_number][copies_sent[side][entry.control.sequence_number]%32]) begin
        entry.corrupt = 1'b1;
      end
      copies_sent[side][entry.control.sequence_number]++;
    end
    if (target_valid[side] && entry.control.flit_type == FlitPayload &&
        entry.control.sequence_number == target_sequence[side] && target_times[side] > 0) begin
      entry.corrupt = 1'b1;
      target_times[side]--;
    end
    if (lose_naks[side] > 0 && entry.control.nak_kind == NakSelective && (!lose_nak_named[side]
        || (8'(entry.control.ack + 1'b1 + 8'(entry.control.nak_offset)) == lose_nak_sequence[side])
        )) begin
      entry.corrupt = 1'b1;
      lose_naks[side]--;
    end
    if (burst_left[side] > 0) begin
      entry.corrupt = 1'b1;
      burst_left[side]--;
    end else if ($urandom_range(999) < burst_permille[side]) begin
      entry.corrupt = 1'b1;
      burst_left[side] = int'($urandom_range(3, 1));
    end else if ($urandom_range(999) < corrupt_permille[side]) begin
      entry.corrupt = 1'b1;
    end
    if ($urandom_range(999) < drop_permille[side]) begin
      return;
    end
    if (channel[side].size() >= ChannelLimit) begin
      fail("channel overflow");
      return;
    end
    channel[side].push_back(entry);
  endtask

  // Side r receives from side 1 - r
  logic [WideWidth-1:0] deliver_second_half[Sides];
  logic flit_valid_last[Sides];

  task automatic channel_deliver(int receiver);
    int sender;
    channel_entry_t entry;
    sender = 1 - receiver;
    flit_valid[receiver] = 1'b0;
    flit_half[receiver] = 1'b0;

    if (phase == 0 && channel[sender].size() > 0 && channel[sender][0].due_slot <= slot) begin
      entry = channel[sender].pop_front();
      flit_valid[receiver] = 1'b1;
      flit_half[receiver] = 1'b0;
      flit_data[receiver] = entry.data[WideWidth-1:0];
      deliver_second_half[receiver] = entry.data[FlitWidth-1:WideWidth];
      if (entry.corrupt) begin
        flit_good[receiver] = 1'b0;
        flit_control[receiver] = ikr_link_control_t'(48'({$urandom, $urandom}));
        flit_data[receiver] = ~flit_data[receiver];
        deliver_second_half[receiver] = ~deliver_second_half[receiver];
      end else begin
        flit_good[receiver] = 1'b1;
        flit_control[receiver] = entry.control;
      end
    end else if (phase == 1 && flit_valid_last[receiver]) begin
      flit_valid[receiver] = 1'b1;
      flit_half[receiver]  = 1'b1;
      flit_data[receiver]  = deliver_second_half[receiver];
    end
    flit_valid_last[receiver] = flit_valid[receiver] && !flit_half[receiver];
  endtask

  // ---------------------------------------------------------------------------
  // Unpacker model: reads flit U in two halves, checks it and releases it
  // ---------------------------------------------------------------------------
  task automatic unpacker_step(int side);
    int sender;
    flit_data_t expected_content;
    sender = 1 - side;
    hold_read_enable[side] = 1'b0;
    hold_read_half[side] = 1'b0;
    hold_release[side] = 1'b0;

    case (unpack_state[side])
      0: begin
        if (hold_available[side] && !unpack_hold[side] && ($urandom_range(
                999
            ) >= unpack_stall_permille[side])) begin
          hold_read_enable[side] = 1'b1;
          hold_read_half[side] = 1'b0;
          unpack_state[side] = 1;
        end
      end
      1: begin
        unpack_data[side][WideWidth-1:0] = hold_read_data[side];
        hold_read_enable[side] = 1'b1;
        hold_read_half[side] = 1'b1;
        unpack_state[side] = 2;
      end
      default: begin
        unpack_data[side][FlitWidth-1:WideWidth] = hold_read_data[side];
        expected_content = flit_content(sender, rx_count[side]);
        if (rx_count[side] >= tx_new_count[sender]) begin
          fail($sformatf("side %0d delivered flit %0d that was never sent", side, rx_count[side]));
        end else if (!tlp_region_equal(unpack_data[side], expected_content)) begin
          fail($sformatf(
               "side %0d delivered flit %0d out of order or corrupt (got number %0d)",
               side,
               rx_count[side],
               unpack_data[side][31:0]
               ));
        end
        rx_count[side]++;
        hold_release[side] = 1'b1;
        unpack_state[side] = 0;
      end
    endcase
  endtask

  // Ack timeouts written in the cycle after each expiry, in order
  int timeout_plan         [Sides] [$];
  bit timeout_write_pending[Sides];
  int timeout_write_value  [Sides];

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  task automatic monitor_step(int side);
    int step;
    if (timeout_write_pending[side]) begin
      control[side].ack_timeout   = 16'(timeout_write_value[side]);
      timeout_write_pending[side] = 1'b0;
    end
    if (report[side].events[ErrReplay]) begin
      replay_events[side]++;
    end
    if (report[side].events[ErrReplayStall]) begin
      stall_events[side]++;
    end
    step = int'(8'(acked_sequence[side] - last_acked[side]));
    if (step > max_ack_step[side]) begin
      max_ack_step[side] = step;
    end
    if (step == int'(Cfg.replay_depth)) begin
      ack_steps_of_depth[side]++;
    end
    last_acked[side] = acked_sequence[side];
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      for (int side = 0; side < Sides; side++) begin
        monitor_step(side);
        packer_step(side);
        channel_deliver(side);
        unpacker_step(side);
      end
      phase = (phase + 1) % 4;
      if (phase == 0) begin
        slot++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Transmit rules of the Replay chapter, kept apart from the RTL
  // ---------------------------------------------------------------------------
  typedef struct {
    bit                valid;
    ikr_link_control_t control;
  } captured_control_t;

  typedef struct {
    longint              cycle;
    logic [SeqWidth-1:0] sequence_number;
    bit                  from_request;
  } resend_record_t;

  typedef struct {
    longint              cycle;
    logic [SeqWidth-1:0] sequence_number;
    bit                  selective;
    bit                  resend_under_way;
  } nak_record_t;

  typedef struct {
    longint              cycle;
    logic [SeqWidth-1:0] sequence_number;
  } restart_record_t;

  logic              [SeqWidth-1:0] rule_oldest       [Sides];
  logic              [SeqWidth-1:0] rule_next         [Sides];
  bit                               rule_naked        [Sides] [256];
  bit                               rule_owed         [Sides] [256];
  captured_control_t                rule_ack_stage    [Sides];
  captured_control_t                rule_nak_stage    [Sides];
  resend_record_t                   resend_log        [Sides] [  $];
  nak_record_t                      nak_log           [Sides] [  $];
  restart_record_t                  restart_log       [Sides] [  $];
  longint                           expiry_log        [Sides] [  $];
  longint                           nak_event_log     [Sides] [  $];
  int                               refused_by_clear  [Sides];
  int                               refused_by_request[Sides];

  function automatic bit rule_in_window(int side, logic [SeqWidth-1:0] sequence_number);
    return 8'(sequence_number - rule_oldest[side]) < 8'(rule_next[side] - rule_oldest[side]);
  endfunction

  task automatic rule_go_back(int side, logic [SeqWidth-1:0] from);
    restart_record_t restart;
    for (logic [SeqWidth-1:0] s = from; s != rule_next[side]; s++) begin
      rule_naked[side][s] = 1'b0;
      rule_owed[side][s]  = 1'b0;
    end
    restart.cycle = cycle;
    restart.sequence_number = from;
    restart_log[side].push_back(restart);
  endtask

  // Sampled at the rising edge, when every input of the cycle is settled. The ack is checked
  // one cycle after its flit is captured and the NAK two cycles after, as in the Transmit
  // pipeline section. A resend from a request must be owed by the rules as they stood at the
  // start of its cycle.
  task automatic rule_step(int side);
    logic              [SeqWidth-1:0] step;
    logic              [SeqWidth-1:0] naked_sequence;
    ikr_link_control_t                flit;
    resend_record_t                   resend;
    nak_record_t                      nak;

    // resend start
    if (resend_start_probe[side]) begin
      resend.cycle = cycle;
      resend.sequence_number = candidate_probe[side];
      resend.from_request = request_resend_probe[side];
      resend_log[side].push_back(resend);
      if (resend.from_request) begin
        if (!rule_owed[side][resend.sequence_number]) begin
          fail($sformatf(
               "side %0d resent %0d from a request that no rule owes", side, resend.sequence_number
               ));
        end
        rule_owed[side][resend.sequence_number] = 1'b0;
      end
    end
    if (pick_usable_probe[side] && clear_pending_probe[side] && pick_requested_probe[side]) begin
      refused_by_clear[side]++;
    end
    if (pick_usable_probe[side] && !clear_pending_probe[side] && !pick_requested_probe[side]) begin
      refused_by_request[side]++;
    end

    // ack check
    if (rule_ack_stage[side].valid) begin
      flit = rule_ack_stage[side].control;
      step = flit.ack + 1'b1 - rule_oldest[side];
      if (step != 0 && rule_in_window(side, flit.ack)) begin
        for (int i = 0; i < int'(step); i++) begin
          rule_naked[side][8'(rule_oldest[side]+i)] = 1'b0;
          rule_owed[side][8'(rule_oldest[side]+i)]  = 1'b0;
        end
        rule_oldest[side] = flit.ack + 1'b1;
      end
    end

    // NAK check. A repeat stands for a first NAK and is dropped once the NAKed flag is set.
    if (rule_nak_stage[side].valid && rule_nak_stage[side].control.nak_kind == NakRepeat) begin
      flit = rule_nak_stage[side].control;
      naked_sequence = flit.ack + 1'b1 + 8'(flit.nak_offset);
      if (rule_in_window(side, naked_sequence)) begin
        if (!Cfg.selective_replay) begin
          rule_go_back(side, naked_sequence);
        end else if (!rule_naked[side][naked_sequence]) begin
          rule_naked[side][naked_sequence] = 1'b1;
          rule_owed[side][naked_sequence]  = 1'b1;
        end
      end
    end
    if (rule_nak_stage[side].valid && rule_nak_stage[side].control.nak_kind inside
        {NakSelective, NakGoBackN}) begin
      flit = rule_nak_stage[side].control;
      naked_sequence = flit.ack + 1'b1 + 8'(flit.nak_offset);
      if (rule_in_window(side, naked_sequence)) begin
        nak.cycle = cycle;
        nak.sequence_number = naked_sequence;
        nak.selective = (flit.nak_kind == NakSelective);
        nak.resend_under_way = resend_valid[side] && (resend_sequence[side] == naked_sequence);
        nak_log[side].push_back(nak);
        if (nak.selective && Cfg.selective_replay && !rule_naked[side][naked_sequence]) begin
          rule_naked[side][naked_sequence] = 1'b1;
          rule_owed[side][naked_sequence]  = 1'b1;
        end else begin
          rule_go_back(side, naked_sequence);
        end
      end
    end

    // ack timer and recovery, both back from A after any NAK of the cycle
    if (report[side].events[ErrReplayStall]) begin
      expiry_log[side].push_back(cycle);
    end
    if (report[side].events[ErrReplay]) begin
      nak_event_log[side].push_back(cycle);
    end
    if (report[side].events[ErrReplayStall] ||
        (recovery_exit[side] && rule_next[side] != rule_oldest[side])) begin
      rule_go_back(side, rule_oldest[side]);
    end
    if (report[side].events[ErrReplayStall] && timeout_plan[side].size() > 0) begin
      timeout_write_value[side]   = timeout_plan[side].pop_front();
      timeout_write_pending[side] = 1'b1;
    end

    // capture
    rule_nak_stage[side] = rule_ack_stage[side];
    rule_ack_stage[side].valid = flit_valid[side] && !flit_half[side] && flit_good[side] &&
        (flit_control[side].flit_type inside {FlitNop, FlitPayload});
    rule_ack_stage[side].control = flit_control[side];
    if (new_flit_sent[side]) begin
      rule_next[side]++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int side = 0; side < Sides; side++) begin
        rule_step(side);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequencing
  // ---------------------------------------------------------------------------
  task automatic reset_all();
    rst_n = 1'b0;
    cycle = 0;
    slot = 0;
    phase = 0;
    test_errors = 0;
    for (int side = 0; side < Sides; side++) begin
      control[side] = '0;
      control[side].ack_timeout = 16'd1000;
      control[side].nak_timeout = 16'd800;
      width[side] = WidthX8;
      link_up[side] = 1'b1;
      recovery_exit[side] = 1'b0;
      replay_write_valid[side] = 1'b0;
      replay_write_sequence[side] = '0;
      replay_write_index[side] = '0;
      replay_write_data[side] = '0;
      resend_ready[side] = 1'b0;
      new_flit_sent[side] = 1'b0;
      nak_sent[side] = 1'b0;
      flit_valid[side] = 1'b0;
      flit_half[side] = 1'b0;
      flit_data[side] = '0;
      flit_control[side] = '0;
      flit_good[side] = 1'b0;
      flit_valid_last[side] = 1'b0;
      hold_read_enable[side] = 1'b0;
      hold_read_half[side] = 1'b0;
      hold_release[side] = 1'b0;
      tx_budget[side] = 0;
      tx_load_permille[side] = 1000;
      tx_new_count[side] = 0;
      rx_count[side] = 0;
      channel[side].delete();
      channel_delay[side] = 8;
      corrupt_permille[side] = 0;
      drop_permille[side] = 0;
      burst_permille[side] = 0;
      burst_left[side] = 0;
      blackout[side] = 1'b0;
      stale_control[side] = 1'b0;
      recovery_on_write[side] = 1'b0;
      target_valid[side] = 1'b0;
      target_sequence[side] = '0;
      target_times[side] = 0;
      lose_naks[side] = 0;
      lose_nak_named[side] = 1'b0;
      lose_nak_sequence[side] = '0;
      unpack_stall_permille[side] = 0;
      unpack_hold[side] = 1'b0;
      timeout_plan[side].delete();
      timeout_write_pending[side] = 1'b0;
      timeout_write_value[side] = 0;
      rule_oldest[side] = '0;
      rule_next[side] = '0;
      rule_ack_stage[side].valid = 1'b0;
      rule_nak_stage[side].valid = 1'b0;
      resend_log[side].delete();
      nak_log[side].delete();
      restart_log[side].delete();
      expiry_log[side].delete();
      nak_event_log[side].delete();
      refused_by_clear[side]   = 0;
      refused_by_request[side] = 0;
      for (int s = 0; s < 256; s++) begin
        selective_naks[side][s] = 0;
        rule_naked[side][s] = 1'b0;
        rule_owed[side][s] = 1'b0;
        loss_pattern[side][s] = '0;
        copies_sent[side][s] = 0;
        resends[side][s] = 0;
      end
      go_back_naks[side] = 0;
      repeat_naks[side] = 0;
      resend_total[side] = 0;
      replay_events[side] = 0;
      stall_events[side] = 0;
      max_ack_step[side] = 0;
      ack_steps_of_depth[side] = 0;
      last_acked[side] = '0;
      packer_mode[side] = PackerNop;
      packer_data[side] = '0;
      packer_control[side] = '0;
      unpack_state[side] = 0;
    end
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Wait until every flit is delivered and acked on both sides
  task automatic drain(int limit);
    int waited;
    waited = 0;
    while (waited < limit) begin
      if (tx_budget[0] == 0 && tx_budget[1] == 0 && rx_count[1] == tx_new_count[0] &&
          rx_count[0] == tx_new_count[1] && acked_sequence[0] == next_sequence[0] &&
          acked_sequence[1] == next_sequence[1] && !resend_valid[0] && !resend_valid[1]) begin
        break;
      end
      @(negedge clk);
      waited++;
    end
    if (waited >= limit) begin
      fail($sformatf(
           "no progress: sent %0d/%0d delivered %0d/%0d, A %0d/%0d S %0d/%0d",
           tx_new_count[0],
           tx_new_count[1],
           rx_count[1],
           rx_count[0],
           acked_sequence[0],
           acked_sequence[1],
           next_sequence[0],
           next_sequence[1]
           ));
    end
  endtask

  task automatic finish_test();
    if (test_errors == 0) begin
      passed++;
      $display(
          "PASS %s (%0d cycles, flits %0d/%0d, resends %0d/%0d, go-back NAKs %0d/%0d, repeats %0d/%0d)",
          test_name, cycle, tx_new_count[0], tx_new_count[1], resend_total[0], resend_total[1],
          go_back_naks[0], go_back_naks[1], repeat_naks[0], repeat_naks[1]);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, test_errors);
    end
  endtask

  // Both directions, no errors, idle gaps for NOPs
  task automatic test_clean();
    test_name = "clean";
    reset_all();
    for (int side = 0; side < Sides; side++) begin
      tx_budget[side] = 600;
      tx_load_permille[side] = 850;
      // A two-flit hold FIFO overflows at any unpacker stall, which is answered by go-back-N
      unpack_stall_permille[side] = (Cfg.hold_depth > 2) ? 100 : 0;
    end
    drain(40000);
    for (int side = 0; side < Sides; side++) begin
      if (resend_total[side] != 0 || go_back_naks[side] != 0) begin
        fail($sformatf("side %0d resent on a clean link", side));
      end
    end
    finish_test();
  endtask

  // Random corruption, bursts and losses in both directions
  task automatic test_noisy(int seed_flits, int permille, int delay, int nak_timeout = 800,
                            int nak_repeat = 0);
    test_name = $sformatf(
        "noisy_%0d_permille_delay_%0d_nak_timeout_%0d_repeat_%0d",
        permille,
        delay,
        nak_timeout,
        nak_repeat
    );
    reset_all();
    for (int side = 0; side < Sides; side++) begin
      control[side].nak_timeout = 16'(nak_timeout);
      control[side].nak_repeat = 8'(nak_repeat);
      tx_budget[side] = seed_flits;
      tx_load_permille[side] = 950;
      corrupt_permille[side] = permille;
      burst_permille[side] = permille / 4;
      drop_permille[side] = permille / 4;
      channel_delay[side] = delay;
      unpack_stall_permille[side] = 200;
    end
    drain(400000);
    finish_test();
  endtask

  // The selective NAK of a lost flit is lost too. The repeat of E then brings one resend,
  // and nothing goes back. Off, the same loss ends in go-back-N once the hold buffer fills.
  // With burst set, 40 and 41 are lost together and only the NAK of 41 is lost, at a round trip
  // of about 8 flits. The repeat timer of 41 counts on from the NAK of 40, so the repeat of 41
  // still comes in time. A repeat of 40 before its resend arrives is allowed and dropped.
  task automatic test_repeat_lost_nak(int nak_repeat, bit burst = 1'b0);
    logic [SeqWidth-1:0] lost;
    test_name = $sformatf("repeat_lost_nak_%0d%s", nak_repeat, burst ? "_burst" : "");
    reset_all();
    for (int side = 0; side < Sides; side++) begin
      control[side].nak_repeat = 8'(nak_repeat);
    end
    tx_budget[0] = 120;
    tx_load_permille[0] = 1000;
    lost = burst ? 8'd41 : 8'd40;
    target_valid[0] = 1'b1;
    target_sequence[0] = lost;
    target_times[0] = 1;
    if (burst) begin
      channel_delay[0] = 4;
      channel_delay[1] = 4;
      loss_pattern[0][40][0] = 1'b1;
      lose_nak_named[1] = 1'b1;
      lose_nak_sequence[1] = lost;
    end
    lose_naks[1] = 1;
    drain(40000);
    if (Cfg.selective_replay && nak_repeat != 0) begin
      if (repeat_naks[1] < 1 || repeat_naks[1] > 1 + int'(burst) || resends[0][lost] != 1
          || resend_total[0] != 1 + int'(burst)) begin
        fail($sformatf(
             "%0d repeats, sequence %0d resent %0d times, %0d resends in all",
             repeat_naks[1],
             lost,
             resends[0][lost],
             resend_total[0]
             ));
      end
      if (go_back_naks[1] != 0) begin
        fail("go-back-N NAK after a lost NAK that was repeated");
      end
    end else begin
      if (repeat_naks[1] != 0) begin
        fail("repeat NAK sent while the repeat is off");
      end
      if (Cfg.selective_replay && go_back_naks[1] == 0) begin
        fail("a lost NAK without repeat did not end in go-back-N");
      end
    end
    if (stall_events[0] != 0) begin
      fail("ack timer expired");
    end
    finish_test();
  endtask

  // A payload flit lost just before the link goes idle is NAKed once and resent once
  task automatic test_tail_nak_once();
    logic [SeqWidth-1:0] lost;
    test_name = "tail_nak_once";
    reset_all();
    tx_budget[0] = 20;
    lost = 8'd19;
    target_valid[0] = 1'b1;
    target_sequence[0] = lost;
    target_times[0] = 1;
    drain(20000);
    if (Cfg.selective_replay) begin
      if (selective_naks[1][lost] != 1) begin
        fail($sformatf("sequence %0d NAKed %0d times", lost, selective_naks[1][lost]));
      end
      if (resends[0][lost] != 1 || resend_total[0] != 1) begin
        fail($sformatf(
             "sequence %0d resent %0d times, %0d resends in all",
             lost,
             resends[0][lost],
             resend_total[0]
             ));
      end
      if (go_back_naks[1] != 0) begin
        fail("go-back-N NAK after a single lost tail flit");
      end
    end else if (go_back_naks[1] != 1 || resend_total[0] != 1) begin
      fail($sformatf(
           "lite: %0d go-back NAKs and %0d resends for one lost tail flit",
           go_back_naks[1],
           resend_total[0]
           ));
    end
    if (stall_events[0] != 0) begin
      fail("ack timer expired");
    end
    finish_test();
  endtask

  // A full window with every ack lost across a recovery, then one ack of A + 127
  task automatic test_ack_step_full_window();
    test_name = "ack_step_full_window";
    reset_all();
    for (int side = 0; side < Sides; side++) begin
      control[side].ack_timeout = 16'd0;
    end
    blackout[1]  = 1'b1;
    tx_budget[0] = 200;
    while (!(window_full[0] && expected_sequence[1] == next_sequence[0])) begin
      @(negedge clk);
      if (cycle > 20000) begin
        fail("window never filled");
        break;
      end
    end
    link_up[0] = 1'b0;
    link_up[1] = 1'b0;
    wait_cycles(50);
    link_up[0] = 1'b1;
    link_up[1] = 1'b1;
    recovery_exit[0] = 1'b1;
    recovery_exit[1] = 1'b1;
    @(negedge clk);
    recovery_exit[0] = 1'b0;
    recovery_exit[1] = 1'b0;
    wait_cycles(200);
    blackout[1] = 1'b0;
    drain(40000);
    if (ack_steps_of_depth[0] == 0) begin
      fail($sformatf("no ack step of %0d seen, largest %0d", Cfg.replay_depth, max_ack_step[0]));
    end
    finish_test();
  endtask

  // One lost flit in the middle of back-to-back traffic in both directions
  task automatic test_resend_back_to_back();
    test_name = "resend_back_to_back";
    reset_all();
    for (int side = 0; side < Sides; side++) begin
      tx_budget[side] = 400;
      target_valid[side] = 1'b1;
      target_sequence[side] = 8'd50 + 8'(side);
      target_times[side] = 1;
    end
    corrupt_permille[0] = 0;
    drain(40000);
    for (int side = 0; side < Sides; side++) begin
      if (resends[side][8'd50+8'(side)] == 0) begin
        fail($sformatf("side %0d never resent the lost flit", side));
      end
      if (Cfg.selective_replay && resend_total[side] != 1) begin
        fail($sformatf("side %0d resent %0d flits for one loss", side, resend_total[side]));
      end
    end
    finish_test();
  endtask

  // A lost flit whose first resend is lost too: the NAK timer falls back to go-back-N
  task automatic test_nak_timeout();
    test_name = "nak_timeout";
    reset_all();
    tx_budget[0] = 300;
    tx_load_permille[0] = 900;
    target_valid[0] = 1'b1;
    target_sequence[0] = 8'd30;
    target_times[0] = 2;
    drain(40000);
    if (go_back_naks[1] == 0) begin
      fail("no go-back-N NAK after a lost resend");
    end
    finish_test();
  endtask

  // The unpacker stops long enough for the window to overflow
  task automatic test_hold_overflow();
    test_name = "hold_overflow";
    reset_all();
    tx_budget[0]   = 400;
    tx_budget[1]   = 100;
    unpack_hold[1] = 1'b1;
    wait_cycles(1500);
    unpack_hold[1] = 1'b0;
    drain(60000);
    if (go_back_naks[1] == 0) begin
      fail("no go-back-N NAK after the hold buffer filled");
    end
    finish_test();
  endtask

  // Every flit back to the sender is lost for longer than the ack timeout
  task automatic test_ack_timeout();
    test_name = "ack_timeout";
    reset_all();
    tx_budget[0] = 60;
    blackout[1]  = 1'b1;
    wait_cycles(3000);
    blackout[1] = 1'b0;
    drain(40000);
    if (stall_events[0] == 0) begin
      fail("ack timer never expired");
    end
    finish_test();
  endtask

  // Every flit to the receiver is lost, and its NOPs keep repeating the same ack
  task automatic test_ack_timeout_repeated_ack();
    test_name = "ack_timeout_repeated_ack";
    reset_all();
    tx_budget[0] = 30;
    blackout[0]  = 1'b1;
    wait_cycles(1500);
    blackout[0] = 1'b0;
    drain(40000);
    if (stall_events[0] == 0) begin
      fail("ack timer never expired while acks repeated");
    end
    finish_test();
  endtask

  // Cycles from the only new flit to the expiry of the ack timer, with every ack lost
  task automatic ack_expiry_delay(int ack_timeout, int nak_timeout, ikr_width_e lanes,
                                  output longint delay);
    longint start;
    reset_all();
    control[0].ack_timeout = 16'(ack_timeout);
    control[0].nak_timeout = 16'(nak_timeout);
    width[0] = lanes;
    width[1] = lanes;
    blackout[1] = 1'b1;
    tx_budget[0] = 1;
    while (!new_flit_sent[0] && cycle < 1000) begin
      @(negedge clk);
    end
    start = cycle;
    while (expiry_log[0].size() == 0 && cycle - start < 5000) begin
      @(negedge clk);
    end
    delay = (expiry_log[0].size() != 0) ? expiry_log[0][0] - start : -1;
    blackout[1] = 1'b0;
    drain(20000);
  endtask

  // ACK_TIMEOUT 0 before the first round-trip sample: the larger of 1,000 and 400 + N + 64, where
  // N is the NAK timeout in effect, 800 + hold depth x (flit cycles - 4) when automatic. Each
  // case is compared with a run at the same timeout written as a number.
  typedef struct {
    int nak_timeout;
    ikr_width_e lanes;
  } ack_case_t;

  task automatic test_ack_timeout_automatic();
    ack_case_t cases[$] = '{
        '{800, WidthX8},
        '{100, WidthX8},
        '{0, WidthX8},
        '{0, WidthX4},
        '{0, WidthX2}
    };
    foreach (cases[i]) begin
      longint automatic_delay;
      longint written_delay;
      int flit_cycles;
      int nak_in_effect;
      int expected;
      flit_cycles = (cases[i].lanes == WidthX2) ? 16 : (cases[i].lanes == WidthX4) ? 8 : 4;
      nak_in_effect = (cases[i].nak_timeout != 0) ? cases[i].nak_timeout :
          800 + int'(Cfg.hold_depth) * (flit_cycles - 4);
      expected = 400 + nak_in_effect + 64;
      if (expected < 1000) expected = 1000;
      test_name = $sformatf(
          "ack_timeout_automatic_nak_%0d_x%0d",
          cases[i].nak_timeout,
          ikr_width_lanes(
              cases[i].lanes
          )
      );
      ack_expiry_delay(expected, cases[i].nak_timeout, cases[i].lanes, written_delay);
      ack_expiry_delay(0, cases[i].nak_timeout, cases[i].lanes, automatic_delay);
      if (written_delay < 0 || automatic_delay != written_delay) begin
        fail($sformatf(
             "expiry after %0d cycles, %0d with ACK_TIMEOUT %0d",
             automatic_delay,
             written_delay,
             expected
             ));
      end
      finish_test();
    end
  endtask

  // Resends from A start while A is still being written
  task automatic test_recovery_during_write();
    test_name = "recovery_during_write";
    reset_all();
    tx_budget[0] = 60;
    tx_load_permille[0] = 200;
    recovery_on_write[0] = 1'b1;
    drain(40000);
    recovery_on_write[0] = 1'b0;
    recovery_exit[0] = 1'b0;
    if (resend_total[0] == 0) begin
      fail("no resend after recovery exits");
    end
    finish_test();
  endtask

  // Recovery in the middle of traffic resends from A
  task automatic test_recovery();
    test_name = "recovery";
    reset_all();
    for (int side = 0; side < Sides; side++) begin
      tx_budget[side] = 500;
      corrupt_permille[side] = 5;
    end
    wait_cycles(600);
    for (int side = 0; side < Sides; side++) begin
      blackout[side] = 1'b1;
    end
    wait_cycles(100);
    for (int side = 0; side < Sides; side++) begin
      link_up[side] = 1'b0;
    end
    wait_cycles(100);
    for (int side = 0; side < Sides; side++) begin
      link_up[side] = 1'b1;
      blackout[side] = 1'b0;
      recovery_exit[side] = 1'b1;
    end
    @(negedge clk);
    for (int side = 0; side < Sides; side++) begin
      recovery_exit[side] = 1'b0;
    end
    drain(60000);
    finish_test();
  endtask

  // Port reset in the middle of noisy traffic, new traffic from the first cycle after it
  task automatic test_reset_mid_traffic();
    test_name = "reset_mid_traffic";
    reset_all();
    for (int side = 0; side < Sides; side++) begin
      tx_budget[side] = 1000;
      corrupt_permille[side] = 30;
      unpack_stall_permille[side] = 300;
    end
    wait_cycles(700 + int'($urandom_range(3)));
    reset_all();
    for (int side = 0; side < Sides; side++) begin
      tx_budget[side] = 300;
      corrupt_permille[side] = 10;
    end
    drain(40000);
    finish_test();
  endtask

  // Flit 8 is lost, resent, dropped by the receiver's go-back for flit 3 and lost again. The
  // go-back cleared its NAKed flag, so the new NAK of 8 resends 8 alone.
  task automatic test_nak_after_go_back();
    test_name = "nak_after_go_back";
    reset_all();
    control[0].ack_timeout = 16'd4000;
    control[1].nak_timeout = 16'd300;
    tx_budget[0] = 20;
    loss_pattern[0][3] = 32'b011;
    loss_pattern[0][8] = 32'b101;
    drain(20000);
    if (Cfg.selective_replay) begin
      if (go_back_naks[1] != 1) begin
        fail($sformatf("%0d go-back NAKs, expected the one of the NAK timer", go_back_naks[1]));
      end
      if (selective_naks[1][8] != 2 || resends[0][8] != 3 || resends[0][9] != 1) begin
        fail($sformatf(
             "flit 8 NAKed %0d times and resent %0d times, flit 9 resent %0d times",
             selective_naks[1][8],
             resends[0][8],
             resends[0][9]
             ));
      end
    end
    finish_test();
  endtask

  // A whole window of 128 flits is lost, then NOPs carry S = E + 128
  task automatic test_nop_full_window();
    int over;
    test_name = "nop_full_window";
    reset_all();
    control[0].ack_timeout = 16'd0;
    tx_budget[0] = int'(Cfg.replay_depth);
    blackout[0] = 1'b1;
    while (tx_budget[0] > 0) begin
      @(negedge clk);
    end
    wait_cycles(4 * (channel_delay[0] + 2));
    blackout[0] = 1'b0;
    drain(40000);
    over = 0;
    for (int s = 0; s < 256; s++) begin
      if (selective_naks[1][s] > 1) begin
        over++;
      end
    end
    if (Cfg.selective_replay && (over != 0 || go_back_naks[1] != 0)) begin
      fail($sformatf("%0d sequences NAKed twice, %0d go-back NAKs", over, go_back_naks[1]));
    end
    finish_test();
  endtask

  // Stale acks and NAKs outside [A, S) are ignored
  task automatic test_stale_control();
    test_name = "stale_control";
    reset_all();
    tx_budget[0] = 20;
    stale_control[1] = 1'b1;
    wait_cycles(400);
    if (resend_total[0] != 0 || replay_events[0] != 0) begin
      fail($sformatf(
           "%0d resends and %0d replay events from stale NAKs", resend_total[0], replay_events[0]));
    end
    if (acked_sequence[0] != 8'd0) begin
      fail($sformatf("stale ack moved A to %0d", acked_sequence[0]));
    end
    stale_control[1] = 1'b0;
    drain(20000);
    if (replay_events[0] != 0 || stall_events[0] != 0) begin
      fail("resend after the stale control stopped");
    end
    finish_test();
  endtask

  // ---------------------------------------------------------------------------
  // Transmit pipeline counterexamples T1 and T2 of the Replay chapter
  // ---------------------------------------------------------------------------
  localparam int RaceSequence = 126;
  localparam int RaceFlits = 3;
  localparam int AckTimeoutDefault = 1000;

  typedef struct {
    longint nak_check;
    bit     resend_under_way;
    longint first_expiry;
    longint second_expiry;
    longint start;
  } race_result_t;

  // Side 0 sends flits up to x and drains them, then sends x, x + 1 and x + 2, and the channel
  // loses x once. Side 1 NAKs x when x + 1 arrives and acks x - 1 until x comes back. The ack
  // timeout is first_timeout, then second_timeout from the cycle after the first expiry (none
  // when zero), and the default after the last, so that no later expiry adds resends.
  task automatic race_run(int first_timeout, int second_timeout, output race_result_t result);
    reset_all();
    tx_budget[0] = RaceSequence;
    drain(20000);
    if (resend_log[0].size() != 0 || expiry_log[0].size() != 0) begin
      fail("resend or ack timer expiry before the lost flit");
    end
    target_valid[0] = 1'b1;
    target_sequence[0] = 8'(RaceSequence);
    target_times[0] = 1;
    control[0].ack_timeout = 16'(first_timeout);
    if (second_timeout > 0) begin
      timeout_plan[0].push_back(second_timeout);
    end
    timeout_plan[0].push_back(AckTimeoutDefault);
    result.start = cycle;
    tx_budget[0] = RaceFlits;
    drain(20000);

    result.nak_check = -1;
    result.resend_under_way = 1'b0;
    for (int i = 0; i < nak_log[0].size(); i++) begin
      if (nak_log[0][i].sequence_number == 8'(RaceSequence)) begin
        result.nak_check = nak_log[0][i].cycle;
        result.resend_under_way = nak_log[0][i].resend_under_way;
        break;
      end
    end
    result.first_expiry  = (expiry_log[0].size() > 0) ? expiry_log[0][0] : -1;
    result.second_expiry = (expiry_log[0].size() > 1) ? expiry_log[0][1] : -1;
  endtask

  // Once the last go-back from x is checked, x is resent from the resend pointer exactly once,
  // and a flit in [x, S) is resent from a request only for a selective NAK checked after that
  // go-back. A NAK checked before the go-back or in its cycle has its request cleared by it. A
  // first NAK checked later sets a new request, which the Transmitter section owes.
  task automatic race_check(race_result_t result, longint aimed_expiry, bit aim_checked, int offset,
                            bit resend_first);
    longint restart;
    int pointer_resends[RaceFlits];
    int request_resends;
    int owed_requests;
    int offset_seen;

    if (result.nak_check < 0) begin
      fail("the NAK of the lost flit was never checked");
      return;
    end
    if (!(result.nak_check inside {nak_event_log[0]})) begin
      fail($sformatf("no NAK accepted in cycle %0d, two after the capture", result.nak_check));
    end
    if (aimed_expiry < 0) begin
      fail("the aimed ack timer expiry never came");
      return;
    end
    offset_seen = int'(aimed_expiry - result.nak_check);
    if (aim_checked && offset_seen != offset) begin
      fail($sformatf(
           "ack timer expired %0d cycles from the NAK check, aimed at %0d", offset_seen, offset));
    end
    if (resend_first && !(result.first_expiry < result.nak_check && result.resend_under_way)) begin
      fail($sformatf(
           "the resend of x from the first go-back (cycle %0d) was not under way at the NAK check",
           result.first_expiry
           ));
    end

    restart = -1;
    for (int i = 0; i < restart_log[0].size(); i++) begin
      if (restart_log[0][i].sequence_number == 8'(RaceSequence)) begin
        restart = restart_log[0][i].cycle;
      end
    end
    if (restart < aimed_expiry) begin
      fail($sformatf("the aimed expiry at %0d did not go back from x", aimed_expiry));
    end

    owed_requests = 0;
    for (int i = 0; i < nak_log[0].size(); i++) begin
      if (nak_log[0][i].cycle > restart && nak_log[0][i].selective && Cfg.selective_replay) begin
        owed_requests++;
      end
    end
    request_resends = 0;
    for (int i = 0; i < RaceFlits; i++) begin
      pointer_resends[i] = 0;
    end
    for (int i = 0; i < resend_log[0].size(); i++) begin
      if (resend_log[0][i].cycle > restart &&
          8'(resend_log[0][i].sequence_number - 8'(RaceSequence)) < 8'(RaceFlits)) begin
        if (resend_log[0][i].from_request) begin
          request_resends++;
        end else begin
          pointer_resends[8'(resend_log[0][i].sequence_number-8'(RaceSequence))]++;
        end
      end
    end
    if (pointer_resends[0] != 1) begin
      fail($sformatf(
           "x resent %0d times from the pointer after the go-back at %0d",
           pointer_resends[0],
           restart
           ));
    end
    for (int i = 1; i < RaceFlits; i++) begin
      if (pointer_resends[i] > 1) begin
        fail($sformatf(
             "x + %0d resent %0d times from the pointer after the go-back", i, pointer_resends[i]));
      end
    end
    if (request_resends != owed_requests) begin
      fail($sformatf(
           "%0d resends from requests after the go-back at %0d, %0d owed by later NAKs",
           request_resends,
           restart,
           owed_requests
           ));
    end
    $display(
        "%s: NAK check %0d, expiries %0d and %0d, go-back from x %0d, then resends of x %0d/%0d/%0d, %0d from requests",
        test_name, result.nak_check, result.first_expiry, result.second_expiry, restart,
        pointer_resends[0], pointer_resends[1], pointer_resends[2], request_resends);
    if (rx_count[1] != RaceSequence + RaceFlits) begin
      fail($sformatf("side 1 received %0d flits, %0d sent", rx_count[1], RaceSequence + RaceFlits));
    end
  endtask

  function automatic string offset_name(int offset);
    return $sformatf("%s%0d", (offset < 0) ? "m" : "p", (offset < 0) ? -offset : offset);
  endfunction

  // T2: sweep the only ack timer expiry from 2 cycles before to 4 after the NAK check of x
  task automatic test_transmit_t2();
    race_result_t result;
    int timeout;
    int shift;
    int clear_refusals;
    int request_refusals;

    // Aim: find the NAK check with a long timeout, then the expiry of a first guess
    test_name = "transmit_t2_aim";
    race_run(AckTimeoutDefault, 0, result);
    if (result.first_expiry >= 0 || result.nak_check < 0) begin
      fail("aim run: expiry with the default timeout, or no NAK check");
    end
    timeout = int'(result.nak_check - result.start);
    race_run(timeout, 0, result);
    race_check(result, result.first_expiry, 1'b0, 0, 1'b0);
    shift   = int'(result.first_expiry - result.nak_check);
    timeout = timeout - shift;
    finish_test();

    clear_refusals   = 0;
    request_refusals = 0;
    for (int offset = -2; offset <= 4; offset++) begin
      test_name = {"transmit_t2_expiry_", offset_name(offset)};
      race_run(timeout + offset, 0, result);
      race_check(result, result.first_expiry, 1'b1, offset, 1'b0);
      clear_refusals += refused_by_clear[0];
      request_refusals += refused_by_request[0];
      finish_test();
    end

    // The sweep must reach the case: a pick refused only because a clear lands
    test_name = "transmit_t2_reached";
    $display("T2 sweep: %0d picks refused by the clear, %0d by their request", clear_refusals,
             request_refusals);
    if (Cfg.selective_replay && clear_refusals == 0) begin
      fail("no pick was refused while a go-back clear landed");
    end
    finish_test();
  endtask

  // T1: the first expiry goes back from x, whose resend is under way when the NAK of x is
  // checked, and the second expiry sweeps from 2 cycles before to 4 after that check
  task automatic test_transmit_t1();
    race_result_t result;
    longint nak_check;
    int first_timeout;
    int second_timeout;
    int clear_refusals;
    int request_refusals;
    localparam int Lead = 6;

    // Aim the first expiry Lead cycles before the NAK check, then the second one
    test_name = "transmit_t1_aim";
    race_run(AckTimeoutDefault, 0, result);
    nak_check = result.nak_check;
    first_timeout = int'(result.nak_check - result.start) - Lead;
    race_run(first_timeout, AckTimeoutDefault, result);
    first_timeout  = first_timeout + int'(nak_check - Lead - result.first_expiry);
    second_timeout = Lead;
    race_run(first_timeout, second_timeout, result);
    if (result.nak_check != nak_check || result.first_expiry != nak_check - Lead) begin
      fail($sformatf(
           "aim run: NAK check at %0d (first %0d), first expiry at %0d",
           result.nak_check,
           nak_check,
           result.first_expiry
           ));
    end
    race_check(result, result.second_expiry, 1'b0, 0, 1'b1);
    second_timeout = second_timeout - int'(result.second_expiry - result.nak_check);
    finish_test();

    clear_refusals   = 0;
    request_refusals = 0;
    for (int offset = -2; offset <= 4; offset++) begin
      test_name = {"transmit_t1_expiry_", offset_name(offset)};
      if (second_timeout + offset < 1) begin
        fail($sformatf("second timeout %0d cannot be aimed", second_timeout + offset));
      end
      race_run(first_timeout, second_timeout + offset, result);
      race_check(result, result.second_expiry, 1'b1, offset, 1'b1);
      clear_refusals += refused_by_clear[0];
      request_refusals += refused_by_request[0];
      finish_test();
    end

    // The sweep must reach the case: a pick refused only because its request is gone
    test_name = "transmit_t1_reached";
    $display("T1 sweep: %0d picks refused by the clear, %0d by their request", clear_refusals,
             request_refusals);
    if (Cfg.selective_replay && request_refusals == 0) begin
      fail("no pick was refused for a cleared request");
    end
    finish_test();
  endtask

  `include "ikr_replay_repeat_tests.svh"
  `include "ikr_replay_round_trip.svh"

  initial begin
    passed = 0;
    failed = 0;
    rst_n  = 1'b0;
    test_clean();
    test_tail_nak_once();
    test_resend_back_to_back();
    test_ack_step_full_window();
    test_nak_timeout();
    test_hold_overflow();
    test_ack_timeout();
    test_ack_timeout_repeated_ack();
    test_ack_timeout_automatic();
    test_recovery();
    test_stale_control();
    test_nop_full_window();
    test_nak_after_go_back();
    test_reset_mid_traffic();
    test_recovery_during_write();
    test_noisy(3000, 10, 8);
    test_noisy(2000, 10, 25);
    test_noisy(1500, 40, 8);
    test_noisy(1500, 20, 8, 60);
    test_noisy(1500, 20, 3, 25);
    test_noisy(3000, 10, 8, 800, 32);
    test_noisy(1500, 40, 8, 800, 32);
    test_noisy(1500, 20, 3, 800, 4);
    test_repeat_lost_nak(32);
    test_repeat_lost_nak(32, 1'b1);
    test_repeat_lost_nak(0);
    test_repeat_lost_resend();
    test_repeat_lost_repeat();
    test_repeat_p3();
    test_repeat_after_ack_go_back();
    test_repeat_pending_across_recovery();
    test_repeat_flag_across_recovery();
    test_repeat_in_report_cycle();
    test_transmit_t2();
    test_transmit_t1();
    test_round_trip();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "replay unit tests failed");
    end
    $finish;
  end

endmodule
