// Replay, FEC and recovery tests

typedef enum int {
  MatchAny,
  MatchPayload,
  MatchNop,
  MatchGoBackNak,
  MatchCreditUpdate
} ikr_fault_match_e;

typedef enum int {
  CopyAny,
  CopyFirst,
  CopyResent
} ikr_fault_copy_e;

typedef enum int {
  ActCorrupt,
  ActCorrect,
  ActHold,
  ActSwap,
  ActDelay,
  ActRewrite,
  ActForge
} ikr_fault_action_e;

typedef enum int {
  AckKeep,
  AckSet,
  AckClamp,
  AckRepeatLast,
  AckStale
} ikr_ack_mode_e;

// One fault on one direction of one port, applied to flits as they enter the channel
class ikr_fault_rule;
  localparam bit Upstream = 1'b0;  // partner to design
  localparam bit Downstream = 1'b1;  // design to partner

  int port;
  bit direction;
  ikr_fault_match_e match = MatchAny;
  ikr_fault_copy_e copy = CopyAny;
  bit match_sequence;
  bit [SeqWidth-1:0] sequence_number;
  bit when_idle;  // only a flit after which the partner has nothing left to pack
  ikr_class_e credit_class = ClassPosted;
  int unsigned every = 1;  // act on one candidate in every
  int unsigned phase;
  int unsigned count = 1;
  bit enabled = 1'b1;
  ikr_fault_rule behind;  // act only on flits after this rule is done
  ikr_fault_rule follow;  // act only on the sequences that rule hit

  ikr_fault_action_e action = ActCorrupt;
  int unsigned delay_cycles;
  int unsigned pattern_bytes[$][$];  // ActCorrect, one pattern per hit
  bit [7:0] pattern_values[$][$];
  ikr_ack_mode_e ack_mode = AckKeep;
  bit [SeqWidth-1:0] ack_value;
  bit [SeqWidth-1:0] ack_back;
  bit rewrite_nak;
  ikr_nak_kind_e nak_kind;
  bit [NakOffsetWidth-1:0] nak_offset;
  bit [HeaderCreditWidth-1:0] forge_header;  // ActForge
  bit [DataCreditWidth-1:0] forge_data;

  // State
  int unsigned hits;
  int unsigned payload_damaged;  // payload flits an ActCorrect pattern left uncorrectable
  int unsigned candidates;
  longint unsigned last_flit;
  longint unsigned hit_cycle;
  bit [SeqWidth-1:0] hit_sequences[$];
  ikr_channel::entry_t held[$];
  bit swap_pending;
  bit limit_known;
  bit [HeaderCreditWidth-1:0] last_limit;

  function new(int rule_port, bit rule_direction, ikr_fault_action_e rule_action);
    port = rule_port;
    direction = rule_direction;
    action = rule_action;
  endfunction

  function bit done();
    return hits >= count;
  endfunction

  function void on_sequence(bit [SeqWidth-1:0] value, ikr_fault_copy_e which = CopyAny);
    match = MatchPayload;
    match_sequence = 1;
    sequence_number = value;
    copy = which;
  endfunction
endclass

// One flit as its sender handed it to the channel
typedef struct {
  longint unsigned pushed;
  longint unsigned due;
  bit good;
  bit lost;
  bit resent;
  ikr_link_control_t control;
} ikr_wire_event_t;

