// Flit layer unit testbench: packer to receiver loopback through a lossy channel at each width,
// and vectors
module ikr_flit_tb;
  import ikr_pkg::*;
  import ikr_flit_tb_pkg::*;

  localparam ikr_cfg_t Cfg = IkrDefaultCfg;
  localparam ikr_cfg_t LiteCfg = IkrLiteCfg;
  localparam string VectorFile = "dv/tests/cases/crc_fec_vectors.txt";

  typedef enum int {
    ModeClean,
    ModeCorrectable,
    ModeUncorrectable
  } channel_mode_e;

  typedef struct {
    flit_bytes_t   bytes;
    channel_mode_e mode;
    ikr_fec_fix_t  fix;
  } sent_flit_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  int passed = 0;
  int failed = 0;
  int tlp_total = 400;
  int timeout_cycles = 200000;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Per-cycle protocol checks count only their failures
  function automatic void expect_always(bit condition, string what);
    if (!condition) begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic tx_hdr_valid;
  logic tx_hdr_ready;
  ikr_tlp_hdr_t tx_hdr;
  logic tx_beat_valid;
  logic tx_beat_ready;
  ikr_beat_t tx_beat;
  logic replay_write_valid;
  logic [SeqWidth-1:0] replay_write_sequence;
  logic [1:0] replay_write_index;
  logic [BeatWidth-1:0] replay_write_data;
  logic resend_valid;
  logic resend_ready;
  logic [SeqWidth-1:0] resend_sequence;
  logic [1:0] resend_index;
  logic [BeatWidth-1:0] resend_data;
  logic [SeqWidth-1:0] next_sequence;
  logic window_full;
  logic new_flit_sent;
  logic [SeqWidth-1:0] control_ack;
  ikr_nak_kind_e control_nak_kind;
  logic [NakOffsetWidth-1:0] control_nak_offset;
  logic nak_sent;
  ikr_class_e update_class;
  ikr_credit_t update_credit;
  logic update_sent;
  logic transmit_enable;
  logic training_enable;
  ikr_training_set_t training_set_tx;
  logic training_sent;
  logic beat_strobe;
  logic strobe_first;
  logic [BeatWidth-1:0] tx_wire_beat;
  logic tx_wire_valid;
  logic tx_wire_start;

  logic [BeatWidth-1:0] rx_wire_beat;
  logic rx_wire_valid;
  logic rx_wire_start;
  logic flit_valid;
  logic flit_half;
  logic [WideWidth-1:0] flit_data;
  ikr_link_control_t flit_control;
  logic flit_good;
  logic training_valid;
  ikr_training_set_t training_set_rx;
  ikr_fec_fix_t fec_fix;
  logic hold_available;
  logic hold_read_enable;
  logic hold_read_half;
  logic [WideWidth-1:0] hold_read_data;
  logic hold_release;
  logic rx_hdr_valid;
  logic rx_hdr_ready;
  logic [HeaderWidth-1:0] rx_hdr;
  logic rx_beat_valid;
  logic rx_beat_ready;
  ikr_wide_beat_t rx_beat;
  ikr_error_report_t report;

  ikr_flit_packer #(
      .Cfg(Cfg)
  ) u_packer (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tlp_hdr_valid        (tx_hdr_valid),
      .tlp_hdr_ready        (tx_hdr_ready),
      .tlp_hdr              (tx_hdr),
      .tlp_beat_valid       (tx_beat_valid),
      .tlp_beat_ready       (tx_beat_ready),
      .tlp_beat             (tx_beat),
      .replay_write_valid   (replay_write_valid),
      .replay_write_sequence(replay_write_sequence),
      .replay_write_index   (replay_write_index),
      .replay_write_data    (replay_write_data),
      .resend_valid         (resend_valid),
      .resend_ready         (resend_ready),
      .resend_sequence      (resend_sequence),
      .resend_index         (resend_index),
      .resend_data          (resend_data),
      .next_sequence        (next_sequence),
      .window_full          (window_full),
      .new_flit_sent        (new_flit_sent),
      .control_ack          (control_ack),
      .control_nak_kind     (control_nak_kind),
      .control_nak_offset   (control_nak_offset),
      .nak_sent             (nak_sent),
      .update_class         (update_class),
      .update_credit        (update_credit),
      .update_sent          (update_sent),
      .transmit_enable      (transmit_enable),
      .training_enable      (training_enable),
      .training_set         (training_set_tx),
      .training_sent        (training_sent),
      .beat_strobe          (beat_strobe),
      .strobe_first         (strobe_first),
      .tx_beat              (tx_wire_beat),
      .tx_beat_valid        (tx_wire_valid),
      .tx_beat_start        (tx_wire_start)
  );

  ikr_flit_receiver #(
      .Cfg(Cfg)
  ) u_receiver (
      .clk             (clk),
      .rst_n           (rst_n),
      .link_state      (LinkL0),
      .rx_beat         (rx_wire_beat),
      .rx_beat_valid   (rx_wire_valid),
      .rx_beat_start   (rx_wire_start),
      .flit_valid      (flit_valid),
      .flit_half       (flit_half),
      .flit_data       (flit_data),
      .flit_control    (flit_control),
      .flit_good       (flit_good),
      .training_valid  (training_valid),
      .training_set    (training_set_rx),
      .fec_fix         (fec_fix),
      .hold_available  (hold_available),
      .hold_read_enable(hold_read_enable),
      .hold_read_half  (hold_read_half),
      .hold_read_data  (hold_read_data),
      .hold_release    (hold_release),
      .tlp_hdr_valid   (rx_hdr_valid),
      .tlp_hdr_ready   (rx_hdr_ready),
      .tlp_hdr         (rx_hdr),
      .tlp_beat_valid  (rx_beat_valid),
      .tlp_beat_ready  (rx_beat_ready),
      .tlp_beat        (rx_beat),
      .report          (report)
  );

  // ---------------------------------------------------------------------------
  // Beat strobe of the lane unit: every 1, 2 or 4 cycles at x8, x4 and x2
  // ---------------------------------------------------------------------------
  // A new period and a pause of the strobes take effect only at a flit boundary, as in the lane
  // unit, which stops its strobes after the last beat of a flit.
  int strobe_period = 1;
  int pause_percent = 0;
  int strobe_wait = 0;
  int strobe_count = 0;
  logic [1:0] strobe_index;
  int current_period = 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_strobe  <= 1'b0;
      strobe_first <= 1'b0;
      strobe_index <= '0;
      strobe_wait  = 0;
      strobe_count = 0;
    end else if (strobe_wait != 0) begin
      beat_strobe  <= 1'b0;
      strobe_first <= 1'b0;
      strobe_wait--;
    end else if (strobe_count % 4 == 0 && $urandom_range(99) < pause_percent) begin
      beat_strobe  <= 1'b0;
      strobe_first <= 1'b0;
      strobe_wait = $urandom_range(12);
    end else begin
      if (strobe_count % 4 == 0) current_period = strobe_period;
      beat_strobe  <= 1'b1;
      strobe_first <= (strobe_count % 4 == 0);
      strobe_index <= 2'(strobe_count % 4);
      strobe_count++;
      strobe_wait = current_period - 1;
    end
  end

  // ---------------------------------------------------------------------------
  // TLP source: header, then its beats back to back
  // ---------------------------------------------------------------------------
  tb_tlp source_queue[$];
  tb_tlp expect_queue[$];
  tb_tlp offered;
  tb_tlp active;
  int active_beat;
  int late_beat_percent = 0;
  int header_gap_percent = 30;
  int sent_tlps = 0;
  longint first_header_cycle = -1;

  function automatic ikr_beat_t make_beat(tb_tlp tlp, int index);
    ikr_beat_t beat;
    int first = 64 * index;
    int count = tlp.payload.size() - first;
    if (count > 64) count = 64;
    beat = '0;
    for (int k = 0; k < count; k++) beat.data[8*k+:8] = tlp.payload[first+k];
    beat.bytes = 7'(count);
    beat.first = (index == 0);
    beat.last  = (index == tlp.beat_count() - 1);
    return beat;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_hdr_valid  <= 1'b0;
      tx_beat_valid <= 1'b0;
      offered = null;
      active  = null;
    end else begin
      automatic bit beat_fire = tx_beat_valid && tx_beat_ready;
      automatic bit hdr_fire = tx_hdr_valid && tx_hdr_ready;
      if (beat_fire) begin
        active_beat++;
        if (active_beat == active.beat_count()) active = null;
      end
      if (hdr_fire) begin
        check(active == null, "header taken before the last beat of the previous TLP");
        expect_queue.push_back(offered);
        sent_tlps++;
        if (first_header_cycle < 0) first_header_cycle = cycle;
        if (offered.beat_count() != 0) begin
          active = offered;
          active_beat = 0;
        end
        offered = null;
      end

      if (active != null && (tx_beat_valid && !beat_fire || $urandom_range(
              99
          ) >= late_beat_percent)) begin
        tx_beat_valid <= 1'b1;
        tx_beat <= make_beat(active, active_beat);
      end else begin
        tx_beat_valid <= 1'b0;
      end

      if (offered == null && source_queue.size() != 0 && $urandom_range(
              99
          ) >= header_gap_percent &&
              (active == null || (active_beat == active.beat_count() - 1 && $urandom_range(
              1
          ) == 1))) begin
        offered = source_queue.pop_front();
      end
      tx_hdr_valid <= (offered != null);
      if (offered != null) tx_hdr <= offered.header;
    end
  end

  // ---------------------------------------------------------------------------
  // Replay engine model: go-back-N on any lost or bad flit
  // ---------------------------------------------------------------------------
  logic [BeatWidth-1:0] replay_store[256][4];
  bit replay_written[256];
  int sequence_sent = 0;
  int sequence_expected = 0;
  int window_limit = 128;
  bit force_full = 0;
  int resend_list[$];
  int resend_beat = 0;
  bit nak_pending = 0;
  longint nak_cycle = 0;
  int resend_count = 0;
  int write_beat = 0;
  int write_sequence = 0;

  assign next_sequence = 8'(sequence_sent);
  assign window_full = force_full || (((sequence_sent - sequence_expected) & 255) >= window_limit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_beat = 0;
      resend_valid <= 1'b0;
      resend_sequence <= '0;
      resend_index <= '0;
      resend_data <= '0;
    end else begin
      if (replay_write_valid) begin
        check(replay_write_index == 2'(write_beat), "replay write beats in order");
        if (replay_write_index == 0) begin
          check(new_flit_sent, "new_flit_sent with the first replay beat");
          check(replay_write_sequence == 8'(sequence_sent), "replay write takes next_sequence");
          write_sequence = replay_write_sequence;
        end else begin
          check(replay_write_sequence == 8'(write_sequence), "replay sequence steady");
        end
        replay_store[replay_write_sequence][replay_write_index] = replay_write_data;
        replay_written[replay_write_sequence] = 1;
        write_beat = (write_beat + 1) % 4;
      end else begin
        expect_always(!new_flit_sent, "new_flit_sent only with a replay write");
      end
      if (new_flit_sent) sequence_sent = (sequence_sent + 1) & 255;

      if (resend_valid && resend_ready) begin
        resend_beat++;
        if (resend_beat == 4) begin
          resend_beat = 0;
          void'(resend_list.pop_front());
          resend_count++;
        end
      end
      drive_resend();
    end
  end

  // Resend outputs follow the list, which the receive monitor may extend in the same cycle
  task automatic drive_resend();
    resend_valid <= (resend_list.size() != 0);
    resend_sequence <= 8'(resend_list.size() != 0 ? resend_list[0] : 0);
    resend_index <= 2'(resend_beat);
    resend_data <= (resend_list.size() != 0) ? replay_store[resend_list[0]][resend_beat] : '0;
  endtask

  task automatic request_go_back();
    if (resend_list.size() != 0) return;
    if (nak_pending && cycle - nak_cycle < 400) return;
    for (int s = sequence_expected; s != sequence_sent; s = (s + 1) & 255) resend_list.push_back(s);
    nak_pending = 1;
    nak_cycle   = cycle;
  endtask

  // ---------------------------------------------------------------------------
  // Link control stimulus, changed right after each flit start
  // ---------------------------------------------------------------------------
  typedef struct {
    ikr_link_control_t control;
    int next;
    bit nak_pulse;
    bit update_pulse;
    bit training_pulse;
  } control_record_t;

  control_record_t control_records[$];

  // The packer samples link control at the strobe of beat 3, so the fields change in the cycle
  // after it. A slot sends a flit when transmit_enable is high at its first strobe.
  logic control_change;
  bit slot_sending = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_change <= 1'b0;
      slot_sending = 0;
    end else begin
      if (beat_strobe && strobe_first) slot_sending = transmit_enable;
      control_change <= beat_strobe && strobe_index == 2'd3 && slot_sending;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_ack <= '0;
      control_nak_kind <= NakNone;
      control_nak_offset <= '0;
      update_class <= ClassNone;
      update_credit <= '0;
    end else if (control_change) begin
      control_record_t record;
      record.control = '0;
      record.control.ack = control_ack;
      record.control.nak_kind = control_nak_kind;
      record.control.nak_offset = control_nak_offset;
      record.control.credit_class = update_class;
      if (update_class != ClassNone) begin
        record.control.header_limit = update_credit.header;
        record.control.data_limit   = update_credit.data;
      end
      record.next = sequence_sent;
      record.nak_pulse = nak_sent;
      record.update_pulse = update_sent;
      record.training_pulse = training_sent;
      control_records.push_back(record);

      control_ack <= 8'($urandom);
      control_nak_kind <= ikr_nak_kind_e'($urandom_range(2) == 0 ? $urandom_range(2) : 0);
      control_nak_offset <= 5'($urandom);
      update_class <= ikr_class_e'($urandom_range(3));
      update_credit <= ikr_credit_t'(20'($urandom));
    end else begin
      expect_always(!nak_sent && !update_sent && !training_sent,
                    "control pulses only at flit starts");
    end
  end

  // ---------------------------------------------------------------------------
  // Transmit monitor: independent check of CRC, FEC, lanes and link control
  // ---------------------------------------------------------------------------
  flit_bytes_t tx_flit;
  int tx_beat_count = 0;
  sent_flit_t sent_flits[$];
  int tx_flits = 0;
  int tx_payload_flits = 0;
  int tx_zero_payload_flits = 0;
  int tx_nop_flits = 0;
  int tx_training_flits = 0;
  channel_mode_e pending_mode;
  ikr_fec_fix_t pending_fix;
  longint first_start_cycle = -1;
  longint first_burst_cycle = -1;
  longint first_beat3_cycle = -1;
  longint rx_beat3_cycles[$];
  int rx_input_beat = 0;
  int tx_gap = 0;

  function automatic ikr_link_control_t control_from(const ref flit_bytes_t flit);
    logic [47:0] value;
    for (int k = 0; k < 6; k++) value[8*(5-k)+:8] = flit[FlitControlOffset+k];
    return ikr_link_control_t'(value);
  endfunction

  always @(posedge clk) begin
    if (rst_n && tx_wire_valid) begin
      if (tx_wire_start) begin
        check(tx_beat_count == 0, "start of flit after four beats");
        tx_beat_count = 0;
      end else begin
        expect_always(tx_beat_count != 0, "start mark on the first beat of a flit");
      end
      put_beat(tx_flit, tx_wire_beat, tx_beat_count);
      tx_beat_count++;
      tx_gap = 0;
      if (tx_beat_count == 4) begin
        tx_beat_count = 0;
        check_sent_flit();
      end
    end else if (rst_n && tx_beat_count != 0) begin
      tx_gap++;
      expect_always(tx_gap < 4, "beats of a flit at most four cycles apart");
    end
  end

  task automatic check_sent_flit();
    flit_bytes_t expected = tx_flit;
    ikr_link_control_t control = control_from(tx_flit);
    control_record_t record = control_records.pop_front();
    bit region_zero = 1;
    sent_flit_t sent;

    reference_encode(expected, Cfg.fec_enable);
    check(expected == tx_flit, "CRC and FEC bytes match the reference encoder");
    for (int i = 12; i < FlitTlpBytes; i++) if (tx_flit[i] != 0) region_zero = 0;
    tx_flits++;

    if (control.flit_type == FlitTraining) begin
      logic [95:0] training_value = {training_set_tx, 4'b0};
      tx_training_flits++;
      for (int i = 0; i < 12; i++) begin
        check(tx_flit[i] == training_value[8*(11-i)+:8], "training set byte");
      end
      check(region_zero, "training flit region beyond byte 11 is zero");
      check(control == ikr_link_control_t'({FlitTraining, 46'b0}), "training link control");
      check(record.training_pulse && !record.nak_pulse && !record.update_pulse,
            "training_sent alone with a training flit");
    end else begin
      ikr_link_control_t expected_control = record.control;
      expected_control.flit_type = control.flit_type;
      expected_control.sequence_number = control.sequence_number;
      check(control == expected_control, "ack, NAK and credit fields as sampled");
      check(record.nak_pulse == (record.control.nak_kind != NakNone), "nak_sent pulse");
      check(record.update_pulse == (record.control.credit_class != ClassNone), "update_sent pulse");
      check(!record.training_pulse, "no training_sent for other flits");
      if (control.flit_type == FlitNop) begin
        tx_nop_flits++;
        for (int i = 0; i < 12; i++) if (tx_flit[i] != 0) region_zero = 0;
        check(region_zero, "NOP flit region is zero");
        check(control.sequence_number == 8'(record.next), "NOP carries the next sequence");
      end else begin
        bit same = 1;
        check(control.flit_type == FlitPayload, "payload flit type");
        check(replay_written[control.sequence_number], "payload flit was written for replay");
        for (int i = 0; i < FlitTlpBytes; i++) begin
          if (tx_flit[i] != replay_store[control.sequence_number][i/64][8*(i%64)+:8]) same = 0;
        end
        check(same, "payload flit region equals its replay copy");
        tx_payload_flits++;
        if (region_zero) begin
          for (int i = 0; i < 12; i++) if (tx_flit[i] != 0) region_zero = 0;
          if (region_zero) tx_zero_payload_flits++;
        end
        if (first_start_cycle < 0) first_start_cycle = cycle - 3;
      end
    end
    sent.bytes = tx_flit;
    sent.mode  = pending_mode;
    sent.fix   = pending_fix;
    sent_flits.push_back(sent);
  endtask

  // ---------------------------------------------------------------------------
  // Channel: byte errors on the beats, random gaps
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [BeatWidth-1:0] data;
    logic start;
  } channel_beat_t;

  channel_beat_t channel_queue[$];
  int error_percent = 0;
  int uncorrectable_percent = 0;
  int gap_percent = 10;
  bit [FlitBytes-1:0] error_positions;
  int channel_beat = 0;
  int injected_correctable = 0;
  int injected_uncorrectable = 0;

  task automatic choose_errors();
    int pick = $urandom_range(99);
    error_positions = '0;
    pending_mode = ModeClean;
    pending_fix = '0;
    if (pick < uncorrectable_percent) begin
      // The first error stays below the parity bytes. Two errors in the parity bytes of one
      // codeword leave bytes 0 to 249 intact, and such a flit can rightly pass the CRC check.
      int first = $urandom_range(FlitFecOffset - 1);
      int second = (first + 3 * $urandom_range(1, 80)) % 255;
      if (second % 3 != first % 3 || second == first) second = (first + 3) % 255;
      if (second % 3 != first % 3) begin
        first  = 0;
        second = 3;
      end
      error_positions[first] = 1;
      error_positions[second] = 1;
      pending_mode = ModeUncorrectable;
      injected_uncorrectable++;
    end else if (pick < uncorrectable_percent + error_percent) begin
      int start = $urandom_range(FlitBytes - 3);
      int length = $urandom_range(1, 3);
      for (int k = 0; k < length; k++) begin
        error_positions[start+k] = 1;
        pending_fix.valid[(start+k)%3] = Cfg.fec_enable;
        pending_fix.position[(start+k)%3] = 8'(start + k);
      end
      pending_mode = ModeCorrectable;
      injected_correctable++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && tx_wire_valid) begin
      channel_beat_t item;
      automatic logic [BeatWidth-1:0] error_beat = '0;
      if (tx_wire_start) begin
        channel_beat = 0;
        choose_errors();
      end
      for (int m = 0; m < 64; m++) begin
        if (error_positions[64*channel_beat+m]) error_beat[8*m+:8] = 8'($urandom_range(1, 255));
      end
      item.data  = tx_wire_beat ^ error_beat;
      item.start = tx_wire_start;
      channel_queue.push_back(item);
      channel_beat++;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_wire_valid <= 1'b0;
      rx_wire_start <= 1'b0;
      rx_wire_beat  <= '0;
    end else if (channel_queue.size() != 0 && $urandom_range(99) >= gap_percent) begin
      automatic channel_beat_t item = channel_queue.pop_front();
      rx_wire_valid <= 1'b1;
      rx_wire_start <= item.start;
      rx_wire_beat  <= item.data;
    end else begin
      rx_wire_valid <= 1'b0;
      rx_wire_start <= $urandom_range(1);
      rx_wire_beat  <= {16{32'($urandom)}};
    end
  end

  // ---------------------------------------------------------------------------
  // Receive monitor and receive side of the replay model
  // ---------------------------------------------------------------------------
  flit_bytes_t rx_flit;
  bit rx_first_good;
  bit rx_first_corrected;
  ikr_fec_fix_t rx_first_fix;
  ikr_link_control_t rx_first_control;
  typedef byte unsigned region_t[FlitBytes];
  region_t hold_queue[$];
  int rx_good = 0;
  int rx_corrected = 0;
  int rx_bad = 0;

  // Last beat of each flit at the receiver input
  always @(posedge clk) begin
    if (rst_n && rx_wire_valid) begin
      rx_input_beat = rx_wire_start ? 1 : rx_input_beat + 1;
      if (rx_input_beat == 4) rx_beat3_cycles.push_back(cycle);
    end
  end

  always @(posedge clk) begin
    if (rst_n && flit_valid) begin
      for (int k = 0; k < WideBytes; k++) begin
        rx_flit[WideBytes*flit_half+k] = flit_data[8*k+:8];
      end
      if (!flit_half) begin
        automatic longint beat3_cycle = rx_beat3_cycles.pop_front();
        if (flit_good && flit_control.flit_type == FlitPayload && first_burst_cycle < 0) begin
          first_burst_cycle = cycle;
          first_beat3_cycle = beat3_cycle;
        end
        rx_first_good = flit_good;
        rx_first_control = flit_control;
        check(report.events[ErrFlitUncorrectable] == !flit_good,
              "uncorrectable event with bad CRC");
        if (training_valid) check(training_set_rx == training_set_tx, "received training set");
        check(training_valid == (flit_good && flit_control.flit_type == FlitTraining),
              "training_valid for good training flits");
        rx_first_corrected = report.events[ErrFecCorrected];
        rx_first_fix = fec_fix;
        if (report.events[ErrFecCorrected]) rx_corrected++;
      end else begin
        check(flit_good == rx_first_good && flit_control == rx_first_control,
              "control and good steady over the burst");
        check(fec_fix.valid == '0, "corrected positions once per flit");
        check_received_flit();
      end
    end
  end

  task automatic check_received_flit();
    sent_flit_t sent;
    ikr_link_control_t control = rx_first_control;
    int sequence_number = control.sequence_number;
    if (sent_flits.size() == 0) begin
      check(0, "received a flit that was never sent");
      return;
    end
    sent = sent_flits.pop_front();
    if (sent.mode == ModeUncorrectable) begin
      check(!rx_first_good, "two errors in one codeword fail the CRC");
      check(rx_first_fix.valid == '0, "no corrected positions for a failed flit");
    end else begin
      check(rx_first_good, "clean or correctable flit passes");
      check(rx_first_corrected == (sent.mode == ModeCorrectable), "correction event as injected");
      check(rx_first_fix.valid == sent.fix.valid, "corrected codewords as injected");
      for (int c = 0; c < 3; c++) begin
        if (sent.fix.valid[c]) begin
          check(rx_first_fix.position[c] == sent.fix.position[c], "corrected byte position");
        end
      end
      check(rx_flit == sent.bytes, "corrected flit equals the sent flit");
      check(control == control_from(sent.bytes), "received link control");
    end

    if (!rx_first_good) begin
      rx_bad++;
      request_go_back();
      return;
    end
    rx_good++;
    if (control.flit_type == FlitPayload) begin
      if (sequence_number == sequence_expected) begin
        hold_queue.push_back(rx_flit);
        sequence_expected = (sequence_expected + 1) & 255;
        nak_pending = 0;
      end else if (((sequence_number - sequence_expected) & 255) < 128) begin
        request_go_back();
      end
    end else if (control.flit_type == FlitNop && sequence_number != sequence_expected) begin
      request_go_back();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Hold buffer model
  // ---------------------------------------------------------------------------
  bit hold_expect_upper = 0;
  int hold_reads = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_read_data <= '0;
      hold_available <= 1'b0;
      hold_expect_upper = 0;
    end else begin
      if (hold_read_enable) begin
        check(hold_available, "hold read only when a flit is available");
        check(hold_read_half == hold_expect_upper, "hold halves read in order");
        check(hold_release == hold_read_half, "release with the upper half read");
        for (int k = 0; k < WideBytes; k++) begin
          hold_read_data[8*k+:8] <= hold_queue[0][WideBytes*hold_read_half+k];
        end
        hold_expect_upper = !hold_read_half;
        hold_reads++;
        if (hold_release) void'(hold_queue.pop_front());
      end else begin
        expect_always(!hold_release, "release only with a read");
        hold_read_data <= {32{32'($urandom)}};
      end
      hold_available <= (hold_queue.size() != 0);
    end
  end

  // ---------------------------------------------------------------------------
  // TLP sink: checks every TLP in order
  // ---------------------------------------------------------------------------
  // Headers are taken in order and queue their payload, which the beats then fill
  tb_tlp awaiting[$];
  int sink_beat = 0;
  int received_tlps = 0;
  int sink_ready_percent = 85;
  longint first_sink_cycle = -1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_hdr_ready  <= 1'b0;
      rx_beat_ready <= 1'b0;
      awaiting.delete();
    end else begin
      if (rx_beat_valid && rx_beat_ready) begin
        if (awaiting.size() == 0) begin
          check(0, "payload beat without a header");
        end else begin
          automatic tb_tlp tlp = awaiting[0];
          automatic int first = 128 * sink_beat;
          automatic int count = tlp.payload.size() - first;
          automatic bit same = 1;
          if (count > 128) count = 128;
          for (int k = 0; k < count; k++)
          if (rx_beat.data[8*k+:8] != tlp.payload[first+k]) same = 0;
          check(same, "payload beat data");
          check(rx_beat.bytes == 8'(count), "payload beat byte count");
          check(rx_beat.first == (sink_beat == 0), "first beat flag");
          check(rx_beat.last == (first + count == tlp.payload.size()), "last beat flag");
          sink_beat++;
          if (rx_beat.last) begin
            void'(awaiting.pop_front());
            sink_beat = 0;
            received_tlps++;
          end
        end
      end
      if (rx_hdr_valid && rx_hdr_ready) begin
        automatic logic [127:0] expected_header = '0;
        if (expect_queue.size() == 0) begin
          check(0, "unexpected TLP header");
        end else begin
          automatic tb_tlp tlp = expect_queue.pop_front();
          for (int b = 0; b < 4 * tlp.header_dwords; b++) begin
            expected_header[127-8*b-:8] = tlp.wire_bytes[b];
          end
          check(rx_hdr == expected_header, $sformatf(
                "TLP header %h expected %h", rx_hdr, expected_header));
          if (first_sink_cycle < 0) first_sink_cycle = cycle;
          if (tlp.payload.size() == 0) begin
            received_tlps++;
          end else begin
            awaiting.push_back(tlp);
          end
        end
      end
      rx_hdr_ready  <= (awaiting.size() < 2) && ($urandom_range(99) < sink_ready_percent);
      rx_beat_ready <= (awaiting.size() != 0) && ($urandom_range(99) < sink_ready_percent);
    end
  end

  // ---------------------------------------------------------------------------
  // Malformed TLP reports
  // ---------------------------------------------------------------------------
  int malformed_seen = 0;
  logic [127:0] malformed_expected;

  always @(posedge clk) begin
    if (rst_n && report.events[ErrMalformed]) begin
      malformed_seen++;
      check(report.header_valid && report.header == malformed_expected, "malformed header logged");
    end
  end

  // ---------------------------------------------------------------------------
  // Vectors: encoder and decoder of both builds
  // ---------------------------------------------------------------------------
  logic vector_beat_valid;
  logic vector_beat_start;
  logic [1:0] vector_beat_index;
  logic [BeatWidth-1:0] vector_beat_data;
  logic [1:0][BeatWidth-1:0] vector_encoder_data;
  logic [1:0] vector_encoder_valid;
  logic [1:0] vector_encoder_start;
  logic [BeatWidth-1:0] vector_wire_beat;
  logic vector_wire_valid;
  logic vector_wire_start;
  logic [1:0] vector_flit_valid;
  logic [1:0] vector_flit_half;
  logic [1:0][WideWidth-1:0] vector_flit_data;
  logic [1:0] vector_flit_good;
  logic [1:0] vector_corrected;
  logic [1:0] vector_uncorrectable;
  ikr_fec_fix_t [1:0] vector_fix;

  ikr_flit_encoder #(
      .Cfg(Cfg)
  ) u_vector_encoder (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat_valid   (vector_beat_valid),
      .beat_start   (vector_beat_start),
      .beat_index   (vector_beat_index),
      .beat_data    (vector_beat_data),
      .tx_beat      (vector_encoder_data[0]),
      .tx_beat_valid(vector_encoder_valid[0]),
      .tx_beat_start(vector_encoder_start[0])
  );

  ikr_flit_encoder #(
      .Cfg(LiteCfg)
  ) u_vector_encoder_lite (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat_valid   (vector_beat_valid),
      .beat_start   (vector_beat_start),
      .beat_index   (vector_beat_index),
      .beat_data    (vector_beat_data),
      .tx_beat      (vector_encoder_data[1]),
      .tx_beat_valid(vector_encoder_valid[1]),
      .tx_beat_start(vector_encoder_start[1])
  );

  for (genvar build = 0; build < 2; build++) begin : g_vector_decoder
    ikr_training_set_t unused_training_set;
    ikr_link_control_t unused_control;
    logic unused_training_valid;
    ikr_flit_decoder #(
        .Cfg(build == 0 ? Cfg : LiteCfg)
    ) u_vector_decoder (
        .clk               (clk),
        .rst_n             (rst_n),
        .link_state        (LinkL0),
        .rx_beat           (vector_wire_beat),
        .rx_beat_valid     (vector_wire_valid),
        .rx_beat_start     (vector_wire_start),
        .flit_valid        (vector_flit_valid[build]),
        .flit_half         (vector_flit_half[build]),
        .flit_data         (vector_flit_data[build]),
        .flit_control      (unused_control),
        .flit_good         (vector_flit_good[build]),
        .training_valid    (unused_training_valid),
        .training_set      (unused_training_set),
        .fec_corrected     (vector_corrected[build]),
        .fec_fix           (vector_fix[build]),
        .flit_uncorrectable(vector_uncorrectable[build])
    );
  end

  typedef struct {
    flit_bytes_t bytes;
    bit good;
    bit corrected;
    ikr_fec_fix_t fix;
  } decoded_t;

  decoded_t encoder_expect[2][$];
  decoded_t decoder_expect[2][$];
  flit_bytes_t encoder_flit[2];
  int encoder_beat[2] = '{0, 0};
  flit_bytes_t decoder_flit[2];
  bit decoder_corrected[2];
  ikr_fec_fix_t decoder_fix[2];
  int vector_clean = 0;
  int vector_damaged = 0;
  bit vectors_done = 0;

  always @(posedge clk) begin
    for (int build = 0; build < 2; build++) begin
      if (rst_n && vector_encoder_valid[build]) begin
        if (vector_encoder_start[build]) encoder_beat[build] = 0;
        put_beat(encoder_flit[build], vector_encoder_data[build], encoder_beat[build]);
        encoder_beat[build]++;
        if (encoder_beat[build] == 4) begin
          decoded_t expected;
          expected = encoder_expect[build].pop_front();
          check(encoder_flit[build] == expected.bytes, $sformatf(
                "encoder of build %0d matches the vector", build));

        end
      end
      if (rst_n && vector_flit_valid[build]) begin
        for (int k = 0; k < WideBytes; k++) begin
          decoder_flit[build][WideBytes*vector_flit_half[build]+k] = vector_flit_data[build][8*k+:8];
        end
        if (!vector_flit_half[build]) begin
          decoder_corrected[build] = vector_corrected[build];
          decoder_fix[build] = vector_fix[build];
          check(vector_uncorrectable[build] == !vector_flit_good[build],
                "vector uncorrectable event");
        end else begin
          automatic decoded_t expected = decoder_expect[build].pop_front();
          check(vector_flit_good[build] == expected.good, $sformatf(
                "decoder of build %0d CRC verdict", build));
          if (expected.good) begin
            check(decoder_flit[build] == expected.bytes, $sformatf(
                  "decoder of build %0d output flit", build));
            check(decoder_corrected[build] == expected.corrected, $sformatf(
                  "decoder of build %0d correction event", build));
            check(decoder_fix[build] == expected.fix, $sformatf(
                  "decoder of build %0d corrected positions", build));
          end else begin
            check(decoder_fix[build].valid == '0, $sformatf(
                  "decoder of build %0d gives no positions for a failed flit", build));
          end
        end
      end
    end
  end

  // Beats one, two or four cycles apart, as the strobe brings them at x8, x4 and x2
  task automatic drive_encoder(const ref flit_bytes_t flit);
    int period = 1 << $urandom_range(2);
    for (int beat = 0; beat < 4; beat++) begin
      @(negedge clk);
      if (beat != 0) begin
        repeat (period - 1) begin
          vector_beat_valid = 1'b0;
          vector_beat_start = 1'b0;
          vector_beat_data  = {16{32'($urandom)}};
          @(negedge clk);
        end
      end
      vector_beat_valid = 1'b1;
      vector_beat_start = (beat == 0);
      vector_beat_index = 2'(beat);
      vector_beat_data  = '0;
      for (int m = 0; m < 64; m++) begin
        if (64 * beat + m < FlitCrcOffset) vector_beat_data[8*m+:8] = flit[64*beat+m];
      end
    end
    @(negedge clk);
    vector_beat_valid = 1'b0;
  endtask

  task automatic drive_decoder(const ref flit_bytes_t flit);
    for (int beat = 0; beat < 4; beat++) begin
      @(negedge clk);
      while ($urandom_range(
          3
      ) == 0) begin
        vector_wire_valid = 1'b0;
        vector_wire_start = 1'b0;
        @(negedge clk);
      end
      vector_wire_valid = 1'b1;
      vector_wire_start = (beat == 0);
      vector_wire_beat  = flit_beat(flit, beat);
    end
    @(negedge clk);
    vector_wire_valid = 1'b0;
    vector_wire_start = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  task automatic run_vectors();
    int file = $fopen(VectorFile, "r");
    string kind;
    string first_text;
    string second_text;
    string third_text;
    string fourth_text;
    string line;
    byte unsigned values[];
    flit_bytes_t flit;
    decoded_t expected;
    check(file != 0, {"vector file ", VectorFile, " opened"});
    if (file == 0) return;
    while (!$feof(
        file
    )) begin
      int status = $fgets(line, file);
      if (status == 0 || line.len() < 2 || line[0] == "#") continue;
      fourth_text = "";
      status =
          $sscanf(line, "%s %s %s %s %s", kind, first_text, second_text, third_text, fourth_text);
      if (kind == "E") begin
        flit_bytes_t lite;
        hex_to_bytes(first_text, values, FlitCrcOffset);
        foreach (flit[i]) flit[i] = (i < FlitCrcOffset) ? values[i] : 8'h00;
        hex_to_bytes(second_text, values, FlitCrcBytes);
        for (int k = 0; k < FlitCrcBytes; k++) flit[FlitCrcOffset+k] = values[k];
        hex_to_bytes(third_text, values, FlitFecBytes);
        for (int k = 0; k < FlitFecBytes; k++) flit[FlitFecOffset+k] = values[k];
        lite = flit;
        for (int k = 0; k < FlitFecBytes; k++) lite[FlitFecOffset+k] = 8'h00;
        expected.bytes = flit;
        expected.good = 1;
        expected.corrected = 0;
        expected.fix = '0;
        encoder_expect[0].push_back(expected);
        expected.bytes = lite;
        encoder_expect[1].push_back(expected);
        drive_encoder(flit);
        expected.bytes = flit;
        expected.good = 1;
        expected.corrected = 0;
        decoder_expect[0].push_back(expected);
        decoder_expect[1].push_back(expected);
        drive_decoder(flit);
        vector_clean++;
      end else if (kind == "D") begin
        flit_bytes_t received;
        hex_to_bytes(first_text, values, FlitBytes);
        foreach (received[i]) received[i] = values[i];
        hex_to_bytes(second_text, values, FlitBytes);
        foreach (flit[i]) flit[i] = values[i];
        expected.bytes = flit;
        expected.good = (fourth_text == "1");
        expected.corrected = 0;
        for (int c = 0; c < 3; c++) if (third_text[c] == "1") expected.corrected = 1;
        expected.fix = '0;
        foreach (flit[i]) begin
          if (received[i] != flit[i]) begin
            expected.fix.valid[i%3] = 1'b1;
            expected.fix.position[i%3] = 8'(i);
          end
        end
        decoder_expect[0].push_back(expected);

        // The lite build takes the flit as received
        expected.bytes = received;
        expected.good = reference_crc(received, FlitCrcOffset) ==
            {received[242], received[243], received[244], received[245], received[246],
             received[247], received[248], received[249]};
        expected.corrected = 0;
        expected.fix = '0;
        decoder_expect[1].push_back(expected);
        drive_decoder(received);
        vector_damaged++;
      end
    end
    $fclose(file);
    repeat (12) @(negedge clk);
    check(encoder_expect[0].size() == 0 && encoder_expect[1].size() == 0, "every vector encoded");
    check(decoder_expect[0].size() == 0 && decoder_expect[1].size() == 0, "every vector decoded");
    check(vector_clean > 0 && vector_damaged > 0, "vector file holds clean and damaged flits");
  endtask

  // ---------------------------------------------------------------------------
  // Malformed TLP through the hold buffer
  // ---------------------------------------------------------------------------
  // Pack TLPs into regions as the specification places them and drain them from the hold model
  task automatic run_drain(int count, int large_share, string label);
    byte unsigned stream[$];
    region_t region;
    int flits = 0;
    longint start;
    for (int i = 0; i < count; i++) begin
      tb_tlp tlp = new();
      tlp.randomize_tlp(large_share);
      if (large_share == 0) begin
        while (tlp.header.kind != KindCplData) tlp.randomize_tlp(0);
        tlp.header.length = 16;
        tlp.payload = new[64];
        foreach (tlp.payload[k]) tlp.payload[k] = 8'($urandom);
        tlp.encode_wire();
      end
      for (int b = 0; b < 4 * tlp.header_dwords; b++) stream.push_back(tlp.wire_bytes[b]);
      foreach (tlp.payload[k]) stream.push_back(tlp.payload[k]);
      expect_queue.push_back(tlp);
    end
    @(negedge clk);
    while (stream.size() != 0) begin
      foreach (region[i])
      region[i] = (i < FlitTlpBytes && stream.size() != 0) ? stream.pop_front() : 8'h00;
      hold_queue.push_back(region);
      flits++;
    end
    start = cycle;
    while ((expect_queue.size() != 0 || awaiting.size() != 0) && cycle - start < 20000)
      @(negedge clk);
    check(expect_queue.size() == 0 && awaiting.size() == 0, {label, ": every held TLP delivered"});
    $display("drain: %0d held flits of %s in %0d cycles", flits, label, cycle - start);
  endtask

  task automatic run_malformed();
    region_t first_flit;
    region_t second_flit;
    tb_tlp read_request = new();
    tb_tlp completion = new();
    int reports_before = malformed_seen;
    read_request.randomize_tlp(0);
    while (read_request.header.kind != KindMemRead) read_request.randomize_tlp(0);
    read_request.header.address[63:32] = 0;
    read_request.encode_wire();
    completion.randomize_tlp(0);
    while (completion.header.kind != KindCpl) completion.randomize_tlp(0);
    completion.encode_wire();

    foreach (first_flit[i]) first_flit[i] = 8'($urandom);
    foreach (second_flit[i]) second_flit[i] = 8'h00;
    for (int b = 0; b < 12; b++) first_flit[b] = read_request.wire_bytes[b];
    first_flit[12] = 8'h33;
    malformed_expected = '0;
    for (int b = 0; b < 16; b++) malformed_expected[127-8*b-:8] = first_flit[12+b];
    for (int b = 0; b < 12; b++) second_flit[b] = completion.wire_bytes[b];
    expect_queue.push_back(read_request);
    expect_queue.push_back(completion);
    hold_queue.push_back(first_flit);
    hold_queue.push_back(second_flit);
    repeat (40) @(negedge clk);
    check(malformed_seen == reports_before + 1, "one malformed report for a bad type byte");
    check(expect_queue.size() == 0, "TLPs around the malformed one delivered");
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  task automatic wait_drained(string phase);
    longint start = cycle;
    while ((source_queue.size() != 0 || offered != null || active != null
            || expect_queue.size() != 0 || awaiting.size() != 0) && cycle - start < timeout_cycles) begin
      @(negedge clk);
    end
    check(expect_queue.size() == 0 && source_queue.size() == 0 && awaiting.size() == 0, $sformatf(
          "%s: every TLP delivered (%0d left)", phase, expect_queue.size()));
    repeat (40) @(negedge clk);
  endtask

  task automatic queue_tlps(int count, int large_share);
    for (int i = 0; i < count; i++) begin
      tb_tlp tlp = new();
      tlp.randomize_tlp(large_share);
      source_queue.push_back(tlp);
    end
  endtask

  initial begin
    automatic longint start_cycle = 0;
    int start_payload;
    int start_tlps;
    void'($value$plusargs("tlps=%d", tlp_total));
    transmit_enable   = 1'b0;
    training_enable   = 1'b0;
    training_set_tx   = '0;
    vector_beat_valid = 1'b0;
    vector_beat_start = 1'b0;
    vector_beat_index = '0;
    vector_beat_data  = '0;
    vector_wire_valid = 1'b0;
    vector_wire_start = 1'b0;
    vector_wire_beat  = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // Vectors alongside the loopback
    fork
      begin
        run_vectors();
        vectors_done = 1;
      end
    join_none

    // Training flits
    training_set_tx = ikr_training_set_t'(92'({$urandom, $urandom, $urandom}));
    training_set_tx.kind = TrainingTs1;
    transmit_enable = 1'b1;
    training_enable = 1'b1;
    repeat (40) @(negedge clk);
    training_enable = 1'b0;

    // Idle latency: one 512-byte write on an idle link
    repeat (20) @(negedge clk);
    begin
      automatic tb_tlp tlp = new();
      tlp.randomize_tlp(100);
      header_gap_percent = 0;
      source_queue.push_back(tlp);
      gap_percent = 0;
      first_header_cycle = -1;
      first_start_cycle = -1;
      first_burst_cycle = -1;
      first_sink_cycle = -1;
      wait_drained("idle write");
      $display("latency: header taken to first beat out %0d cycles",
               first_start_cycle - first_header_cycle);
      $display("latency: last beat in to flit burst %0d cycles, burst to header out %0d cycles",
               first_burst_cycle - first_beat3_cycle, first_sink_cycle - first_burst_cycle);

      // A read request on the idle link
      tlp = new();
      tlp.randomize_tlp(0);
      while (tlp.header.kind != KindMemRead) tlp.randomize_tlp(0);
      source_queue.push_back(tlp);
      first_header_cycle = -1;
      first_start_cycle  = -1;
      wait_drained("idle read request");
      $display("latency: read request header taken to first beat out %0d cycles",
               first_start_cycle - first_header_cycle);

      // A region closes only in the last cycle of a slot, so two short requests offered back to
      // back at each of the four slot phases share one payload flit at least once
      begin
        automatic int shared = 0;
        for (int phase = 0; phase < 4; phase++) begin
          automatic int flits_before = tx_payload_flits;
          while (cycle % 4 != phase) @(negedge clk);
          repeat (2) begin
            tlp = new();
            tlp.randomize_tlp(0);
            while (tlp.header.kind != KindMemRead) tlp.randomize_tlp(0);
            source_queue.push_back(tlp);
          end
          wait_drained("two short requests");
          check(tx_payload_flits - flits_before inside {1, 2}, $sformatf(
                "two short requests took %0d payload flits", tx_payload_flits - flits_before));
          if (tx_payload_flits - flits_before == 1) shared++;
        end
        check(shared != 0, "two short requests offered back to back never shared a flit");
      end

      // A 60-DW write whose last DW is zero leaves that DW alone in the next flit, which is
      // still a payload flit although its whole region is zero
      begin
        automatic int flits_before = tx_payload_flits;
        automatic int zero_before = tx_zero_payload_flits;
        automatic int payload_dwords = FlitTlpDwords - 2;
        tlp = new();
        tlp.randomize_tlp(100);
        tlp.header.address[63:32] = '0;
        tlp.header.length = 10'(payload_dwords);
        tlp.payload = new[4 * payload_dwords];
        foreach (tlp.payload[i]) begin
          tlp.payload[i] = (i < 4 * (payload_dwords - 1)) ? 8'($urandom_range(255, 1)) : 8'h00;
        end
        tlp.encode_wire();
        source_queue.push_back(tlp);
        wait_drained("write ending alone in a flit");
        check(tx_payload_flits - flits_before == 2, $sformatf(
              "60-DW write took %0d payload flits", tx_payload_flits - flits_before));
        check(tx_zero_payload_flits - zero_before == 1,
              "last zero DW of a write sent alone in a payload flit with a zero region");
      end
      header_gap_percent = 30;
    end

    // Clean throughput with back to back 512-byte writes
    gap_percent = 0;
    sink_ready_percent = 100;
    queue_tlps(60, 100);
    header_gap_percent = 0;
    start_cycle = cycle;
    start_payload = tx_payload_flits;
    start_tlps = sent_tlps;
    while (source_queue.size() != 0) @(negedge clk);
    $display("throughput: %0d payload flits in %0d cycles (%0d percent of flit slots)",
             tx_payload_flits - start_payload, cycle - start_cycle,
             100 * 4 * (tx_payload_flits - start_payload) / (cycle - start_cycle));
    check(4 * (tx_payload_flits - start_payload) * 100 >= 95 * (cycle - start_cycle - 16),
          "back to back 512-byte writes fill at least 95 percent of flit slots");
    wait_drained("throughput");
    header_gap_percent = 30;
    gap_percent = 10;
    sink_ready_percent = 85;

    // Mixed traffic with late beats, window limits and a noisy channel
    error_percent = 20;
    uncorrectable_percent = 5;
    late_beat_percent = 5;
    window_limit = 8;
    queue_tlps(tlp_total / 2, 40);
    fork
      begin
        repeat (3000) begin
          @(negedge clk);
          force_full = ($urandom_range(99) < 3) ? !force_full : force_full;
          if ($urandom_range(999) == 0) transmit_enable = !transmit_enable;
        end
        force_full = 0;
        transmit_enable = 1'b1;
      end
    join_none
    wait_drained("mixed small window");
    window_limit = 128;
    queue_tlps(tlp_total / 2, 20);
    wait_drained("mixed full window");

    // x4 and x2: a beat every second and fourth cycle, with pauses at flit boundaries
    pause_percent = 2;
    for (int period = 2; period <= 4; period *= 2) begin
      strobe_period = period;
      queue_tlps(tlp_total / 4, 30);
      wait_drained($sformatf("noisy with a beat every %0d cycles", period));
    end
    strobe_period = 1;
    pause_percent = 0;
    error_percent = 0;
    uncorrectable_percent = 0;
    late_beat_percent = 0;

    sink_ready_percent = 100;
    run_drain(40, 100, "512-byte writes");
    run_drain(120, 0, "64-byte completions");
    sink_ready_percent = 85;
    run_malformed();
    wait (vectors_done);

    check(tx_training_flits > 0 && tx_nop_flits > 0 && tx_payload_flits > 0,
          "every flit type sent");
    check(injected_correctable > 0 && rx_corrected > 0, "corrections exercised");
    check(injected_uncorrectable > 0 && resend_count > 0,
          "uncorrectable flits and resends exercised");
    $display("flits sent %0d (payload %0d, NOP %0d, training %0d), received good %0d, bad %0d",
             tx_flits, tx_payload_flits, tx_nop_flits, tx_training_flits, rx_good, rx_bad);
    $display("errors injected: correctable %0d, uncorrectable %0d; corrected %0d; resent flits %0d",
             injected_correctable, injected_uncorrectable, rx_corrected, resend_count);
    $display("TLPs sent %0d, received %0d; vectors clean %0d, damaged %0d", sent_tlps,
             received_tlps + 0, vector_clean, vector_damaged);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "flit unit test failed");
    $finish;
  end

  initial begin
    #(2 * 2000000);
    $display("FAIL: simulation time limit");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "flit unit test timed out");
  end

endmodule
