// Link partner: lanes, training, replay, acks and NAKs, credits, TLP packing and unpacking

typedef enum int {
  PartnerDetect,
  PartnerPolling,
  PartnerConfig,
  PartnerL0,
  PartnerRecoveryLock,
  PartnerRecoveryConfig
} ikr_partner_state_e;

// What a flit slot carried and why, as its sender knows it
typedef enum int {
  CauseNew,
  CauseSelective,
  CauseGoBack,
  CauseUnowed,
  CauseNopWindowFull,
  CauseNopBlocked,
  CauseNopFilling,
  CauseNopIdle,
  CauseNoFlit
} ikr_slot_cause_e;

// Flits and TLPs as the partner sees them, for functional coverage
// verilator lint_off DECLFILENAME
// verilator lint_off UNUSEDSIGNAL
virtual class ikr_partner_observer;
  pure virtual function void flit_seen(int unsigned port, ikr_flit_t flit,
                                       ikr_codeword_status_e status[FecCodewords]);
  pure virtual function void flit_lost(int unsigned port);
  pure virtual function void tlp_sent(int unsigned port, ikr_tlp tlp);
  pure virtual function void tlp_received(int unsigned port, ikr_tlp tlp);
endclass
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on DECLFILENAME

class ikr_link_partner;
  localparam int unsigned ClassCount = 3;
  localparam int unsigned SeqSpace = 256;
  localparam int unsigned TrainingBytes = 12;
  localparam int unsigned NakTimeoutUnmeasured = 800;
  localparam int unsigned NakTimeoutMargin = 64;
  localparam int unsigned AckTimeoutFloor = 1000;
  localparam int unsigned AckRoundTripUnmeasured = 400;
  localparam int unsigned AckTimeoutMargin = 64;

  string name;
  int unsigned port;
  bit fec_enable = 1'b1;
  ikr_partner_knobs knobs;
  ikr_channel rx_channel;
  ikr_channel tx_channel;
  ikr_partner_lanes lanes;
  ikr_completer completer;
  ikr_requester requester;
  ikr_partner_observer observer;

  // Training
  ikr_partner_state_e state = PartnerDetect;
  localparam int unsigned TsRun = 8;
  localparam int unsigned Ts2Sent = 16;
  localparam int unsigned Ts2TailFlits = 16;
  localparam int unsigned Ts2TailCycles = 448;
  localparam int unsigned LockStepCycles = 2048;
  localparam int unsigned DetectTestCycles = 16384;
  localparam int unsigned QuietCycles = 64;
  int unsigned ts_run;  // consecutive counted TS1 or TS2
  int unsigned ts2_run;  // consecutive counted TS2
  bit ts2_reached;
  bit ts2_counting;
  int unsigned ts2_sent;
  bit [7:0] link_number;
  bit [7:0] expected_link_number;  // PORT_IDENTITY.LINK_NUMBER of the design
  bit check_credit;  // compare the design's TS2 credits with expected_credit
  ikr_credit_t expected_credit[ClassCount];
  bit design_transmitting;
  bit trained_once;
  bit partner_seen_in_l0;  // good payload or NOP flit in L0 or recovery since detect
  int unsigned l0_ts2_count;  // good TS2 in L0 before the partner's first payload or NOP flit
  longint unsigned l0_entered;
  bit l0_flit_seen;
  ikr_training_set_t design_training;
  int unsigned l0_entries;
  int unsigned recovery_entries;
  int unsigned disabled_seen;
  longint unsigned now_cycle;
  longint unsigned lock_started;
  longint unsigned quiet_until;
  int unsigned failed_run;  // consecutive failed flits in L0
  int unsigned link_downs;
  int unsigned restarts;

  // Transmit side
  ikr_tlp tx_queue[ClassCount][$];
  bit [7:0] tx_stream[$];
  ikr_replay_tx replay_tx;
  int unsigned tlp_serial;

  // Design credits as seen by the partner
  ikr_credit_t design_initial[ClassCount];
  bit [HeaderCreditWidth-1:0] design_header_limit[ClassCount];
  bit [DataCreditWidth-1:0] design_data_limit[ClassCount];
  bit [HeaderCreditWidth-1:0] header_consumed[ClassCount];
  bit [DataCreditWidth-1:0] data_consumed[ClassCount];
  ikr_tlp first_overflow;  // first TLP sent past the design's credit, kept until a test clears it

  // Receive side
  ikr_replay_rx replay_rx;
  bit [7:0] rx_stream[$];
  int unsigned rx_need;
  bit [SeqWidth-1:0] frozen_ack;
  bit [SeqWidth-1:0] design_expected;  // E of the design, from its last good flit
  bit design_repeated;  // repeat NAK of that E seen
  bit design_go_back;  // go-back-N NAK of that E seen

  // Own advertised credits
  bit [HeaderCreditWidth-1:0] own_header_limit[ClassCount];
  bit [DataCreditWidth-1:0] own_data_limit[ClassCount];
  // Limits as last sent to the design, and what the design has sent against them. The totals
  // never wrap, because with an initial credit of 128 or more the difference of two 8-bit counts
  // cannot tell a design far behind the limit from one just past it.
  longint unsigned sent_header_total[ClassCount];
  longint unsigned sent_data_total[ClassCount];
  longint unsigned received_header_total[ClassCount];
  longint unsigned received_data_total[ClassCount];
  int unsigned update_class;

  // Logs and counters
  ikr_tlp received[$];
  int unsigned malformed_seen;
  int unsigned uncorrectable_flits;
  int unsigned corrected_flits;
  int unsigned duplicate_flits;
  int unsigned payload_flits_received;
  int unsigned payload_flits_sent;
  int unsigned resent_flits;
  int unsigned naks_sent;
  int unsigned naks_received;
  int unsigned credit_violations;
  int unsigned protocol_errors;
  ikr_slot_cause_e built_cause;  // of the last flit build_flit made

  // NAKs sent and NAKs taken from the design, with their cycles, kept while a test asks
  typedef struct {
    longint unsigned cycle;
    ikr_nak_kind_e   kind;
  } nak_record_t;
  bit keep_naks;
  nak_record_t naks_sent_log[$];
  nak_record_t naks_taken_log[$];

  function new(string name, int unsigned port, ikr_partner_knobs knobs, ikr_channel rx_channel,
               ikr_completer completer, ikr_requester requester);
    this.name = name;
    this.port = port;
    this.knobs = knobs;
    this.rx_channel = rx_channel;
    this.completer = completer;
    this.requester = requester;
    replay_tx = new();
    replay_rx = new();
    lanes = new(this, knobs);
    lanes.rx_channel = rx_channel;
    reset_link();
  endfunction

  function void set_tx_channel(ikr_channel channel);
    tx_channel = channel;
    lanes.tx_channel = channel;
  endfunction

  // Lane count of the width in use, 0 before the first lane test ends
  function int unsigned width();
    return ikr_width_lanes(lanes.choice.width);
  endfunction

  function int unsigned group();
    return int'(lanes.choice.group);
  endfunction

  function bit in_lane_test();
    return lanes.in_test;
  endfunction

  function int unsigned lane_test_count();
    return lanes.lane_tests;
  endfunction

  function int unsigned width_change_count();
    return lanes.width_changes;
  endfunction

  function void error(string what);
    protocol_errors++;
    ikr_model_error({name, ": ", what});
  endfunction

  // Sequence, replay and stream state from detect
  function void reset_link();
    state = PartnerDetect;
    reset_training();
    tx_stream.delete();
    replay_tx.reset();
    replay_rx.selective = knobs.selective;
    replay_rx.window = knobs.selective ? knobs.hold_flits : 1;
    replay_rx.reset();
    rx_stream.delete();
    rx_need = 0;
    clear_design_repeat();
    for (int c = 0; c < ClassCount; c++) begin
      header_consumed[c] = 0;
      data_consumed[c] = 0;
      own_header_limit[c] = knobs.own_credit[c].header;
      own_data_limit[c] = knobs.own_credit[c].data;
      sent_header_total[c] = own_header_limit[c];
      sent_data_total[c] = own_data_limit[c];
      received_header_total[c] = 0;
      received_data_total[c] = 0;
    end
  endfunction

  function bit transmitting();
    return state != PartnerDetect;
  endfunction

  function bit link_up();
    return state == PartnerL0;
  endfunction

  // ---------------------------------------------------------------------------
  // Queues toward the design
  // ---------------------------------------------------------------------------
  function void send(ikr_tlp tlp);
    tlp.serial = tlp_serial++;
    tx_queue[int'(tlp.tlp_class())].push_back(tlp);
  endfunction

  function int unsigned queued();
    int unsigned count;
    count = tx_stream.size();
    for (int c = 0; c < ClassCount; c++) count += tx_queue[c].size();
    return count;
  endfunction

  function bit idle();
    return queued() == 0 && replay_tx.unacked() == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  function bit has_credit(ikr_tlp tlp);
    return knobs.ignore_credits || within_credit(tlp);
  endfunction

  function bit within_credit(ikr_tlp tlp);
    int c;
    bit [HeaderCreditWidth-1:0] header_room;
    bit [DataCreditWidth-1:0] data_room;
    c = int'(tlp.tlp_class());
    header_room = design_header_limit[c] - header_consumed[c];
    data_room = design_data_limit[c] - data_consumed[c];
    if (design_initial[c].header != 0 && header_room == 0) return 1'b0;
    if (design_initial[c].data != 0 && int'(data_room) < int'(tlp.data_units())) return 1'b0;
    return 1'b1;
  endfunction

  function void consume_credit(ikr_tlp tlp);
    int c;
    c = int'(tlp.tlp_class());
    header_consumed[c] += 1;
    data_consumed[c] += DataCreditWidth'(tlp.data_units());
  endfunction

  function void take_credit_update(ikr_link_control_t control);
    int c;
    bit [HeaderCreditWidth-1:0] header_step;
    bit [DataCreditWidth-1:0] data_step;
    if (control.credit_class == ClassNone) return;
    c = int'(control.credit_class);
    header_step = control.header_limit - design_header_limit[c];
    data_step = control.data_limit - design_data_limit[c];
    if (design_initial[c].header != 0 && header_step <= design_initial[c].header)
      design_header_limit[c] = control.header_limit;
    if (design_initial[c].data != 0 && data_step <= design_initial[c].data)
      design_data_limit[c] = control.data_limit;
  endfunction

  // The design may send only against limits this side has put on the wire
  function void check_design_credit(ikr_tlp tlp);
    int c = int'(tlp.tlp_class());
    received_header_total[c] += 1;
    received_data_total[c] += tlp.data_units();
    if (knobs.own_credit[c].header != 0 && received_header_total[c] > sent_header_total[c])
      error($sformatf("design sent header %0d of class %0d past the sent limit %0d",
                      received_header_total[c], c, sent_header_total[c]));
    if (knobs.own_credit[c].data != 0 && received_data_total[c] > sent_data_total[c])
      error($sformatf("design sent data unit %0d of class %0d past the sent limit %0d",
                      received_data_total[c], c, sent_data_total[c]));
  endfunction

  // A sane limit lies between the count received and one field's span above it, which places
  // the 8-bit or 12-bit value on the totals
  function void note_sent_limit(int c, ikr_link_control_t control);
    sent_header_total[c] = received_header_total[c]
        + HeaderCreditWidth'(control.header_limit - received_headers(c));
    sent_data_total[c] = received_data_total[c]
        + DataCreditWidth'(control.data_limit - received_data(c));
  endfunction

  // Counts received, in the width of the credit fields
  function bit [HeaderCreditWidth-1:0] received_headers(int c);
    return HeaderCreditWidth'(received_header_total[c]);
  endfunction

  function bit [DataCreditWidth-1:0] received_data(int c);
    return DataCreditWidth'(received_data_total[c]);
  endfunction

  // Credits return as soon as a TLP is taken, unless withheld
  function void release_credit(ikr_tlp tlp);
    int c;
    if (knobs.withhold_credits) return;
    c = int'(tlp.tlp_class());
    own_header_limit[c] += 1;
    own_data_limit[c] += DataCreditWidth'(tlp.data_units());
  endfunction

  // ---------------------------------------------------------------------------
  // Transmit
  // ---------------------------------------------------------------------------
  // Oldest TLP with credits; no request or completion passes an older posted write
  function ikr_tlp pick_tlp();
    int best;
    best = -1;
    for (int c = 0; c < ClassCount; c++) begin
      if (tx_queue[c].size() == 0) continue;
      if (c != int'(ClassPosted) && tx_queue[ClassPosted].size() != 0 &&
          tx_queue[ClassPosted][0].serial < tx_queue[c][0].serial)
        continue;
      if (!has_credit(tx_queue[c][0])) continue;
      if (best < 0 || tx_queue[c][0].serial < tx_queue[best][0].serial) best = c;
    end
    if (best < 0) return null;
    return tx_queue[best].pop_front();
  endfunction

  function bit window_full();
    return replay_tx.unacked() >= knobs.replay_window;
  endfunction

  // Fill a TLP region from the stream; returns 0 when nothing was placed
  function bit pack_region(ref ikr_flit_t flit);
    int unsigned position;
    ikr_tlp tlp;
    ikr_bytes_t bytes;
    position = 0;

    while (position < FlitTlpBytes) begin
      if (tx_stream.size() == 0) begin
        tlp = pick_tlp();
        if (tlp == null) break;
        if (first_overflow == null && !within_credit(tlp)) first_overflow = tlp;
        consume_credit(tlp);
        if ($urandom_range(9999) < knobs.malformed_rate) tlp.raw_type = 8'h7F;
        if (observer != null) observer.tlp_sent(port, tlp);
        bytes = tlp.to_bytes();
        foreach (bytes[i]) tx_stream.push_back(bytes[i]);
      end
      flit[position] = tx_stream.pop_front();
      position++;
    end
    return position != 0;
  endfunction



  function ikr_link_control_t control_fields(longint unsigned now);
    ikr_link_control_t control;
    control = '0;
    control.ack = knobs.freeze_acks ? frozen_ack : replay_rx.expected - 1;
    if (!knobs.freeze_acks) frozen_ack = control.ack;

    // NAK: go-back-N first, then the oldest pending sequence
    replay_rx.select_nak(control.nak_kind, control.nak_offset, now);
    // Repeats apart, so that selective and go-back-N NAKs still match the design's replays
    if (control.nak_kind inside {NakSelective, NakGoBackN}) naks_sent++;
    if (control.nak_kind != NakNone && keep_naks)
      naks_sent_log.push_back('{cycle: now, kind: control.nak_kind});
    if (control.nak_kind == ikr_flit_codec::NakRepeat)
      $display("%0t %s: repeat NAK of %0d", $time, name, replay_rx.expected);

    // Credit update, rotating over finite classes
    control.credit_class = ClassNone;
    for (int i = 0; i < ClassCount; i++) begin
      update_class = (update_class + 1) % ClassCount;
      if (knobs.own_credit[update_class] != 0) begin
        control.credit_class = ikr_class_e'(update_class);
        control.header_limit = own_header_limit[update_class];
        control.data_limit   = own_data_limit[update_class];
        note_sent_limit(update_class, control);
        break;
      end
    end
    return control;
  endfunction

  function void training_flit(ref ikr_flit_t flit, input ikr_training_kind_e kind);
    ikr_training_set_t set;
    bit [8*TrainingBytes-1:0] value;
    ikr_link_control_t control;
    set = '0;
    set.kind = kind;
    set.link_number = link_number;
    set.lane_count = 8'(width());
    set.control.from_detect = state inside {PartnerPolling, PartnerConfig};
    set.posted = knobs.own_credit[ClassPosted];
    set.non_posted = knobs.own_credit[ClassNonPosted];
    set.completion = knobs.own_credit[ClassCpl];
    value = {set, 4'b0000};
    for (int i = 0; i < TrainingBytes; i++) flit[i] = value[8*TrainingBytes-1-8*i-:8];
    control = '0;
    control.flit_type = FlitTraining;
    ikr_flit_codec::put_control(flit, control);
  endfunction

  // Next flit for the wire: training, resend, new payload or NOP
  function ikr_flit_t build_flit(longint unsigned now);
    ikr_flit_t flit;
    ikr_link_control_t control;
    int sequence_number;
    bit [SeqWidth-1:0] resend_sequence;
    bit payload;
    for (int i = 0; i < FlitBytes; i++) flit[i] = 8'd0;
    poll(now);

    if (state == PartnerL0 && knobs.send_training_in_l0) begin
      knobs.send_training_in_l0 = 0;
      start_recovery();
    end
    if (state != PartnerL0) begin
      if (state inside {PartnerConfig, PartnerRecoveryConfig}) begin
        training_flit(flit, TrainingTs2);
        if (ts2_counting) ts2_sent++;
        if (ts2_reached && ts2_sent >= Ts2Sent) enter_l0(now);
      end else training_flit(flit, TrainingTs1);
      ikr_flit_codec::encode(flit, fec_enable);
      built_cause = CauseNoFlit;
      return flit;
    end

    // Resend first, then a new payload flit, else a NOP
    payload = 0;
    if (replay_tx.next_resend(resend_sequence)) begin
      flit = replay_tx.replay[int'(resend_sequence)];
      sequence_number = int'(resend_sequence);
      payload = 1;
      resent_flits++;
      built_cause = replay_tx.last_selective ? CauseSelective : CauseGoBack;
    end else if (!window_full() && pack_region(flit)) begin
      sequence_number = int'(replay_tx.store(flit, now));
      payload = 1;
      payload_flits_sent++;
      built_cause = CauseNew;
    end else if (window_full()) built_cause = CauseNopWindowFull;
    else if (queued() != 0) built_cause = CauseNopBlocked;
    else built_cause = CauseNopIdle;

    control = control_fields(now);
    control.flit_type = payload ? FlitPayload : FlitNop;
    control.sequence_number = payload ? SeqWidth'(sequence_number) : replay_tx.next;
    if (!payload) for (int i = 0; i < FlitTlpBytes; i++) flit[i] = 8'd0;
    ikr_flit_codec::put_control(flit, control);
    ikr_flit_codec::encode(flit, fec_enable);
    return flit;
  endfunction

  // A fixed timeout from the knob, else the round trip, the longest resend wait and 64 cycles.
  // Until the first sample after an entry to L0 the automatic timeout is 800 cycles at x8, and
  // longer by the slower resends at x4 and x2.
  function int unsigned nak_timeout();
    if (knobs.nak_timeout != 0) return knobs.nak_timeout;
    if (replay_tx.round_trip == 0)
      return NakTimeoutUnmeasured + timer_hold_flits() * (flit_cycles() - FlitBeats);
    return replay_tx.round_trip + resend_wait() + NakTimeoutMargin;
  endfunction

  // The resends of one burst queued ahead of a resend, one hold buffer of flits
  function int unsigned resend_wait();
    return timer_hold_flits() * flit_cycles();
  endfunction

  function int unsigned timer_hold_flits();
    return knobs.timer_hold_flits != 0 ? knobs.timer_hold_flits : replay_rx.window;
  endfunction

  // A fixed timeout from the knob, else the larger of 1,000 cycles and the round trip plus the NAK
  // timeout plus 64, with a round trip of 400 until the first sample
  function int unsigned ack_timeout();
    int unsigned round_trip;
    int unsigned timeout;
    if (knobs.ack_timeout != 0) return knobs.ack_timeout;
    round_trip = replay_tx.round_trip != 0 ? replay_tx.round_trip : AckRoundTripUnmeasured;
    timeout = round_trip + nak_timeout() + AckTimeoutMargin;
    return timeout > AckTimeoutFloor ? timeout : AckTimeoutFloor;
  endfunction

  function int unsigned flit_cycles();
    return ikr_flit_cycles(lanes.choice.width);
  endfunction

  // Timers and completions that fell due
  function void poll(longint unsigned now);
    ikr_tlp tlp;
    if (completer != null && knobs.flood_completions != 0 && state == PartnerL0) begin
      completer.flood(knobs.flood_completions, knobs.flood_requester_id, now);
      knobs.flood_completions = 0;
    end
    if (completer != null) while (completer.pop_due(now, tlp)) send(tlp);
    if (requester != null) while (requester.pop_due(now, tlp)) send(tlp);
    if (state != PartnerL0) return;

    replay_tx.check_timer(now, ack_timeout());
    replay_rx.check_timer(now, nak_timeout());
    replay_rx.check_repeat(now, knobs.nak_repeat);
  endfunction

  // ---------------------------------------------------------------------------
  // Receive
  // ---------------------------------------------------------------------------
  function void receive_due(longint unsigned now);
    ikr_flit_t flit;
    while (rx_channel.pop(now, flit)) if (!lanes.in_test) receive_flit(flit, now);
  endfunction

  function void receive_flit(ikr_flit_t flit, longint unsigned now);
    ikr_codeword_status_e status[FecCodewords];
    ikr_link_control_t control;
    ikr_flit_t sent;
    int unsigned positions[$];
    sent = flit;
    if (!ikr_flit_codec::decode(flit, fec_enable, status)) begin
      uncorrectable_flits++;
      if (observer != null) observer.flit_lost(port);
      break_runs();
      failed_run++;
      if (state == PartnerL0 && knobs.recovery_run != 0 && failed_run >= knobs.recovery_run)
        start_recovery(lanes.run_recovery(now));
      return;
    end
    failed_run = 0;
    foreach (status[i]) if (status[i] == CodewordCorrected) corrected_flits++;
    for (int i = 0; i < FlitBytes; i++) if (sent[i] != flit[i]) positions.push_back(i);
    if (positions.size() != 0) lanes.corrected(positions, now);
    if (observer != null) observer.flit_seen(port, flit, status);
    control = ikr_flit_codec::get_control(flit);

    if (control.flit_type == FlitTraining) begin
      receive_training(flit, now);
      return;
    end
    break_runs();
    if (control.flit_type inside {FlitPayload, FlitNop}) partner_in_l0();
    if (state != PartnerL0) return;
    if (control.flit_type == FlitReserved) begin
      error("reserved flit type");
      return;
    end

    check_flit(flit, control);
    replay_tx.take_control(control, now);
    check_repeat_nak(control);
    naks_received += control.nak_kind != NakNone;
    if (control.nak_kind != NakNone && keep_naks)
      naks_taken_log.push_back('{cycle: now, kind: control.nak_kind});
    take_credit_update(control);
    if (control.flit_type == FlitPayload) begin
      ikr_flit_t deliver[$];
      replay_rx.payload(control.sequence_number, flit, now, deliver);
      foreach (deliver[i]) begin
        ikr_flit_t region;
        region = deliver[i];
        payload_flits_received++;
        unpack_region(region, now);
      end
    end else replay_rx.nop(control.sequence_number);
  endfunction

  // NOP and payload flits: region contents, sequence and reserved fields
  function void check_flit(const ref ikr_flit_t flit, input ikr_link_control_t control);
    bit [SeqWidth-1:0] ahead;
    bit empty;
    empty = 1;
    for (int i = 0; i < FlitTlpBytes; i++) if (flit[i] != 0) empty = 0;
    if (control.reserved != 0) error("link control reserved bit set");
    if (control.nak_kind == NakGoBackN && control.nak_offset != 0)
      error($sformatf("go-back-N NAK with offset %0d", control.nak_offset));
    if (control.nak_kind == ikr_flit_codec::NakRepeat && control.nak_offset != 0)
      error($sformatf("repeat NAK with offset %0d", control.nak_offset));
    if (control.credit_class == ClassCpl && (control.header_limit != 0 || control.data_limit != 0))
      error($sformatf(
            "completion credit update %0d/%0d, infinite class carries zero",
            control.header_limit,
            control.data_limit
            ));
    ahead = control.sequence_number - replay_rx.expected;
    if (control.flit_type == FlitNop) begin
      if (!empty) error("NOP flit with a nonzero TLP region");
      if (ahead > 128)
        error($sformatf(
              "NOP carries S = %0d behind E = %0d", control.sequence_number, replay_rx.expected));
    end
  endfunction

  // A repeat NAK from the design names E, the partner's oldest unacked flit, once per value of E
  // and never in go-back-N. Checked after the ack of the same flit has moved A.
  function void check_repeat_nak(ikr_link_control_t control);
    bit [SeqWidth-1:0] design_next;
    bit [SeqWidth-1:0] repeated_sequence;
    design_next = control.ack + 1;
    if (design_next != design_expected) begin
      design_expected = design_next;
      clear_design_repeat();
    end
    if (control.nak_kind == NakGoBackN) design_go_back = 1;
    if (control.nak_kind != ikr_flit_codec::NakRepeat) return;
    repeated_sequence = design_next + SeqWidth'(control.nak_offset);
    if (!replay_tx.in_window(repeated_sequence) || repeated_sequence != replay_tx.acked)
      error($sformatf(
            "repeat NAK of %0d, the partner's oldest unacked flit is %0d of [%0d, %0d)",
            repeated_sequence,
            replay_tx.acked,
            replay_tx.acked,
            replay_tx.next
            ));
    if (design_repeated) error($sformatf("second repeat NAK of E = %0d", design_next));
    if (design_go_back)
      error($sformatf("repeat NAK of E = %0d after its go-back-N NAK", design_next));
    design_repeated = 1;
    $display("%0t %s: repeat NAK of %0d from the design, %0d taken and %0d ignored so far", $time,
             name, repeated_sequence, replay_tx.repeats_taken, replay_tx.repeats_ignored);
  endfunction

  function void clear_design_repeat();
    design_repeated = 0;
    design_go_back  = 0;
  endfunction

  function void break_runs();
    ts_run  = 0;
    ts2_run = 0;
  endfunction

  // Polling and config from detect, lock and config steps in recovery
  function void receive_training(const ref ikr_flit_t flit, input longint unsigned now);
    ikr_training_set_t set;
    bit [8*TrainingBytes-1:0] value;
    bit counted;
    bit restarted;
    for (int i = 0; i < TrainingBytes; i++) value = {value[8*TrainingBytes-9:0], flit[i]};
    set = ikr_training_set_t'(value[8*TrainingBytes-1:4]);
    check_training(flit, set);

    // From detect means nothing until the partner has been seen in L0, and a restart after that
    restarted = partner_seen_in_l0 && set.control.from_detect &&
        state inside {PartnerL0, PartnerRecoveryLock, PartnerRecoveryConfig};

    // A TS2 in L0 is normally the tail of the other side's training. One later than 16 flit times
    // and 448 cycles, before its first payload or NOP flit, shows the other side stuck in its
    // config step, and the TS2 acts as a TS1.
    if (state == PartnerL0 && set.kind == TrainingTs2 && !restarted) begin
      if (l0_flit_seen) return;
      l0_ts2_count++;
      if (now - l0_entered <= Ts2TailFlits * ikr_flit_cycles(lanes.choice.width) + Ts2TailCycles)
        return;
    end

    // Disable or a restart from detect takes the link down
    if (set.control.disable_link) begin
      disabled_seen++;
      if (state != PartnerPolling) link_lost();
      return;
    end
    if (restarted) begin
      link_lost();
      return;
    end
    if (state == PartnerL0) begin
      start_recovery();
      return;
    end

    counted = set.lane_count == 8'(width()) && !set.control.hot_reset &&
        (state == PartnerPolling || set.link_number == link_number);
    if (!counted) begin
      break_runs();
      return;
    end
    ts_run++;
    if (set.kind == TrainingTs2) ts2_run++;
    else ts2_run = 0;

    unique case (state)
      PartnerPolling, PartnerRecoveryLock:
      if (ts_run >= TsRun) begin
        if (state == PartnerPolling) link_number = set.link_number;
        state = state == PartnerPolling ? PartnerConfig : PartnerRecoveryConfig;
        ts2_run = 0;
        ts2_sent = 0;
        ts2_counting = 0;
        ts2_reached = 0;
      end
      PartnerConfig, PartnerRecoveryConfig: begin
        if (set.kind == TrainingTs2) ts2_counting = 1;
        if (ts2_run >= TsRun && !ts2_reached) begin
          ts2_reached = 1;
          if (state == PartnerConfig) design_training = set;
        end
      end
      default: ;
    endcase
  endfunction

  // Training flit fields as the link chapter gives them
  function void check_training(const ref ikr_flit_t flit, input ikr_training_set_t set);
    ikr_link_control_t control;
    control = ikr_flit_codec::get_control(flit);
    if (!(set.kind inside {TrainingTs1, TrainingTs2}))
      error($sformatf("training set of kind %02h", set.kind));
    if (!(set.lane_count inside {8'd2, 8'd4, 8'd8}))
      error($sformatf("training lane count %0d", set.lane_count));
    if (set.control.hot_reset || set.control.reserved != 0)
      error($sformatf("training control bits %08b", set.control));
    if (set.link_number != expected_link_number)
      error(
          $sformatf(
          "training link number %0d, PORT_IDENTITY gives %0d", set.link_number, expected_link_number
          ));
    if (check_credit && set.kind == TrainingTs2 && !set.control.disable_link && set.control.from_detect &&
        (set.posted != expected_credit[ClassPosted] || set.non_posted != expected_credit[ClassNonPosted] ||
         set.completion != expected_credit[ClassCpl]))
      error($sformatf(
            "TS2 credits P %0d/%0d NP %0d/%0d Cpl %0d/%0d",
            set.posted.header,
            set.posted.data,
            set.non_posted.header,
            set.non_posted.data,
            set.completion.header,
            set.completion.data
            ));
    for (int i = TrainingBytes; i < FlitTlpBytes; i++)
    if (flit[i] != 0) begin
      error($sformatf("training flit byte %0d is %02h", i, flit[i]));
      break;
    end
    if (control.sequence_number != 0 || control.ack != 0 || control.nak_kind != NakNone ||
        control.nak_offset != 0 || control.credit_class != ClassPosted || control.header_limit != 0 ||
        control.data_limit != 0 || control.reserved != 0)
      error($sformatf("training flit link control %012h", control));
  endfunction

  // A good payload or NOP flit: the other side is in L0
  function void partner_in_l0();
    if (state inside {PartnerL0, PartnerRecoveryLock, PartnerRecoveryConfig})
      partner_seen_in_l0 = 1;
    if (state == PartnerL0) l0_flit_seen = 1;

    // Back to the lock step without a new recovery, so the TS1 take the other side into recovery
    if (state == PartnerRecoveryConfig && !ts2_reached) begin
      state = PartnerRecoveryLock;
      reset_training();
      lock_started = now_cycle;
    end
  endfunction

  // Every recovery begins with a lane test
  function void start_recovery(bit long_request = 0);
    recovery_entries++;
    replay_tx.abandon_sample();
    state = PartnerRecoveryLock;
    reset_training();
    failed_run = 0;
    lanes.start_test(0, long_request, now_cycle);
  endfunction

  function void enter_l0(longint unsigned now);
    bit from_detect;
    from_detect = state == PartnerConfig;
    state = PartnerL0;
    l0_entries++;
    trained_once = 1;
    l0_ts2_count = 0;
    l0_entered   = now;
    l0_flit_seen = 0;
    failed_run   = 0;
    lanes.entered_l0(now);
    replay_tx.ack_progress = now;
    if (from_detect) begin
      design_initial[ClassPosted] = design_training.posted;
      design_initial[ClassNonPosted] = design_training.non_posted;
      design_initial[ClassCpl] = design_training.completion;
      for (int c = 0; c < ClassCount; c++) begin
        design_header_limit[c] = design_initial[c].header;
        design_data_limit[c] = design_initial[c].data;
        header_consumed[c] = 0;
        data_consumed[c] = 0;
      end
    end
    // Recovery keeps A, S and E, drops what was held and resends from A
    replay_tx.restart_round_trip();
    replay_rx.recovery_clear();
    clear_design_repeat();
    if (replay_tx.unacked() != 0) replay_tx.go_back_from(replay_tx.acked);
  endfunction







  // TLP delineation over the DW stream of payload flits
  function void unpack_region(const ref ikr_flit_t flit, input longint unsigned now);
    int unsigned position;
    int unsigned header;
    int unsigned take;
    ikr_tlp_kind_e kind;
    bit [LengthWidth-1:0] length;
    position = 0;

    // A region may hold only payload bytes of a TLP carried over, and those can all be zero, so
    // the rule of at least one TLP DW is checked on the stream in order, not on the raw region.
    if (rx_need == 0 && flit[0] == 8'h00)
      error($sformatf("payload flit %0d of the stream holds no TLP", payload_flits_received));

    while (position < FlitTlpBytes) begin
      if (rx_need == 0) begin
        if (flit[position] == 8'h00) break;
        length = {flit[position+2][1:0], flit[position+3]};
        if (!ikr_tlp::header_size_of(
                flit[position], header, kind
            ) || (ikr_kind_has_data(
                kind
            ) && (length == 0 || length > LengthWidth'(ikr_tlp::MaxPayloadDwords)))) begin
          malformed_seen++;
          error($sformatf(
                "malformed TLP from the design, type %02h length %0d", flit[position], length));
          break;
        end
        rx_need = header + (ikr_kind_has_data(kind) ? 4 * int'(length) : 0);
        rx_stream.delete();
      end
      take = rx_need - rx_stream.size();
      if (take > FlitTlpBytes - position) take = FlitTlpBytes - position;
      for (int unsigned i = 0; i < take; i++) rx_stream.push_back(flit[position+i]);
      position += take;
      if (rx_stream.size() == rx_need) begin
        deliver(now);
        rx_need = 0;
      end
    end
  endfunction

  function void deliver(longint unsigned now);
    ikr_tlp tlp;
    int unsigned consumed;
    ikr_bytes_t bytes;
    bytes = rx_stream;
    void'(ikr_tlp::parse(bytes, 0, tlp, consumed));
    received.push_back(tlp);
    if (observer != null) observer.tlp_received(port, tlp);
    check_design_credit(tlp);
    release_credit(tlp);

    // Byte enables against rule M7, dropped as the receive checker would
    if (!byte_enables_legal(tlp)) begin
      malformed_seen++;
      error($sformatf("malformed TLP from the design, byte enables break M7: %s", tlp.describe()));
      return;
    end

    if (tlp.kind inside {KindCpl, KindCplData}) begin
      if (requester != null) requester.take_completion(tlp, now);
    end else if (completer != null) completer.take_request(tlp, now);
  endfunction

  // Requests only: length 1 leaves the last enables zero, length 2 needs both nonzero, and a
  // longer TLP enables one contiguous run of bytes
  static function bit byte_enables_legal(ikr_tlp tlp);
    if (tlp.kind inside {KindCpl, KindCplData}) return 1'b1;
    if (tlp.length == 1) return tlp.last_be == 4'h0;
    if (tlp.first_be == 4'h0 || tlp.last_be == 4'h0) return 1'b0;
    if (tlp.length == 2) return 1'b1;
    return tlp.first_be inside {4'hF, 4'hE, 4'hC, 4'h8} &&
        tlp.last_be inside {4'h1, 4'h3, 4'h7, 4'hF};
  endfunction

  // ---------------------------------------------------------------------------
  // Link events from the PHY
  // ---------------------------------------------------------------------------
  // The design's transmitter left or entered electrical idle
  function void design_activity(bit active);
    if (active == design_transmitting) return;
    design_transmitting = active;
    if (!active) link_lost();
    else if (state == PartnerDetect) train_from_detect();
  endfunction

  function void train_from_detect();
    state = PartnerPolling;
    reset_training();
    lanes.start_test(1, 0, now_cycle);
  endfunction

  // Detect quiet: nothing sent for a while, then training from detect again
  function void go_quiet();
    trained_once = 0;
    partner_seen_in_l0 = 0;
    reset_link();
    lanes.stop_test();
    state = PartnerDetect;
    quiet_until = now_cycle + QuietCycles;
  endfunction

  // ---------------------------------------------------------------------------
  // Lanes, every cycle
  // ---------------------------------------------------------------------------
  function ikr_lane_cycle_t transmit_cycle(longint unsigned now, bit gap);
    return lanes.transmit(now, gap);
  endfunction

  function void receive_cycle(const ref ikr_lane_view_t view, input longint unsigned now);
    now_cycle = now;
    lanes.receive(view, now);
    timers(now);
  endfunction

  function void timers(longint unsigned now);
    if (knobs.restart_at != 0 && now >= knobs.restart_at) begin
      knobs.restart_at = 0;
      restarts++;
      link_lost();
    end
    if (state == PartnerDetect) begin
      if (design_transmitting && now >= quiet_until) train_from_detect();
      return;
    end
    if (lanes.in_test) begin
      if (lanes.test_from_detect && now - lanes.test_started >= DetectTestCycles) go_quiet();
      return;
    end
    if (state inside {PartnerPolling, PartnerRecoveryLock} && now - lock_started >= LockStepCycles) begin
      reset_training();
      lanes.start_test(state == PartnerPolling, 0, now);
    end
    if (state == PartnerL0 && knobs.start_lane_test) begin
      knobs.start_lane_test = 0;
      start_recovery();
    end
    lanes.repair_step(now);
  endfunction

  function void lane_test_done(longint unsigned now);
    reset_training();
    lock_started = now;
  endfunction

  function void lane_test_failed(bit from_detect);
    if (!from_detect) link_downs++;
    go_quiet();
  endfunction

  // A good LT1 on an active lane: the design began a lane test
  function void lane_test_seen(longint unsigned now);
    case (state)
      PartnerL0: start_recovery();
      PartnerPolling, PartnerConfig: train_from_detect();
      PartnerRecoveryLock, PartnerRecoveryConfig: begin
        state = PartnerRecoveryLock;
        reset_training();
        lanes.start_test(0, 0, now);
      end
      default: ;
    endcase
  endfunction

  function void lanes_some_lost(longint unsigned now);
    lane_test_seen(now);
  endfunction

  function void lanes_all_lost(longint unsigned now);
    link_downs++;
    go_quiet();
  endfunction

  function void lane_marked(longint unsigned now);
    if (state == PartnerL0) start_recovery();
  endfunction

  function void repair_due(longint unsigned now);
    if (state == PartnerL0) start_recovery();
  endfunction

  function void reset_training();
    ts_run = 0;
    ts2_run = 0;
    ts2_reached = 0;
    ts2_counting = 0;
    ts2_sent = 0;
  endfunction

  // Back to detect: sequence, replay and stream state start again
  function void link_lost();
    trained_once = 0;
    partner_seen_in_l0 = 0;
    reset_link();
    if (design_transmitting) train_from_detect();
  endfunction
endclass