class ikr_tests_replay extends ikr_tests_perf;
  localparam bit Upstream = ikr_fault_rule::Upstream;
  localparam bit Downstream = ikr_fault_rule::Downstream;
  localparam bit [15:0] PortAckTimeout = 16'h014;
  localparam bit [15:0] PortSequence = 16'h03C;
  localparam int unsigned CountFec = 11;
  localparam int unsigned CountUncorrectable = 12;
  localparam int unsigned CountReplay = 13;
  localparam int unsigned CountReplayStall = 15;
  localparam int unsigned OneFlitBytes = FlitTlpBytes - 12;  // MWr32 payload filling one region
  localparam int unsigned LinkStateRecovery = 4;
  localparam int unsigned LinkStateL0 = 3;
  localparam int unsigned PartnerAckTimeout = 5000;
  localparam int unsigned Forever = 32'hFFFF_FFFF;

  ikr_fault_rule rules[$];
  ikr_wire_event_t trace[PortCount][2][$];
  int unsigned seen[PortCount][2];
  longint unsigned flit_index[PortCount][2];
  bit [SeqWidth-1:0] top[PortCount][2];
  bit top_valid[PortCount][2];
  bit [SeqWidth-1:0] last_ack[PortCount][2];
  bit [SeqWidth-1:0] partner_acked[PortCount];  // A of the partner, from the port's acks
  int unsigned stale_acks[PortCount];
  int unsigned stale_naks[PortCount];
  bit tapping;
  int unsigned write_slot[PortCount];

  function new(ikr_env env);
    super.new(env);
  endfunction

  // ---------------------------------------------------------------------------
  // Wire tap: log every flit and apply the fault rules
  // ---------------------------------------------------------------------------
  function longint unsigned now();
    return env.phy[0].cycle;
  endfunction

  function ikr_channel channel_of(int port, bit direction);
    return direction == Downstream ? env.downstream[port] : env.upstream[port];
  endfunction

  function ikr_fault_rule add_rule(int port, bit direction, ikr_fault_action_e action);
    ikr_fault_rule rule = new(port, direction, action);
    rules.push_back(rule);
    return rule;
  endfunction

  task tap();
    forever begin
      @(posedge env.pipe_vif[0].clk);
      for (int p = 0; p < PortCount; p++) for (int d = 0; d < 2; d++) scan(p, 1'(d));
    end
  endtask

  task start_tap();
    if (tapping) return;
    tapping = 1;
    for (int p = 0; p < PortCount; p++)
      for (int d = 0; d < 2; d++) seen[p][d] = channel_of(p, 1'(d)).flits;
    fork
      tap();
    join_none
  endtask

  function void scan(int port, bit direction);
    ikr_channel channel = channel_of(port, direction);
    if (channel.stuck_off) begin
      seen[port][direction] = channel.flits;
      return;
    end
    while (seen[port][direction] < channel.flits) begin
      int index = int'(channel.pipeline.size()) - int'(channel.flits - seen[port][direction]);
      seen[port][direction]++;
      if (index >= 0) process(port, direction, index);
    end
  endfunction

  // Sequence tracking: a payload flit not ahead of the newest one is a resend
  function bit note_resend(int port, bit direction, ikr_link_control_t control);
    bit [SeqWidth-1:0] step;
    // A NOP carries the next sequence, so it shows a loss that hid the newest payload flit
    if (control.flit_type == FlitNop) begin
      step = control.sequence_number - 1 - top[port][direction];
      if (top_valid[port][direction] && step != 0 && step < 128)
        top[port][direction] = control.sequence_number - 1;
      return 0;
    end
    if (control.flit_type != FlitPayload) return 0;
    step = control.sequence_number - top[port][direction];
    if (!top_valid[port][direction] || (step != 0 && step < 128)) begin
      top[port][direction] = control.sequence_number;
      top_valid[port][direction] = 1;
      return 0;
    end
    return 1;
  endfunction

  function void process(int port, bit direction, int index);
    ikr_channel channel = channel_of(port, direction);
    ikr_flit_t flit = channel.pipeline[index].flit;
    ikr_codeword_status_e status[FecCodewords];
    ikr_wire_event_t event_record;
    bit removed;
    longint unsigned position = ++flit_index[port][direction];

    event_record.pushed = now();
    event_record.due = channel.pipeline[index].due;
    event_record.good = ikr_flit_codec::decode(flit, env.cfg.fec_enable, status);
    event_record.control = ikr_flit_codec::get_control(flit);
    if (event_record.good && event_record.control.flit_type == FlitTraining) begin
      // Training from detect starts the sequence numbers again
      if (flit[3][7]) begin
        top_valid[port][direction] = 0;
        if (direction == Upstream) partner_acked[port] = 0;
      end
    end
    if (event_record.good && direction == Downstream && event_record.control.flit_type != FlitTraining)
      check_port_control(port, event_record.control);
    if (event_record.good) event_record.resent = note_resend(port, direction, event_record.control);

    foreach (rules[i]) begin
      if (removed) break;
      if (rule_matches(rules[i], port, direction, event_record, position))
        apply(rules[i], channel, index, flit, event_record, position, removed);
    end

    // Swapped flits go right behind this one
    if (!removed)
      foreach (rules[i])
      if (rules[i].swap_pending && rules[i].port == port && rules[i].direction == direction &&
          rules[i].last_flit < position) begin
        while (rules[i].held.size() != 0) begin
          ikr_channel::entry_t entry = rules[i].held.pop_front();
          entry.due = channel.pipeline[index].due;
          channel.pipeline.insert(index + 1, entry);
        end
        rules[i].swap_pending = 0;
      end

    if (!removed && !event_record.lost) begin
      ikr_flit_t final_flit = channel.pipeline[index].flit;
      ikr_link_control_t control;
      if (ikr_flit_codec::decode(final_flit, env.cfg.fec_enable, status)) begin
        control = ikr_flit_codec::get_control(final_flit);
        if (control.flit_type != FlitTraining) last_ack[port][direction] = control.ack;
      end
    end
    trace[port][direction].push_back(event_record);
  endfunction

  function bit rule_matches(ikr_fault_rule rule, int port, bit direction,
                            const ref ikr_wire_event_t event_record,
                            input longint unsigned position);
    ikr_link_control_t control = event_record.control;
    if (!rule.enabled || rule.port != port || rule.direction != direction || rule.done()) return 0;
    if (!event_record.good || control.flit_type == FlitTraining) return 0;
    if (rule.behind != null && (!rule.behind.done() || rule.behind.last_flit >= position)) return 0;
    case (rule.match)
      MatchPayload: if (control.flit_type != FlitPayload) return 0;
      MatchNop: if (control.flit_type != FlitNop) return 0;
      MatchGoBackNak: if (control.nak_kind != NakGoBackN) return 0;
      MatchCreditUpdate: begin
        bit fresh;
        if (control.credit_class != rule.credit_class) return 0;
        fresh = rule.limit_known && control.header_limit != rule.last_limit;
        rule.limit_known = 1;
        rule.last_limit = control.header_limit;
        if (!fresh || control.flit_type != FlitNop) return 0;
      end
      default: ;
    endcase
    if (rule.match_sequence && control.sequence_number != rule.sequence_number) return 0;
    if (rule.copy == CopyFirst && event_record.resent) return 0;
    if (rule.copy == CopyResent && !event_record.resent) return 0;
    if (rule.follow != null) begin
      int found[$] = rule.follow.hit_sequences.find_first_index(
      s
      ) with (s == control.sequence_number);
      if (!event_record.resent || found.size() == 0) return 0;
      rule.follow.hit_sequences.delete(found[0]);
    end
    if (rule.when_idle && env.partner[port].queued() != 0) return 0;
    rule.candidates++;
    if (rule.every > 1 && (rule.candidates - 1) % rule.every != rule.phase) return 0;
    return 1;
  endfunction

  function void apply(ikr_fault_rule rule, ikr_channel channel, int index,
                      const ref ikr_flit_t clean, ref ikr_wire_event_t event_record,
                      input longint unsigned position, output bit removed);
    ikr_flit_t flit;
    ikr_codeword_status_e status[FecCodewords];
    ikr_link_control_t control;
    rule.hits++;
    rule.last_flit = position;
    rule.hit_cycle = now();
    rule.hit_sequences.push_back(event_record.control.sequence_number);
    case (rule.action)
      ActCorrupt: begin
        flit = channel.pipeline[index].flit;
        do begin
          int unsigned first = $urandom_range(FlitBytes - 17);
          for (int unsigned i = first; i < first + 16; i++) flit[i] ^= 8'($urandom_range(255, 1));
          channel.pipeline[index].flit = flit;
        end while (ikr_flit_codec::decode(
            flit, env.cfg.fec_enable, status
        ));
        event_record.lost = 1;
      end
      ActCorrect: begin
        int unsigned bytes[$] = rule.pattern_bytes.pop_front();
        bit [7:0] values[$] = rule.pattern_values.pop_front();
        foreach (bytes[k]) channel.pipeline[index].flit[bytes[k]] ^= values[k];

        // Decoding corrects in place, so it works on a copy
        flit = channel.pipeline[index].flit;
        if (event_record.control.flit_type == FlitPayload &&
            !ikr_flit_codec::decode(flit, env.cfg.fec_enable, status))
          rule.payload_damaged++;
      end
      ActHold, ActSwap: begin
        rule.held.push_back(channel.pipeline[index]);
        channel.pipeline.delete(index);
        rule.swap_pending = rule.action == ActSwap;
        removed = 1;
      end
      ActDelay: channel.pipeline[index].due += longint'(rule.delay_cycles);
      ActRewrite: begin
        flit = clean;
        control = ikr_flit_codec::get_control(flit);
        case (rule.ack_mode)
          AckSet: control.ack = rule.ack_value;
          AckClamp:
          if (SeqWidth'(control.ack - rule.ack_value) != 0 &&
              SeqWidth'(control.ack - rule.ack_value) < 128)
            control.ack = rule.ack_value;
          AckRepeatLast: control.ack = last_ack[rule.port][rule.direction];
          AckStale: control.ack = last_ack[rule.port][rule.direction] - rule.ack_back;
          default: ;
        endcase
        if (rule.rewrite_nak) begin
          control.nak_kind   = rule.nak_kind;
          control.nak_offset = rule.nak_offset;
        end
        ikr_flit_codec::put_control(flit, control);
        ikr_flit_codec::encode(flit, env.cfg.fec_enable);
        channel.pipeline[index].flit = flit;
      end
      ActForge: begin
        // A credit limit one whole initial credit ahead, in a flit that then fails its CRC
        ikr_flit_t forged = clean;
        control = ikr_flit_codec::get_control(forged);
        control.header_limit += rule.forge_header;
        control.data_limit += rule.forge_data;
        ikr_flit_codec::put_control(forged, control);
        ikr_flit_codec::encode(forged, env.cfg.fec_enable);
        do begin
          int unsigned first = $urandom_range(FlitControlOffset - 17);
          flit = forged;
          for (int unsigned i = first; i < first + 16; i++) flit[i] ^= 8'($urandom_range(255, 1));
          channel.pipeline[index].flit = flit;
        end while (ikr_flit_codec::decode(
            flit, env.cfg.fec_enable, status
        ));
        event_record.lost = 1;
      end
      default:  ;
    endcase
  endfunction

  // Held flits go out next, in the order they were held
  function void release_held(ikr_fault_rule rule);
    ikr_channel channel = channel_of(rule.port, rule.direction);
    while (rule.held.size() != 0) begin
      ikr_channel::entry_t entry = rule.held.pop_back();
      entry.due = now();
      channel.pipeline.push_front(entry);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Wire queries
  // ---------------------------------------------------------------------------
  function bit [SeqWidth-1:0] naked_sequence(ikr_link_control_t control);
    return control.ack + 1 + SeqWidth'(control.nak_offset);
  endfunction

  // NAKs a sender put on the wire since a cycle, of one kind, optionally of one sequence
  function int unsigned naks(int port, bit direction, ikr_nak_kind_e kind, longint unsigned from,
                             bit any_sequence = 1, bit [SeqWidth-1:0] sequence_number = 0);
    int unsigned count;
    foreach (trace[port][direction][i]) begin
      ikr_wire_event_t event_record = trace[port][direction][i];
      if (event_record.pushed < from || !event_record.good) continue;
      if (event_record.control.flit_type == FlitTraining) continue;
      if (event_record.control.nak_kind != kind) continue;
      if (!any_sequence && naked_sequence(event_record.control) != sequence_number) continue;
      count++;
    end
    return count;
  endfunction

  function int unsigned resends(int port, bit direction, longint unsigned from,
                                bit any_sequence = 1, bit [SeqWidth-1:0] sequence_number = 0);
    int unsigned count;
    foreach (trace[port][direction][i]) begin
      ikr_wire_event_t event_record = trace[port][direction][i];
      if (event_record.pushed < from || !event_record.resent) continue;
      if (!any_sequence && event_record.control.sequence_number != sequence_number) continue;
      count++;
    end
    return count;
  endfunction

  // Next new sequence of the partner
  function bit [SeqWidth-1:0] partner_next(int port);
    return top_valid[port][Upstream] ? top[port][Upstream] + 1 : 0;
  endfunction

  // Acks and NAKs of the port against the partner's [A, S) as sent so far
  function void check_port_control(int port, ikr_link_control_t control);
    bit [SeqWidth-1:0] next = partner_next(port);
    bit [SeqWidth-1:0] step = control.ack - (partner_acked[port] - 1);
    if (step != 0) begin
      if (step <= SeqWidth'(next - partner_acked[port])) partner_acked[port] = control.ack + 1;
      else begin
        stale_acks[port]++;
        $display("port %0d ack %0d outside [A - 1, S - 1] = [%0d, %0d]", port, control.ack,
                 SeqWidth'(partner_acked[port] - 1), SeqWidth'(next - 1));
      end
    end
    if (control.nak_kind inside {NakSelective, NakGoBackN} && SeqWidth'(naked_sequence(
            control
        ) - partner_acked[port]) >= SeqWidth'(next - partner_acked[port])) begin
      stale_naks[port]++;
      $display("port %0d NAK (kind %0d) of %0d outside [A, S) = [%0d, %0d) at cycle %0d", port,
               control.nak_kind, naked_sequence(control), partner_acked[port], next, now());
    end
  endfunction

  // Newest payload sequence a sender has used, or the next one when none yet
  function bit [SeqWidth-1:0] newest(int port, bit direction);
    return top[port][direction];
  endfunction

  // ---------------------------------------------------------------------------
  // Registers and stimulus
  // ---------------------------------------------------------------------------
  task set_port(int port, bit [15:0] offset, bit [31:0] value);
    env.write_register(port_reg(port, offset), value);
  endtask

  task error_count(int port, int unsigned error_number, output int unsigned value);
    bit [31:0] word;
    read_port(port, PortErrorCount + 16'(4 * error_number), word);
    value = 32'(word[15:0]);
  endtask

  task sequence_state(int port, output bit [SeqWidth-1:0] acked, output bit [SeqWidth-1:0] next,
                      output bit [SeqWidth-1:0] expected);
    bit [31:0] word;
    read_port(port, PortSequence, word);
    acked = word[7:0];
    next = word[15:8];
    expected = word[23:16];
  endtask

  task link_code(int port, output int unsigned state);
    bit [31:0] word;
    read_port(port, ikr_env::PortLinkStatus, word);
    state = 32'(word[2:0]);
  endtask

  // Partner DMA writes of whole regions: each TLP fills one payload flit exactly
  function void partner_flits(int port, int unsigned flits, int unsigned bytes = OneFlitBytes);
    for (int unsigned i = 0; i < flits; i++) begin
      void'(sb.dma_write(
          port,
          ikr_env::DmaBase + WriteRegion + AddrWidth'(PageBytes * write_slot[port]),
          bytes,
          i % 8
      ));
      write_slot[port] = (write_slot[port] + 1) % RegionPages;
    end
  endfunction

  function void host_writes(int port, int unsigned count, int unsigned bytes = 512);
    for (int unsigned i = 0; i < count; i++) begin
      void'(sb.host_write(
          port,
          ikr_env::MmioBase[port] + WriteRegion + AddrWidth'(PageBytes * write_slot[port]),
          random_bytes(
              bytes
          ),
          port_id(
              port)
      ));
      write_slot[port] = (write_slot[port] + 1) % RegionPages;
    end
  endfunction

  task wait_partner_idle(int port, int unsigned max_cycles);
    for (int unsigned i = 0; i < max_cycles; i++) begin
      // A posted write's B may come before its MWr leaves, so count the MWr at the partner
      if (env.partner[port].idle() && dma_writes_pending(
              port
          ) == 0 && host_pending(
              port, 1
          ) == 0 && host_pending(
              port, 0
          ) == 0 &&
              env.completer[port].writes.size() - sb.completer_base[port] >= sb.mwr_total[port])
        return;
      @(posedge env.pipe_vif[0].clk);
    end
    error($sformatf("port %0d traffic did not drain within %0d cycles", port, max_cycles));
  endtask

  // Tap, quiet partner timers, bring-up
  task start_replay(output bit ok, input bit [31:0] control = ikr_env::ControlEnable);
    for (int p = 0; p < PortCount; p++) env.knobs[p].ack_timeout = PartnerAckTimeout;
    start_tap();
    bring_up(ok, control);
  endtask

  // Wire invariants of the replay chapter, and no containment
  task finish_replay(bit allow_drops = 0);
    bit ok;
    bit [31:0] status;
    stop_traffic(ok);
    check_all(allow_drops);
    for (int p = 0; p < PortCount; p++) begin
      if (stale_naks[p] != 0)
        error($sformatf(
              "port %0d NAKed %0d sequences outside the partner's [A, S)", p, stale_naks[p]));
      if (stale_acks[p] != 0)
        error($sformatf(
              "port %0d sent %0d acks that were neither a repeat nor a step inside [1, S - A]",
              p,
              stale_acks[p]
              ));
      if (!env.cfg.selective_replay && naks(p, Downstream, NakSelective, 0) != 0)
        error($sformatf("port %0d of the lite build sent a selective NAK", p));
      read_port(p, ikr_env::PortLinkStatus, status);
      if (!allow_drops && (status & StatusContained) != 0) begin
        read_port(p, ikr_env::PortErrorStatus, status);
        error($sformatf("port %0d is contained, ERROR_STATUS %04h", p, status[15:0]));
      end
      $display(
          "port %0d wire: design sent %0d selective and %0d go-back-N NAKs and %0d resends, partner %0d resends",
          p, naks(p, Downstream, NakSelective, 0), naks(p, Downstream, NakGoBackN, 0), resends(
          p, Downstream, 0), resends(p, Upstream, 0));
    end
  endtask

  task run_both(string scenario);
    fork
      run_scenario(scenario, 0);
      run_scenario(scenario, 1);
    join
  endtask

  task run_scenario(string scenario, int port);
    case (scenario)
      "lost_tail": lost_tail(port);
      "ack_half_space": ack_half_space(port);
      "nop_full_window": nop_full_window(port);
      "nak_after_resend": nak_after_resend(port);
      "nak_timer_race": nak_timer_race(port);
      "held_relost": held_relost(port);
      "fallback_between_beats": fallback_between_beats(port);
      "beyond_window": beyond_window(port);
      "stale_ack_nak": stale_ack_nak(port);
      "lite_gap": lite_gap(port);
      "span_naked": span_naked(port);
      "ack_wrap_repeat": ack_wrap_repeat(port);
      "nop_credit_lost": nop_credit_lost(port);
      "nop_credit_forged": nop_credit_forged(port);
      default: error({"unknown scenario ", scenario});
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Directed tests of the replay chapter
  // ---------------------------------------------------------------------------
  // The last payload flit before idle is lost; the NOPs after it reveal the hole many times
  task lost_tail(int port);
    ikr_fault_rule loss = add_rule(port, Upstream, ActCorrupt);
    int unsigned round_trip = 2 * FlitBeats * env.upstream[port].latency_flits;
    bit [SeqWidth-1:0] lost;
    loss.match = MatchPayload;
    loss.copy = CopyFirst;
    loss.when_idle = 1;
    partner_flits(port, 6, 300);
    while (!loss.done()) @(posedge env.pipe_vif[0].clk);
    lost = loss.hit_sequences[0];
    env.wait_cycles(2 * 800 - round_trip);
    if (naks(port, Downstream, NakSelective, loss.hit_cycle, 0, lost) != 1)
      error($sformatf(
            "port %0d NAKed lost tail flit %0d %0d times, expected once",
            port,
            lost,
            naks(
                port, Downstream, NakSelective, loss.hit_cycle, 0, lost
            )
            ));
    if (resends(port, Upstream, loss.hit_cycle, 0, lost) != 1)
      error($sformatf(
            "partner %0d resent tail flit %0d %0d times, expected once",
            port,
            lost,
            resends(
                port, Upstream, loss.hit_cycle, 0, lost
            )
            ));
    if (naks(port, Downstream, NakGoBackN, loss.hit_cycle) != 0)
      error($sformatf("port %0d fell back to go-back-N after a lost tail flit", port));
    wait_partner_idle(port, 20000);
  endtask

  // 128 unacked, every ack lost, recovery forced by a run of bad flits, then ack A + 127
  task ack_half_space(int port);
    bit [SeqWidth-1:0] acked;
    bit [SeqWidth-1:0] next;
    bit [SeqWidth-1:0] expected;
    int unsigned state;
    longint unsigned ack_seen;
    longint unsigned start;
    ikr_fault_rule blackout = add_rule(port, Upstream, ActCorrupt);
    blackout.count = Forever;
    set_port(port, PortAckTimeout, 32'hFFFF);
    set_port(port, PortStarvation, 0);
    set_port(port, PortRecoveryRun, 0);
    start = now();
    host_writes(port, 70);

    // Fill the window with every ack lost
    for (int unsigned i = 0; i < 400; i++) begin
      sequence_state(port, acked, next, expected);
      if (SeqWidth'(next - acked) == 128) break;
      env.wait_cycles(16);
    end
    if (SeqWidth'(next - acked) != 128) begin
      error($sformatf("port %0d reached only %0d unacked flits", port, SeqWidth'(next - acked)));
      blackout.enabled = 0;
      return;
    end

    $display("port %0d: window full at %0d, A %0d S %0d", port, now(), acked, next);

    // A run of four bad flits now starts recovery
    set_port(port, PortRecoveryRun, 4);
    for (int unsigned i = 0; i < 400; i++) begin
      link_code(port, state);
      if (state == LinkStateRecovery) break;
    end
    while (env.partner[port].state == PartnerL0 && state == LinkStateRecovery)
      @(posedge env.pipe_vif[0].clk);
    blackout.enabled = 0;
    $display("port %0d: recovery seen at %0d, %0d flits blacked out", port, now(), blackout.hits);
    if (state != LinkStateRecovery) begin
      error($sformatf("port %0d did not enter recovery after the run of bad flits", port));
      return;
    end
    for (int unsigned i = 0; i < 400; i++) begin
      link_code(port, state);
      if (state == LinkStateL0) break;
      env.wait_cycles(16);
    end
    if (state != LinkStateL0) begin
      error($sformatf("port %0d did not return to L0", port));
      return;
    end

    $display("port %0d: L0 again at %0d", port, now());

    // First ack after recovery steps by exactly 128
    for (int unsigned i = 0; i < 4000 && ack_seen == 0; i++) begin
      foreach (trace[port][Upstream][k]) begin
        ikr_wire_event_t event_record = trace[port][Upstream][k];
        if (event_record.pushed > start && event_record.good && !event_record.lost &&
            event_record.control.flit_type != FlitTraining &&
            event_record.control.ack == SeqWidth'(acked + 127)) begin
          ack_seen = event_record.due;
          break;
        end
      end
      @(posedge env.pipe_vif[0].clk);
    end
    if (ack_seen == 0) begin
      error($sformatf("partner %0d never acked A + 127 after recovery", port));
      return;
    end
    $display("port %0d: ack of A + 127 reaches the port at %0d", port, ack_seen);
    while (now() < ack_seen + 100) @(posedge env.pipe_vif[0].clk);
    begin
      int unsigned late;
      foreach (trace[port][Downstream][k]) begin
        ikr_wire_event_t event_record = trace[port][Downstream][k];
        if (event_record.pushed >= ack_seen + 100 && event_record.resent &&
            SeqWidth'(event_record.control.sequence_number - acked) < 128)
          late++;
      end
      if (late != 0)
        error($sformatf(
              "port %0d resent %0d flits of the acked window after the ack of A + 127", port, late
              ));
    end
    wait_partner_idle(port, 40000);
    sequence_state(port, acked, next, expected);
    for (int unsigned i = 0; i < 100 && acked != next; i++) begin
      env.wait_cycles(20);
      sequence_state(port, acked, next, expected);
    end
    if (acked != next)
      error($sformatf(
            "port %0d SEQUENCE ACKED %0d NEXT %0d 2,000 cycles after the traffic drained",
            port,
            acked,
            next
            ));
  endtask

  // 128 flits lost in flight, then NOPs with S = E + 128
  task nop_full_window(int port);
    bit [SeqWidth-1:0] first = partner_next(port);
    int unsigned go_backs = env.partner[port].replay_tx.go_backs;
    longint unsigned start = now();
    ikr_fault_rule loss = add_rule(port, Upstream, ActCorrupt);
    loss.match = MatchPayload;
    loss.copy  = CopyFirst;
    loss.count = 128;
    set_port(port, PortRecoveryRun, 0);

    // 64 writes of 460 bytes fill 128 regions and the posted credit exactly
    partner_flits(port, 64, 460);
    wait_partner_idle(port, 40000);
    if (loss.hits != 128)
      error($sformatf("port %0d: %0d flits lost, expected 128", port, loss.hits));
    for (int unsigned s = 0; s < 128; s++) begin
      int unsigned count = naks(port, Downstream, NakSelective, start, 0, SeqWidth'(first + s));
      if (count != 1) begin
        error($sformatf(
              "port %0d NAKed hole %0d %0d times, expected once", port, SeqWidth'(first + s), count
              ));
        break;
      end
    end
    if (naks(port, Downstream, NakGoBackN, start) != 0)
      error($sformatf("port %0d fell back to go-back-N", port));
    if (resends(port, Upstream, start) != 128)
      error($sformatf(
            "partner %0d resent %0d flits for 128 lost ones, so holes were not NAKed once each",
            port,
            resends(
                port, Upstream, start
            )
            ));
    if (env.partner[port].replay_tx.go_backs != go_backs)
      error($sformatf(
            "partner %0d went back %0d times, so some hole was not NAKed selectively",
            port,
            env.partner[port].replay_tx.go_backs - go_backs
            ));
  endtask

  // NAK of x, the ack past x, then NAKs of two later flits
  task nak_after_resend(int port);
    int unsigned replays_before;
    int unsigned replays_after;
    bit [SeqWidth-1:0] x;
    ikr_fault_rule clamp = add_rule(port, Upstream, ActRewrite);
    ikr_fault_rule forged[3];
    ikr_fault_rule hold_ack;
    error_count(port, CountReplay, replays_before);
    host_writes(port, 24);
    while (!top_valid[port][Downstream]) @(posedge env.pipe_vif[0].clk);
    x = newest(port, Downstream) + 4;
    clamp.count = Forever;
    clamp.ack_mode = AckClamp;
    clamp.ack_value = x - 1;

    // Partner has x + 3
    while (trace[port][Upstream].size() == 0 ||
           SeqWidth'(trace[port][Upstream][$].control.ack - x) >= 128 ||
           SeqWidth'(trace[port][Upstream][$].control.ack - x) < 3)
      @(posedge env.pipe_vif[0].clk);
    for (int k = 0; k < 3; k++) begin
      forged[k] = add_rule(port, Upstream, ActRewrite);
      forged[k].ack_mode = AckSet;
      forged[k].ack_value = k == 0 ? x - 1 : x;
      forged[k].rewrite_nak = 1;
      forged[k].nak_kind = NakSelective;
      forged[k].nak_offset = k == 0 ? 0 : NakOffsetWidth'(k);
      if (k != 0) forged[k].behind = forged[k-1];
    end
    hold_ack = add_rule(port, Upstream, ActRewrite);
    hold_ack.ack_mode = AckClamp;
    hold_ack.ack_value = x;
    hold_ack.count = 24;
    hold_ack.behind = forged[2];
    while (!forged[2].done()) @(posedge env.pipe_vif[0].clk);
    clamp.enabled = 0;
    while (!hold_ack.done()) @(posedge env.pipe_vif[0].clk);
    env.wait_cycles(100);

    if (resends(port, Downstream, forged[0].hit_cycle, 0, x) > 1)
      error($sformatf(
            "port %0d resent x = %0d %0d times after its NAK and ack",
            port,
            x,
            resends(
                port, Downstream, forged[0].hit_cycle, 0, x
            )
            ));
    for (int k = 2; k <= 3; k++)
      if (resends(port, Downstream, forged[0].hit_cycle, 0, SeqWidth'(x + k)) != 1)
        error($sformatf(
              "port %0d resent NAKed flit %0d %0d times, expected once",
              port,
              SeqWidth'(x + k),
              resends(
                  port, Downstream, forged[0].hit_cycle, 0, SeqWidth'(x + k)
              )
              ));
    if (resends(port, Downstream, forged[0].hit_cycle) > 3)
      error($sformatf(
            "port %0d resent %0d flits for three selective NAKs",
            port,
            resends(
                port, Downstream, forged[0].hit_cycle
            )
            ));
    error_count(port, CountReplay, replays_after);
    if (replays_after - replays_before != 3)
      error($sformatf(
            "port %0d counted %0d replays for three NAKs in its window",
            port,
            replays_after - replays_before
            ));
    wait_partner_idle(port, 20000);
  endtask

  // Flits e and x = e + 1 lost, both NAKed, the resends held until the NAK timer falls back;
  // then E and a NOP sent before the go-back arrive
  task nak_timer_race(int port);
    bit [SeqWidth-1:0] e = partner_next(port);
    longint unsigned start = now();
    ikr_fault_rule lose_e = add_rule(port, Upstream, ActCorrupt);
    ikr_fault_rule lose_x = add_rule(port, Upstream, ActCorrupt);
    ikr_fault_rule hold_e = add_rule(port, Upstream, ActHold);
    ikr_fault_rule lose_resent_x = add_rule(port, Upstream, ActCorrupt);
    ikr_fault_rule hold_nop = add_rule(port, Upstream, ActHold);
    lose_e.on_sequence(e, CopyFirst);
    lose_x.on_sequence(e + 1, CopyFirst);
    hold_e.on_sequence(e, CopyResent);
    lose_resent_x.on_sequence(e + 1, CopyResent);
    hold_nop.match  = MatchNop;
    hold_nop.behind = hold_e;
    set_port(port, PortNakTimeout, 300);
    partner_flits(port, 3);

    // Release at the go-back-N NAK, ahead of the partner's go-back
    for (int unsigned i = 0; i < 6000; i++) begin
      if (naks(port, Downstream, NakGoBackN, start) != 0 && hold_nop.done()) break;
      @(posedge env.pipe_vif[0].clk);
    end
    if (naks(port, Downstream, NakGoBackN, start) == 0 || !hold_e.done() || !hold_nop.done()) begin
      error($sformatf(
            "port %0d: NAK timer race not set up (go-back %0d, held %0d %0d)",
            port,
            naks(
                port, Downstream, NakGoBackN, start
            ),
            hold_e.hits,
            hold_nop.hits
            ));
      release_held(hold_e);
      release_held(hold_nop);
      return;
    end
    release_held(hold_nop);
    release_held(hold_e);
    wait_partner_idle(port, 20000);
    if (naks(port, Downstream, NakGoBackN, start) != 1)
      error($sformatf(
            "port %0d sent %0d go-back-N NAKs, expected one",
            port,
            naks(
                port, Downstream, NakGoBackN, start
            )
            ));
    if (naks(port, Downstream, NakSelective, start, 0, SeqWidth'(e + 1)) != 1)
      error($sformatf(
            "port %0d NAKed %0d selectively %0d times, expected once",
            port,
            e + 1,
            naks(
                port, Downstream, NakSelective, start, 0, SeqWidth'(e + 1)
            )
            ));
  endtask

  // Flit y NAKed, then held behind hole e, dropped by the fall-back, and NAKed again
  task held_relost(int port);
    bit [SeqWidth-1:0] e = partner_next(port);
    bit [SeqWidth-1:0] y = e + 1;
    int unsigned go_backs = env.partner[port].replay_tx.go_backs;
    longint unsigned start = now();
    ikr_fault_rule lose_e = add_rule(port, Upstream, ActCorrupt);
    ikr_fault_rule lose_y = add_rule(port, Upstream, ActCorrupt);
    ikr_fault_rule hold_e = add_rule(port, Upstream, ActHold);
    ikr_fault_rule lose_go_back = add_rule(port, Downstream, ActCorrupt);
    lose_e.on_sequence(e, CopyFirst);
    lose_y.on_sequence(y, CopyFirst);
    hold_e.on_sequence(e, CopyResent);
    lose_go_back.match = MatchGoBackNak;
    set_port(port, PortNakTimeout, 300);
    partner_flits(port, 3);

    for (int unsigned i = 0; i < 6000 && !lose_go_back.done(); i++) @(posedge env.pipe_vif[0].clk);
    if (!lose_go_back.done() || !hold_e.done()) begin
      error($sformatf(
            "port %0d: no fall-back with y held (go-back %0d, held %0d)",
            port,
            lose_go_back.hits,
            hold_e.hits
            ));
      release_held(hold_e);
      return;
    end
    release_held(hold_e);
    wait_partner_idle(port, 20000);
    if (naks(port, Downstream, NakSelective, start, 0, y) != 2)
      error($sformatf(
            "port %0d NAKed y = %0d %0d times, expected twice",
            port,
            y,
            naks(
                port, Downstream, NakSelective, start, 0, y
            )
            ));
    if (resends(port, Upstream, lose_go_back.hit_cycle, 0, y) == 0)
      error($sformatf("partner %0d never resent y = %0d after its second NAK", port, y));
    // The partner still holds the NAKed flag of y, so the second NAK sends it back from y
    if (env.partner[port].replay_tx.go_backs - go_backs != 1)
      error($sformatf(
            "partner %0d went back %0d times, expected once, from y",
            port,
            env.partner[port].replay_tx.go_backs - go_backs
            ));
  endtask

  // Flit e arrives right behind e + 1, one cycle later each round, so that its arrival meets
  // the NAK select and the NAK sample of e in some round. Then the slots are reused.
  task nak_collision(int port, bit check_reuse);
    bit [SeqWidth-1:0] sequences[$];
    longint unsigned start;
    for (int round = 0; round < 8; round++) begin
      bit [SeqWidth-1:0] e = partner_next(port);
      ikr_fault_rule swap = add_rule(port, Upstream, ActSwap);
      ikr_fault_rule shift = add_rule(port, Upstream, ActDelay);
      swap.on_sequence(e, CopyFirst);
      shift.on_sequence(e + 1, CopyFirst);
      // The channel keeps the largest delay so far, so each round delays one cycle more
      shift.delay_cycles = round + 1;
      start = now();
      partner_flits(port, 2);
      wait_partner_idle(port, 20000);
      $display("port %0d round %0d: flit %0d NAKed %0d times", port, round, e, naks(
               port, Downstream, NakSelective, start, 0, e));
      if (naks(port, Downstream, NakSelective, start, 0, e) > 1)
        error($sformatf("port %0d NAKed flit %0d more than once", port, e));
      if (naks(port, Downstream, NakGoBackN, start) != 0)
        error($sformatf("port %0d fell back to go-back-N in round %0d", port, round));
      sequences.push_back(e);
      env.wait_cycles(100);
    end
    if (!check_reuse) return;

    // Each slot's next owner is lost once and must be NAKed selectively
    start = now();
    foreach (sequences[i]) begin
      ikr_fault_rule loss = add_rule(port, Upstream, ActCorrupt);
      loss.on_sequence(sequences[i] + 32, CopyFirst);
    end
    partner_flits(port, 48);
    wait_partner_idle(port, 40000);
    foreach (sequences[i])
      if (naks(port, Downstream, NakSelective, start, 0, SeqWidth'(sequences[i] + 32)) != 1)
        error($sformatf(
              "port %0d NAKed %0d, the next owner of the slot of %0d, %0d times",
              port,
              SeqWidth'(sequences[i] + 32),
              sequences[i],
              naks(
                  port, Downstream, NakSelective, start, 0, SeqWidth'(sequences[i] + 32)
              )
              ));
    if (naks(port, Downstream, NakGoBackN, start) != 0)
      error($sformatf("port %0d fell back to go-back-N on reused slots", port));
  endtask

  // NAK timer expiry swept over the cycles of a stream of held flits
  task fallback_between_beats(int port);
    for (int round = 0; round < 8; round++) begin
      bit [SeqWidth-1:0] e = partner_next(port);
      longint unsigned start = now();
      ikr_fault_rule lose_e = add_rule(port, Upstream, ActCorrupt);
      lose_e.on_sequence(e, CopyFirst);
      lose_e.count = 2;
      lose_e.copy  = CopyAny;
      set_port(port, PortNakTimeout, 96 + round);
      partner_flits(port, 40);
      wait_partner_idle(port, 40000);
      if (naks(port, Downstream, NakGoBackN, start) == 0)
        error($sformatf("port %0d round %0d: the NAK timer did not fall back", port, round));
      env.wait_cycles(50);
    end
    set_port(port, PortNakTimeout, NakTimeoutReset);
  endtask

  // A flood of header-only completions makes the unpacker lag; more flood until flit E
  // finds the window closed
  task beyond_window(int port);
    bit done;
    set_port(port, PortMask, 32'h0000_F882);
    for (int unsigned flood = 24; flood <= 96 && !done; flood += 4) begin
      longint unsigned start = now();
      int unsigned go_back;
      for (int unsigned i = 0; i < flood * FlitTlpBytes / 12; i++)
      env.partner[port].send(stray_completion(8'(i)));
      partner_flits(port, 1);
      wait_partner_idle(port, 40000);
      go_back = naks(port, Downstream, NakGoBackN, start);
      if (go_back == 0) continue;
      done = 1;
      $display("port %0d: window closed after a flood of %0d flits", port, flood);
      if (go_back != 1)
        error($sformatf("port %0d sent %0d go-back-N NAKs for one closed window", port, go_back));
      if (naks(port, Downstream, NakSelective, start) != 0)
        error($sformatf("port %0d sent a selective NAK while the window was closed", port));
    end
    if (!done)
      error($sformatf(
            "port %0d: the unpacker never fell 32 flits behind, the beyond-window case was not reached",
            port
            ));
  endtask

  // A repeat of the last ack, then stale acks with NAKs of sequences below A
  task stale_ack_nak(int port);
    int unsigned replays_before;
    int unsigned stalls_before;
    int unsigned replays_after;
    int unsigned stalls_after;
    ikr_fault_rule forged[3];
    error_count(port, CountReplay, replays_before);
    error_count(port, CountReplayStall, stalls_before);
    host_writes(port, 30);
    while (!top_valid[port][Downstream] || SeqWidth'(newest(
        port, Downstream
    ) - last_ack[port][Upstream]) < 6)
      @(posedge env.pipe_vif[0].clk);
    for (int k = 0; k < 3; k++) begin
      forged[k] = add_rule(port, Upstream, ActRewrite);
      forged[k].ack_mode = k == 0 ? AckRepeatLast : AckStale;
      forged[k].ack_back = 3;
      forged[k].rewrite_nak = 1;
      forged[k].nak_kind = k == 0 ? NakNone : (k == 1 ? NakSelective : NakGoBackN);
      forged[k].nak_offset = k == 1 ? 1 : 0;
      if (k != 0) forged[k].behind = forged[k-1];
    end
    while (!forged[2].done()) @(posedge env.pipe_vif[0].clk);
    env.wait_cycles(400);
    if (resends(port, Downstream, forged[0].hit_cycle) != 0)
      error($sformatf(
            "port %0d resent %0d flits after a repeated ack and stale NAKs",
            port,
            resends(
                port, Downstream, forged[0].hit_cycle
            )
            ));
    error_count(port, CountReplay, replays_after);
    error_count(port, CountReplayStall, stalls_after);
    if (replays_after != replays_before || stalls_after != stalls_before)
      error($sformatf(
            "port %0d counted %0d replays and %0d replay stalls for ignored acks and NAKs",
            port,
            replays_after - replays_before,
            stalls_after - stalls_before
            ));
    wait_partner_idle(port, 20000);
  endtask

  // Lite build: one lost flit in back-to-back traffic
  task lite_gap(int port);
    bit [SeqWidth-1:0] e = partner_next(port) + 5;
    longint unsigned start = now();
    ikr_fault_rule loss = add_rule(port, Upstream, ActCorrupt);
    loss.on_sequence(e, CopyFirst);
    partner_flits(port, 20);
    wait_partner_idle(port, 20000);
    if (naks(
            port, Downstream, NakGoBackN, start, 0, e
        ) != 1 || naks(
            port, Downstream, NakGoBackN, start
        ) != 1)
      error($sformatf(
            "port %0d sent %0d go-back-N NAKs, %0d of them for E = %0d, expected one",
            port,
            naks(
                port, Downstream, NakGoBackN, start
            ),
            naks(
                port, Downstream, NakGoBackN, start, 0, e
            ),
            e
            ));
  endtask

  // ---------------------------------------------------------------------------
  // Corner cases of the requirements
  // ---------------------------------------------------------------------------
  // A 512-byte TLP spans the NAKed flit and its good successor, in both directions
  task span_naked(int port);
    bit [SeqWidth-1:0] x = partner_next(port) + 1;
    longint unsigned start = now();
    ikr_fault_rule up_loss = add_rule(port, Upstream, ActCorrupt);
    ikr_fault_rule down_loss = add_rule(port, Downstream, ActCorrupt);
    up_loss.on_sequence(x, CopyFirst);
    down_loss.match = MatchPayload;
    down_loss.copy  = CopyFirst;
    down_loss.every = 4;
    down_loss.phase = 1;
    partner_flits(port, 6, 512);
    host_writes(port, 6, 512);
    wait_partner_idle(port, 20000);
    if (env.cfg.selective_replay && (naks(
            port, Downstream, NakSelective, start, 0, x
        ) != 1 || resends(
            port, Upstream, start, 0, x
        ) != 1 || naks(
            port, Downstream, NakGoBackN, start
        ) != 0))
      error($sformatf(
            "port %0d: flit %0d NAKed %0d times and resent %0d times, %0d go-back-N, expected one selective replay",
            port,
            x,
            naks(
                port, Downstream, NakSelective, start, 0, x
            ),
            resends(
                port, Upstream, start, 0, x
            ),
            naks(
                port, Downstream, NakGoBackN, start
            )
            ));
    if (!env.cfg.selective_replay && naks(port, Downstream, NakGoBackN, start, 0, x) != 1)
      error($sformatf(
            "port %0d sent %0d go-back-N NAKs for lost flit %0d, expected one",
            port,
            naks(
                port, Downstream, NakGoBackN, start, 0, x
            ),
            x
            ));
    if (!down_loss.done() || resends(
            port, Downstream, start, 0, down_loss.hit_sequences[0]
        ) < 1 || (env.cfg.selective_replay && resends(
            port, Downstream, start, 0, down_loss.hit_sequences[0]
        ) != 1))
      error($sformatf("port %0d did not resend its lost flit exactly once", port));
  endtask

  // Every ack arrives twice, across several sequence wraps
  task ack_wrap_repeat(int port);
    int unsigned replays_before;
    int unsigned replays_after;
    longint unsigned start = now();
    ikr_fault_rule repeat_ack = add_rule(port, Upstream, ActRewrite);
    repeat_ack.count = Forever;
    repeat_ack.every = 2;
    repeat_ack.ack_mode = AckRepeatLast;
    error_count(port, CountReplay, replays_before);
    for (int round = 0; round < 4; round++) begin
      host_writes(port, 60);
      partner_flits(port, 40, 300);
      wait_partner_idle(port, 60000);
    end
    repeat_ack.enabled = 0;
    if (resends(port, Downstream, start) != 0)
      error($sformatf(
            "port %0d resent %0d flits for repeated acks", port, resends(port, Downstream, start)));
    error_count(port, CountReplay, replays_after);
    if (replays_after != replays_before)
      error($sformatf(
            "port %0d counted %0d replays for repeated acks", port, replays_after - replays_before
            ));
    if (flit_index[port][Downstream] < 600)
      error($sformatf(
            "port %0d sent only %0d flits, the sequence did not wrap",
            port,
            flit_index[port][Downstream]
            ));
  endtask

  // The NOP carrying each new posted credit limit is lost; the next update repeats it
  task nop_credit_lost(int port);
    int unsigned   bad_before;
    int unsigned   bad_after;
    int unsigned   starved;
    ikr_fault_rule loss = add_rule(port, Upstream, ActCorrupt);
    loss.match = MatchCreditUpdate;
    loss.credit_class = ClassPosted;
    loss.count = Forever;
    error_count(port, CountUncorrectable, bad_before);
    host_writes(port, 40, 256);
    wait_partner_idle(port, 60000);
    loss.enabled = 0;
    env.wait_cycles(200);
    error_count(port, CountUncorrectable, bad_after);
    error_count(port, ErrCreditStarvation, starved);
    if (loss.hits < 8)
      error($sformatf(
            "port %0d: only %0d credit updates lost, the credit limit barely moved", port, loss.hits
            ));
    if (bad_after - bad_before != loss.hits)
      error($sformatf(
            "port %0d counted %0d uncorrectable flits, %0d were corrupted",
            port,
            bad_after - bad_before,
            loss.hits
            ));
    if (starved != 0) error($sformatf("port %0d raised credit starvation", port));
  endtask

  // Flits that carry a posted credit limit one initial credit ahead fail their CRC, so the
  // design must not take the limit and must never send past what the partner advertised. The
  // partner holds its credits for a while, so that a forged limit would be used at once.
  task nop_credit_forged(int port);
    ikr_fault_rule forge = add_rule(port, Upstream, ActForge);
    int c = int'(ClassPosted);
    // Every other flit, because a held credit limit never changes and the rest carry the acks
    forge.every = 2;
    forge.count = Forever;
    forge.forge_header = 8'd4;
    forge.forge_data = 12'd64;
    env.knobs[port].withhold_credits = 1;
    host_writes(port, 40, 256);
    env.wait_cycles(1500);
    forge.enabled = 0;
    env.knobs[port].withhold_credits = 0;
    env.partner[port].own_header_limit[c] = env.partner[port].received_headers(c) + 8'd4;
    env.partner[port].own_data_limit[c] = env.partner[port].received_data(c) + 12'd64;
    wait_partner_idle(port, 60000);
    forge.enabled = 0;
    env.wait_cycles(200);
    if (forge.hits < 8)
      error($sformatf("port %0d: only %0d credit updates forged", port, forge.hits));
  endtask

  // A contained port goes to disabled and, after its disable flits, to electrical idle
  task check_disabled(int port);
    int unsigned state;
    env.wait_cycles(300);
    link_code(port, state);
    if (state != 5 || env.pipe_vif[port].tx.elec_idle !== 1'b1 ||
        env.pipe_vif[port].tx.power_down !== PipePowerOff)
      error($sformatf(
            "contained port %0d: LINK_STATE %0d, TX electrical idle %0b, power down %0d",
            port,
            state,
            env.pipe_vif[port].tx.elec_idle,
            env.pipe_vif[port].tx.power_down
            ));
  endtask

  // Surprise link down while a read is being completed in several parts
  task link_down_multi_cpl();
    bit ok;
    longint unsigned contained;
    ikr_host_request reads[$];
    int unsigned sent_before;
    int port = FaultyPort;
    start_replay(ok, 32'h0000_0021);
    if (!ok) return;
    for (int p = 0; p < PortCount; p++) begin
      env.completer[p].max_payload = 64;
      env.completer[p].latency_min = 200;
      env.completer[p].latency_max = 600;
    end
    port_traffic[port] = 0;
    start_traffic();
    sent_before = env.completer[port].completions_sent;
    for (int i = 0; i < 4; i++)
      reads.push_back(sb.host_read(
                      port,
                      ikr_env::MmioBase[port] + ReadRegion + AddrWidth'(PageBytes * i),
                      4096,
                      port_id(
                          port)
                      ));
    while (env.completer[port].completions_sent - sent_before < 12) @(posedge env.pipe_vif[0].clk);
    env.wait_cycles($urandom_range(40));
    if (reads[0].transfer.done) error("first read finished before the link went down");
    env.phy[port].link_down = 1;
    wait_contained(port, 4000, ok, contained);
    if (!ok) begin
      traffic_on = 0;
      return;
    end
    check_responses(port, contained);
    foreach (reads[i])
      if (reads[i].transfer.done && reads[i].transfer.resp == AxiRespOkay &&
        env.completer[port].completions_sent - sent_before < 4 * 64)
        check_read(reads[i], 0, 0);
    foreach (reads[i])
      if (reads[i].transfer.resp != AxiRespSlverr && reads[i].transfer.resp != AxiRespOkay)
        error($sformatf("read %0d answered %0d", i, reads[i].transfer.resp));
    check_logged(port, ErrSurpriseLinkDown, null);
    check_disabled(port);
    sb.check_host_requests(port, 1);
    restore_partner(port);
    release_port(port, ok);
    if (!ok) begin
      traffic_on = 0;
      return;
    end
    sb.restart(port);
    port_traffic[port] = 1;
    env.wait_cycles(8000);
    finish_replay();
  endtask

  // ---------------------------------------------------------------------------
  // FEC
  // ---------------------------------------------------------------------------
  // Byte errors on every non-training flit of both directions of both ports, one pattern each
  task fec_patterns(string kind);
    bit ok;
    ikr_fault_rule rule[PortCount][2];
    int unsigned corrected_before[PortCount];
    int unsigned bad_before[PortCount];
    int unsigned partner_corrected[PortCount];
    int unsigned partner_bad[PortCount];
    int unsigned partner_naks[PortCount];
    int unsigned damaging[PortCount][2];
    longint unsigned start;
    // Without FEC every pattern that reaches bytes 0 to 249 fails the CRC and is replayed
    bit replayed = kind == "beyond" || !env.cfg.fec_enable;
    start_replay(ok);
    if (!ok) return;
    for (int p = 0; p < PortCount; p++) begin
      error_count(p, CountFec, corrected_before[p]);
      error_count(p, CountUncorrectable, bad_before[p]);
      partner_corrected[p] = env.partner[p].corrected_flits;
      partner_bad[p] = env.partner[p].uncorrectable_flits;
      partner_naks[p] = env.partner[p].naks_sent;
      for (int d = 0; d < 2; d++) begin
        rule[p][d] = add_rule(p, 1'(d), ActCorrect);
        rule[p][d].enabled = 0;
        fill_patterns(rule[p][d], kind);
        rule[p][d].count = rule[p][d].pattern_bytes.size();
        damaging[p][d]   = 0;
        foreach (rule[p][d].pattern_bytes[k])
        if (env.cfg.fec_enable || first_byte(rule[p][d].pattern_bytes[k]) < FlitFecOffset)
          damaging[p][d]++;
        // Two clean flits between damaged ones keep runs of bad flits short. Resent copies are
        // left alone: a re-NAK period that is a multiple of three would otherwise hit every copy
        // of one flit, and the link would stall into credit starvation.
        if (replayed) begin
          rule[p][d].every = 3;
          rule[p][d].copy  = CopyFirst;
        end
      end
    end
    start = now();
    start_traffic();
    env.wait_cycles(500);
    for (int p = 0; p < PortCount; p++) for (int d = 0; d < 2; d++) rule[p][d].enabled = 1;
    for (int unsigned i = 0; i < 200000; i++) begin
      bit all_done = 1;
      for (int p = 0; p < PortCount; p++) for (int d = 0; d < 2; d++) all_done &= rule[p][d].done();
      if (all_done) break;
      @(posedge env.pipe_vif[0].clk);
    end
    stop_traffic(ok);
    for (int p = 0; p < PortCount; p++) begin
      int unsigned corrected;
      int unsigned bad;
      error_count(p, CountFec, corrected);
      error_count(p, CountUncorrectable, bad);
      $display(
          "port %0d FEC %s: %0d/%0d upstream and %0d/%0d downstream patterns, FEC count %0d, uncorrectable count %0d, partner %0d corrected %0d uncorrectable",
          p, kind, rule[p][Upstream].hits, rule[p][Upstream].count, rule[p][Downstream].hits,
          rule[p][Downstream].count, corrected - corrected_before[p], bad - bad_before[p],
          env.partner[p].corrected_flits - partner_corrected[p],
          env.partner[p].uncorrectable_flits - partner_bad[p]);
      if (!rule[p][Upstream].done() || !rule[p][Downstream].done())
        error($sformatf("port %0d: not every error pattern was applied", p));
      if (replayed) begin
        if (bad - bad_before[p] != damaging[p][Upstream])
          error($sformatf(
                "port %0d counted %0d uncorrectable flits for %0d flits beyond correction",
                p,
                bad - bad_before[p],
                damaging[p][Upstream]
                ));
        if (env.partner[p].uncorrectable_flits - partner_bad[p] != damaging[p][Downstream])
          error($sformatf(
                "partner %0d caught %0d of %0d flits of port %0d beyond correction",
                p,
                env.partner[p].uncorrectable_flits - partner_bad[p],
                damaging[p][Downstream],
                p
                ));
        // A damaged NOP flit leaves no hole, so only a damaged payload flit must be NAKed
        if (rule[p][Downstream].payload_damaged != 0) begin
          if (naks(p, Downstream, NakSelective, start) +
              naks(p, Downstream, NakGoBackN, start) == 0)
            error($sformatf("port %0d NAKed nothing after payload flits beyond correction", p));
          if (resends(p, Downstream, start) == 0)
            error($sformatf("port %0d resent nothing after payload flits beyond correction", p));
        end
        $display("port %0d: %0d downstream payload flits left beyond correction", p,
                 rule[p][Downstream].payload_damaged);
      end else begin
        if (corrected - corrected_before[p] != rule[p][Upstream].hits)
          error($sformatf(
                "port %0d counted %0d FEC corrections for %0d correctable flits",
                p,
                corrected - corrected_before[p],
                rule[p][Upstream].hits
                ));
        if (bad != bad_before[p])
          error($sformatf("port %0d counted %0d uncorrectable flits", p, bad - bad_before[p]));
        if (naks(p, Downstream, NakSelective, start) + naks(p, Downstream, NakGoBackN, start) != 0)
          error($sformatf("port %0d NAKed flits whose errors FEC corrects", p));
        if (env.partner[p].uncorrectable_flits != partner_bad[p] ||
            env.partner[p].naks_sent != partner_naks[p])
          error($sformatf(
                "partner %0d could not correct the flits of port %0d (%0d uncorrectable, %0d NAKs)",
                p,
                p,
                env.partner[p].uncorrectable_flits - partner_bad[p],
                env.partner[p].naks_sent - partner_naks[p]
                ));
      end
    end
    check_all();
  endtask

  static function int unsigned first_byte(int unsigned bytes[$]);
    int unsigned lowest = FlitBytes;
    foreach (bytes[k]) if (bytes[k] < lowest) lowest = bytes[k];
    return lowest;
  endfunction

  function void add_pattern(ikr_fault_rule rule, int unsigned bytes[$], bit [7:0] values[$]);
    rule.pattern_bytes.push_back(bytes);
    rule.pattern_values.push_back(values);
  endfunction

  function void fill_patterns(ikr_fault_rule rule, string kind);
    int unsigned bytes[$];
    bit [7:0] values[$];
    case (kind)
      // Every byte position, two error values each
      "single":
      for (int pass = 0; pass < 2; pass++)
      for (int unsigned i = 0; i < FlitBytes; i++) begin
        bytes  = '{i};
        values = '{pass == 0 ? 8'($urandom_range(255, 1)) : 8'(i % 255 + 1)};
        add_pattern(rule, bytes, values);
      end
      // Every window of three bytes, all three hit, then a random nonempty subset
      "burst":
      for (int pass = 0; pass < 2; pass++)
      for (int unsigned i = 0; i + 2 < FlitBytes; i++) begin
        bit [2:0] hit = pass == 0 ? 3'b111 : 3'($urandom_range(7, 1));
        bytes.delete();
        values.delete();
        for (int k = 0; k < 3; k++)
        if (hit[k]) begin
          bytes.push_back(i + k);
          values.push_back(8'($urandom_range(255, 1)));
        end
        add_pattern(rule, bytes, values);
      end
      // Two errors in one codeword, or a burst of four
      "beyond":
      // Errors in the parity alone leave bytes 0 to 249 intact, so they start below it
      for (
          int unsigned i = 0; i + 3 < FlitFecOffset; i += 2
      ) begin
        bytes.delete();
        values.delete();
        if (i % 4 == 0) bytes = '{i, i + 3};
        else bytes = '{i, i + 1, i + 2, i + 3};
        foreach (bytes[k]) values.push_back(8'($urandom_range(255, 1)));
        add_pattern(rule, bytes, values);
      end
      default: error({"unknown pattern ", kind});
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Use cases 1 and 4
  // ---------------------------------------------------------------------------
  // Mixed traffic through channels that lose about one flit in 100, with bursts
  task noisy_traffic();
    bit ok;
    start_replay(ok);
    if (!ok) return;
    backpressure();
    for (int p = 0; p < PortCount; p++) begin
      env.downstream[p].set_noisy();
      env.upstream[p].set_noisy();
      env.phy[p].gap_rate = 50;
      dma_write_window[p] = 12;
      dma_read_window[p]  = 8;
    end
    start_traffic();
    env.wait_cycles(24000);
    for (int p = 0; p < PortCount; p++) begin
      env.downstream[p].set_clean();
      env.upstream[p].set_clean();
      $display(
          "port %0d channels: %0d and %0d flits, %0d and %0d uncorrectable, %0d and %0d corrected",
          p, env.downstream[p].flits, env.upstream[p].flits, env.downstream[p].uncorrectable_flits,
          env.upstream[p].uncorrectable_flits, env.downstream[p].corrected_flits,
          env.upstream[p].corrected_flits);
    end
    finish_replay();
  endtask

  // Recovery from a programmable run of bad flits in mid-traffic, host requests meanwhile
  task recovery_host_traffic();
    bit ok;
    int unsigned run_length[PortCount] = '{6, 3};
    start_replay(ok);
    if (!ok) return;
    backpressure();
    for (int p = 0; p < PortCount; p++) set_port(p, PortRecoveryRun, run_length[p]);
    start_traffic();
    env.wait_cycles(3000);
    fork
      forced_recovery(0, run_length[0]);
      forced_recovery(1, run_length[1]);
    join
    env.wait_cycles(4000);
    finish_replay();
  endtask

  task forced_recovery(int port, int unsigned run_length);
    int unsigned runs_before;
    int unsigned runs_after;
    int unsigned state;
    ikr_fault_rule short_run = add_rule(port, Upstream, ActCorrupt);
    ikr_fault_rule full_run;
    ikr_host_request during[$];

    // One flit short of the run: no recovery
    error_count(port, ErrRecovery, runs_before);
    short_run.count = run_length - 1;
    while (!short_run.done()) @(posedge env.pipe_vif[0].clk);
    env.wait_cycles(400);
    error_count(port, ErrRecovery, runs_after);
    if (runs_after != runs_before)
      error($sformatf(
            "port %0d entered recovery after %0d bad flits, RECOVERY_RUN is %0d",
            port,
            run_length - 1,
            run_length
            ));

    // The full run
    full_run = add_rule(port, Upstream, ActCorrupt);
    full_run.count = run_length;
    for (int unsigned i = 0; i < 2000; i++) begin
      link_code(port, state);
      if (state == LinkStateRecovery) break;
    end
    if (state != LinkStateRecovery) begin
      error($sformatf("port %0d did not enter recovery after %0d bad flits", port, run_length));
      return;
    end

    // Requests while in recovery are queued, not refused. The write goes to the write region,
    // because the scoreboard checks earlier reads of the check region against final memory.
    during.push_back(
        sb.host_write(
        port, ikr_env::MmioBase[port] + WriteRegion + 64'h40, random_bytes(128), port_id(port)));
    during.push_back(sb.host_read(
                     port, ikr_env::MmioBase[port] + ReadRegion + 64'h80, 256, port_id(port)));
    for (int unsigned i = 0; i < 400; i++) begin
      link_code(port, state);
      if (state == LinkStateL0) break;
      env.wait_cycles(16);
    end
    if (state != LinkStateL0) error($sformatf("port %0d did not return from recovery", port));
    error_count(port, ErrRecovery, runs_after);
    if (runs_after - runs_before != 1)
      error($sformatf(
            "port %0d counted %0d recoveries, expected one", port, runs_after - runs_before));
    for (int unsigned i = 0; i < 20000; i++) begin
      if (during[0].transfer.done && during[1].transfer.done) break;
      @(posedge env.pipe_vif[0].clk);
    end
    foreach (during[i])
      if (!during[i].transfer.done || during[i].transfer.resp != AxiRespOkay)
        error($sformatf(
              "port %0d request issued during recovery answered %0d (done %0d)",
              port,
              during[i].transfer.resp,
              during[i].transfer.done
              ));
  endtask

  // The partner retrains from detect while the port is in recovery: surprise link down
  task recovery_partner_reset();
    bit ok;
    int unsigned state;
    longint unsigned contained;
    ikr_fault_rule run;
    int port = FaultyPort;
    start_replay(ok);
    if (!ok) return;
    backpressure();
    set_port(port, PortRecoveryRun, 4);
    start_traffic();
    env.wait_cycles(3000);
    run = add_rule(port, Upstream, ActCorrupt);
    run.count = 4;
    // The partner enters recovery on the port's first TS1, so the port is still in recovery
    for (int unsigned i = 0; i < 4000 && env.partner[port].state != PartnerRecoveryLock; i++)
      @(posedge env.pipe_vif[0].clk);
    link_code(port, state);
    if (state != LinkStateRecovery) begin
      error($sformatf("port %0d did not enter recovery, LINK_STATE %0d", port, state));
      traffic_on = 0;
      return;
    end
    env.partner[port].link_lost();
    wait_contained(port, 4000, ok, contained);
    if (!ok) begin
      traffic_on = 0;
      return;
    end
    check_responses(port, contained);
    check_logged(port, ErrSurpriseLinkDown, null);
    check_disabled(port);

    // The released port trains from detect and serves again
    port_traffic[port] = 0;
    for (int unsigned i = 0; i < 20000 && host_pending(port, 1) + host_pending(port, 0) != 0; i++)
      @(posedge env.pipe_vif[0].clk);
    sb.check_host_requests(port, 1);
    restore_partner(port);
    release_port(port, ok);
    if (!ok) begin
      traffic_on = 0;
      return;
    end
    sb.restart(port);
    port_traffic[port] = 1;
    env.wait_cycles(8000);
    finish_replay();
  endtask

  // Selective NAKs and go-back-N starts while the design sends back to back
  task resend_back_to_back();
    bit ok;
    int unsigned replays_before[PortCount];
    int unsigned partner_naks[PortCount];
    ikr_fault_rule selective[PortCount];
    ikr_fault_rule go_back[PortCount];
    ikr_fault_rule go_back_resend[PortCount];
    start_replay(ok);
    if (!ok) return;
    for (int p = 0; p < PortCount; p++) begin
      error_count(p, CountReplay, replays_before[p]);
      partner_naks[p] = env.partner[p].naks_sent;
      selective[p] = add_rule(p, Downstream, ActCorrupt);
      selective[p].match = MatchPayload;
      selective[p].copy = CopyFirst;
      selective[p].every = 16;
      selective[p].count = Forever;
      go_back[p] = add_rule(p, Downstream, ActCorrupt);
      go_back[p].match = MatchPayload;
      go_back[p].copy = CopyFirst;
      go_back[p].every = 64;
      go_back[p].phase = 8;
      go_back[p].count = Forever;
      go_back_resend[p] = add_rule(p, Downstream, ActCorrupt);
      go_back_resend[p].match = MatchPayload;
      go_back_resend[p].follow = go_back[p];
      go_back_resend[p].count = Forever;
      host_write_window[p] = 24;
      host_read_window[p] = 2;
      fixed_write_bytes = 512;
      dma_write_window[p] = 4;
      dma_read_window[p] = 2;
    end
    start_traffic();
    env.wait_cycles(30000);
    for (int p = 0; p < PortCount; p++) begin
      selective[p].enabled = 0;
      go_back[p].enabled   = 0;
    end
    stop_traffic(ok);
    for (int p = 0; p < PortCount; p++) begin
      int unsigned replays;
      error_count(p, CountReplay, replays);
      $display("port %0d: %0d selective and %0d go-back losses, %0d partner NAKs, %0d replays", p,
               selective[p].hits, go_back[p].hits, env.partner[p].naks_sent - partner_naks[p],
               replays - replays_before[p]);
      if (selective[p].hits < 20 || go_back[p].hits < 4)
        error($sformatf("port %0d sent too few flits back to back for the test", p));
      if (replays - replays_before[p] != env.partner[p].naks_sent - partner_naks[p])
        error($sformatf(
              "port %0d counted %0d replays for %0d NAKs in its window",
              p,
              replays - replays_before[p],
              env.partner[p].naks_sent - partner_naks[p]
              ));
    end
    finish_replay();
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  task directed(string scenario, bit [31:0] control = ikr_env::ControlEnable);
    bit ok;
    start_replay(ok, control);
    if (!ok) return;
    run_both(scenario);
    finish_replay();
  endtask

  task collision(bit check_reuse);
    bit ok;
    start_replay(ok);
    if (!ok) return;
    fork
      nak_collision(0, check_reuse);
      nak_collision(1, check_reuse);
    join
    finish_replay();
  endtask

  // Posted credit infinite, or small, as the partner offers it in training
  task with_partner_credit(string scenario, ikr_credit_t credit);
    for (int p = 0; p < PortCount; p++) begin
      env.knobs[p].own_credit[ClassPosted] = credit;
      env.partner[p].reset_link();
    end
    directed(scenario);
  endtask

  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "replay_lost_tail": directed("lost_tail");
      "replay_ack_half_space": with_partner_credit("ack_half_space", '0);
      "replay_nop_full_window": directed("nop_full_window");
      "replay_nak_after_resend": directed("nak_after_resend");
      "replay_nak_timer_race": directed("nak_timer_race");
      "replay_held_relost": directed("held_relost");
      "replay_nak_sample_collision": collision(1);
      "replay_nak_select_stale": collision(0);
      "replay_fallback_between_beats": directed("fallback_between_beats");
      "replay_beyond_window": directed("beyond_window");
      "replay_stale_ack_nak": directed("stale_ack_nak");
      "replay_lite_gap": directed("lite_gap");
      "replay_span_naked": directed("span_naked");
      "replay_ack_wrap_repeat": directed("ack_wrap_repeat");
      "replay_nop_credit_lost":
      with_partner_credit("nop_credit_lost", '{header: 8'd4, data: 12'd64});
      "replay_nop_credit_forged":
      with_partner_credit("nop_credit_forged", '{header: 8'd4, data: 12'd64});
      "replay_link_down_multi_cpl": link_down_multi_cpl();
      "fec_single_byte": fec_patterns("single");
      "fec_burst3": fec_patterns("burst");
      "fec_beyond": fec_patterns("beyond");
      "uc1_noisy_traffic": noisy_traffic();
      "recovery_host_traffic": recovery_host_traffic();
      "recovery_partner_reset": recovery_partner_reset();
      "replay_resend_back_to_back": resend_back_to_back();
      default: super.dispatch(name, found);
    endcase
  endtask
endclass
