// Flit slots by cause and replay events of each port and direction, read off the PIPE wires

class ikr_slot_monitor;
  localparam int Tx = 0;  // design to partner
  localparam int Rx = 1;  // partner to design
  localparam int Causes = 9;
  localparam int unsigned SeqSpace = 256;
  localparam int unsigned WindowFlits = 128;
  // ACK_TIMEOUT reset value, less the few cycles between the wire and the transmitter
  localparam int unsigned AckTimeout = 1000 - 16;
  // A resend that started before its ack reached the design is still sent whole, so what a
  // flit is owed is cleared this long after its ack passed on the wire
  localparam int unsigned RetireDelay = 32;
  // The transmitter takes a NAK some cycles after its last beat, so a request resend may still
  // leave after a go-back NAK that clears it, and new flits after the NAK are covered by the
  // go-back
  localparam int unsigned RequestGrace = 12;
  localparam int unsigned GoBackLag = 16;
  localparam int unsigned DetailLimit = 8;
  localparam int unsigned RecoveryRun = 8;  // RECOVERY_RUN reset value
  localparam int unsigned RecoveryReach = 64;  // cycles from the run's last flit to the first TS1
  localparam int unsigned ResolveLimit = 2000;

  typedef struct {
    ikr_flit_t flit;
    longint unsigned first_beat;
    int unsigned window_beats;
    bit in_window;
    bit w_refused;
    bit w_taken;
  } wire_flit_t;

  typedef struct {
    longint unsigned   due;
    bit [SeqWidth-1:0] first;
    bit [SeqWidth-1:0] last;   // exclusive
  } retire_t;

  ikr_env env;
  longint unsigned cycle;
  // Host W beats offered and refused, and taken, bit 0 the current cycle
  bit [7:0] w_refused_history;
  bit [7:0] w_taken_history;

  // Framing
  ikr_flit_t assembly[PortCount][2];
  int beat[PortCount][2];
  wire_flit_t current[PortCount][2];
  wire_flit_t waiting[PortCount][2][$];  // complete, the channel's record not yet taken

  // Windows
  int unsigned window_cycles[PortCount];
  string figures[PortCount];
  int unsigned reports_owed;
  bit armed[PortCount][2];
  bit open[PortCount][2];
  bit ending[PortCount][2];
  bit closed[PortCount][2];
  longint unsigned opened_at[PortCount][2];
  int unsigned unresolved[PortCount][2];
  longint unsigned cause_cycles[PortCount][2][Causes];
  int unsigned mismatches[PortCount][2];

  // Events of the window, each counted against the direction of the flits it concerns
  int unsigned uncorrectable[PortCount][2];
  int unsigned lost_naks[PortCount][2];
  int unsigned lost_resends[PortCount][2];
  int unsigned go_backs[PortCount][2];
  int unsigned go_back_naks[PortCount][2];
  int unsigned recoveries[PortCount][2];
  int unsigned ack_timer_go_backs[PortCount];
  int unsigned partner_go_backs[PortCount];

  // Link state per wire
  bit seen_l0[PortCount][2];
  bit in_training[PortCount][2];

  // Runs of uncorrectable partner flits, which start the design's recovery
  int unsigned bad_run[PortCount];
  int unsigned last_bad_run[PortCount];
  longint unsigned last_bad_run_end[PortCount];

  // The design's transmitter as the wires show it
  bit [SeqWidth-1:0] acked[PortCount];
  bit [SeqWidth-1:0] next[PortCount];
  bit naked[PortCount][SeqSpace];
  int unsigned selective_owed[PortCount][SeqSpace];
  int unsigned go_back_owed[PortCount][SeqSpace];
  longint unsigned request_grace[PortCount][SeqSpace];
  longint unsigned ack_progress[PortCount];
  longint unsigned go_back_until[PortCount];
  retire_t retiring[PortCount][$];
  int unsigned details[PortCount];
  bit trace;  // every flit and replay event of the windows, for a case file

  function new(ikr_env env);
    this.env = env;
    trace = $test$plusargs("slot_trace");
    for (int p = 0; p < PortCount; p++) begin
      env.downstream[p].keep_records = 1;
      env.upstream[p].keep_records   = 1;
      for (int d = 0; d < 2; d++) beat[p][d] = -1;
      restart(p);
    end
  endfunction

  function string direction_name(int direction);
    return direction == Tx ? "tx" : "rx";
  endfunction

  // ---------------------------------------------------------------------------
  // Window control
  // ---------------------------------------------------------------------------
  // Both directions of the port open at their next flit start or empty cycle. The lines are
  // printed once both have closed and every flit in them is resolved, so that the test's own
  // thread keeps its timing.
  function void open_window(int port, int unsigned cycles, string figure);
    window_cycles[port] = cycles;
    figures[port] = figure;
    reports_owed++;
    ack_timer_go_backs[port] = 0;
    details[port] = 0;
    for (int d = 0; d < 2; d++) begin
      armed[port][d] = 1;
      open[port][d] = 0;
      ending[port][d] = 0;
      closed[port][d] = 0;
      unresolved[port][d] = 0;
      mismatches[port][d] = 0;
      for (int c = 0; c < Causes; c++) cause_cycles[port][d][c] = 0;
      uncorrectable[port][d] = 0;
      lost_naks[port][d] = 0;
      lost_resends[port][d] = 0;
      go_backs[port][d] = 0;
      go_back_naks[port][d] = 0;
      recoveries[port][d] = 0;
    end
  endfunction

  // Every window opened must have been reported
  task wait_reports();
    for (int unsigned i = 0; reports_owed != 0; i++) begin
      if (i == ResolveLimit) begin
        env.error(
            $sformatf(
            "%0d slot reports missing %0d cycles after the last window", reports_owed, ResolveLimit
            ));
        return;
      end
      @(posedge env.pipe_vif[0].clk);
    end
  endtask

  function string slots_text(longint unsigned cycles);
    if (cycles % FlitBeats == 0) return $sformatf("%0d", cycles / FlitBeats);
    return $sformatf("%0d.%02d", cycles / FlitBeats, 25 * (cycles % FlitBeats));
  endfunction

  // SLOTS and EVENTS lines of one port; slots that do not add up to the window fail the test
  function void report(int port);
    string figure = figures[port];
    for (int d = 0; d < 2; d++) begin
      longint unsigned total = 0;
      for (int c = 0; c < Causes; c++) total += cause_cycles[port][d][c];
      $display(
          "SLOTS %s %s window %s new %s selective %s go_back %s unowed %s nop_window_full %s nop_blocked %s nop_filling %s nop_idle %s no_flit %s",
          figure, direction_name(d), slots_text(window_cycles[port]), slots_text(
          cause_cycles[port][d][CauseNew]), slots_text(cause_cycles[port][d][CauseSelective]),
          slots_text(cause_cycles[port][d][CauseGoBack]), slots_text(
          cause_cycles[port][d][CauseUnowed]), slots_text(cause_cycles[port][d][CauseNopWindowFull]
          ), slots_text(cause_cycles[port][d][CauseNopBlocked]), slots_text(
          cause_cycles[port][d][CauseNopFilling]), slots_text(cause_cycles[port][d][CauseNopIdle]),
          slots_text(cause_cycles[port][d][CauseNoFlit]));
      $display(
          "EVENTS %s %s uncorrectable %0d lost_naks %0d lost_resends %0d go_backs %0d go_back_naks %0d recoveries %0d",
          figure, direction_name(d), uncorrectable[port][d], lost_naks[port][d],
          lost_resends[port][d], d == Tx ? go_backs[port][d] : partner_go_backs[port],
          go_back_naks[port][d], recoveries[port][d]);
      if (total != window_cycles[port])
        env.error($sformatf(
                  "port %0d %s slot causes add up to %0d of %0d cycles",
                  port,
                  direction_name(
                      d
                  ),
                  total,
                  window_cycles[port]
                  ));
      if (mismatches[port][d] != 0)
        env.error($sformatf(
                  "port %0d %s: %0d flits in the window disagree with the channel's record",
                  port,
                  direction_name(
                      d
                  ),
                  mismatches[port][d]
                  ));
    end
    if (ack_timer_go_backs[port] != 0)
      $display(
          "port %0d tx: %0d go-backs from A taken as ack timer expiries",
          port,
          ack_timer_go_backs[port]
      );
    reports_owed--;
  endfunction

  // ---------------------------------------------------------------------------
  // Every clock
  // ---------------------------------------------------------------------------
  task run();
    forever begin
      @(posedge env.pipe_vif[0].clk);
      cycle++;
      w_refused_history = {
        w_refused_history[6:0],
        env.host.vif.req.w_valid === 1'b1 && env.host.vif.resp.w_ready !== 1'b1
      };
      w_taken_history = {
        w_taken_history[6:0],
        env.host.vif.req.w_valid === 1'b1 && env.host.vif.resp.w_ready === 1'b1
      };
      for (int p = 0; p < PortCount; p++) begin
        for (int d = 0; d < 2; d++) begin
          sample (p, d);
          match(p, d);
          check_closed(p, d);
        end
        if (closed[p][Tx] && closed[p][Rx]) begin
          closed[p][Tx] = 0;
          closed[p][Rx] = 0;
          report(p);
        end
        while (retiring[p].size() != 0 && retiring[p][0].due <= cycle) begin
          retire_t entry = retiring[p].pop_front();
          for (bit [SeqWidth-1:0] s = entry.first; s != entry.last; s++) begin
            selective_owed[p][s] = 0;
            go_back_owed[p][s]   = 0;
          end
        end
      end
    end
  endtask

  function void sample (int p, int d);
    bit cut;
    bit valid;
    bit start;
    bit in_window;
    bit [BeatWidth-1:0] data;
    if (d == Tx) begin
      ikr_link_pipe_tx_t tx = env.pipe_vif[p].tx;
      cut   = tx.phy_reset_n !== 1'b1 || tx.elec_idle === 1'b1;
      valid = !cut && tx.data_valid === 1'b1;
      start = tx.start_flit === 1'b1;
      data  = tx.data;
    end else begin
      ikr_link_pipe_rx_t rx = env.pipe_vif[p].rx;
      cut   = 0;
      valid = rx.data_valid === 1'b1;
      start = rx.start_flit === 1'b1;
      data  = rx.data;
    end

    // The window opens on a flit boundary and runs for its cycles
    if (armed[p][d] && (!valid || start)) begin
      armed[p][d] = 0;
      open[p][d] = 1;
      opened_at[p][d] = cycle;
      if (d == Rx) partner_go_backs[p] = env.partner[p].replay_tx.go_backs;
    end
    if (open[p][d] && cycle == opened_at[p][d] + window_cycles[p]) begin
      open[p][d]   = 0;
      ending[p][d] = 1;
      if (d == Rx) partner_go_backs[p] = env.partner[p].replay_tx.go_backs - partner_go_backs[p];
    end
    in_window = open[p][d];

    // A flit cut short never reaches the channel, so its beats count as empty
    if ((cut || (valid && start)) && beat[p][d] >= 0) begin
      cause_cycles[p][d][CauseNoFlit] += current[p][d].window_beats;
      beat[p][d] = -1;
    end
    if (valid && start) begin
      beat[p][d] = 0;
      current[p][d].first_beat = cycle;
      current[p][d].window_beats = 0;
      current[p][d].in_window = in_window;
      current[p][d].w_refused = |w_refused_history[4:1];
      current[p][d].w_taken = |w_taken_history[4:1];
    end
    if (!valid || beat[p][d] < 0) begin
      if (in_window) cause_cycles[p][d][CauseNoFlit]++;
      return;
    end
    ikr_flit_codec::unstripe(assembly[p][d], beat[p][d], data);
    if (in_window) current[p][d].window_beats++;
    beat[p][d]++;
    if (beat[p][d] == FlitBeats) begin
      current[p][d].flit = assembly[p][d];
      if (current[p][d].window_beats != 0) unresolved[p][d]++;
      waiting[p][d].push_back(current[p][d]);
      beat[p][d] = -1;
    end
  endfunction

  function void check_closed(int p, int d);
    if (!ending[p][d] || unresolved[p][d] != 0) return;
    if (beat[p][d] >= 0 && current[p][d].window_beats != 0) return;
    ending[p][d] = 0;
    closed[p][d] = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Wire flits against the channel's records, in order
  // ---------------------------------------------------------------------------
  // A good flit must show the control its sender gave it; FEC may have to repair it first
  function bit agrees(const ref ikr_flit_t flit, input ikr_channel::record_t record);
    ikr_flit_t copy;
    ikr_codeword_status_e status[FecCodewords];
    if (record.uncorrectable) return 1;
    if (ikr_flit_codec::get_control(flit) == record.control) return 1;
    copy = flit;
    if (!ikr_flit_codec::decode(copy, env.cfg.fec_enable, status)) return 0;
    return ikr_flit_codec::get_control(copy) == record.control;
  endfunction

  function void match(int p, int d);
    ikr_channel channel = d == Tx ? env.downstream[p] : env.upstream[p];
    while (waiting[p][d].size() != 0 && channel.records.size() != 0) begin
      int found = -1;
      for (int i = 0; i < channel.records.size() && i < 4; i++)
      if (agrees(waiting[p][d][0].flit, channel.records[i])) begin
        found = i;
        break;
      end
      if (found < 0) begin
        // A flit on the wire without a record; its beats count as empty
        wire_flit_t orphan = waiting[p][d].pop_front();
        if (orphan.window_beats != 0) begin
          mismatches[p][d]++;
          unresolved[p][d]--;
          cause_cycles[p][d][CauseNoFlit] += orphan.window_beats;
        end
        continue;
      end
      repeat (found) begin
        void'(channel.records.pop_front());
        if (open[p][d] || ending[p][d]) mismatches[p][d]++;
      end
      resolve(p, d, waiting[p][d].pop_front(), channel.records.pop_front());
    end
  endfunction

  function void resolve(int p, int d, wire_flit_t flit, ikr_channel::record_t record);
    ikr_slot_cause_e cause;
    ikr_link_control_t control = record.control;
    bit training = control.flit_type == FlitTraining;
    bit from_detect = training && flit.flit[3][7];

    if (d == Tx) cause = tx_cause(p, flit, record);
    else begin
      cause = ikr_slot_cause_e'(record.cause);
      if (!record.uncorrectable && !training) design_takes(p, control, flit.first_beat);
    end

    if (d == Rx) begin
      if (record.uncorrectable) bad_run[p]++;
      else if (bad_run[p] != 0) begin
        last_bad_run[p] = bad_run[p];
        last_bad_run_end[p] = cycle;
        bad_run[p] = 0;
      end
    end

    // Recovery: training after payload or NOP flits on this wire. The design's own must follow a
    // run of RECOVERY_RUN uncorrectable flits or the partner's TS1.
    if (training && !in_training[p][d] && seen_l0[p][d] && !from_detect) begin
      if (flit.in_window) recoveries[p][d]++;
      if (d == Tx && bad_run[p] < RecoveryRun && !(in_training[p][Rx] && seen_l0[p][Rx]) &&
          !(last_bad_run[p] >= RecoveryRun && cycle - last_bad_run_end[p] <= RecoveryReach))
        $display(
            "port %0d tx: recovery at %0t without %0d uncorrectable flits in a row before it",
            p,
            $time,
            RecoveryRun
        );
    end
    if (from_detect) seen_l0[p][d] = 0;
    if (!training) seen_l0[p][d] = 1;
    in_training[p][d] = training;

    if (trace && (open[p][d] || ending[p][d]))
      $display(
          "slot_trace %0t cycle %0d port %0d %s first beat %0d %s seq %0d ack %0d nak %s+%0d%s: %s",
          $time,
          cycle,
          p,
          direction_name(
              d
          ),
          flit.first_beat,
          control.flit_type.name(),
          control.sequence_number,
          control.ack,
          control.nak_kind.name(),
          control.nak_offset,
          record.uncorrectable ? " uncorrectable" : "",
          cause.name()
      );
    cause_cycles[p][d][cause] += flit.window_beats;
    if (flit.window_beats != 0) unresolved[p][d]--;
    if (!flit.in_window) return;
    if (record.uncorrectable) begin
      uncorrectable[p][d]++;
      if (cause inside {CauseSelective, CauseGoBack, CauseUnowed}) lost_resends[p][d]++;
      if (!training && control.nak_kind inside {NakSelective, NakGoBackN, ikr_flit_codec::NakRepeat})
        lost_naks[p][1-d]++;
    end else if (!training && control.nak_kind == NakGoBackN) go_back_naks[p][1-d]++;
  endfunction

  // ---------------------------------------------------------------------------
  // The design's transmitter, by the rules of the Replay chapter, section Transmitter
  // ---------------------------------------------------------------------------
  function void restart(int p);
    acked[p] = 0;
    next[p]  = 0;
    for (int s = 0; s < SeqSpace; s++) begin
      naked[p][s] = 0;
      selective_owed[p][s] = 0;
      go_back_owed[p][s] = 0;
      request_grace[p][s] = 0;
    end
    retiring[p].delete();
    ack_progress[p]  = cycle;
    go_back_until[p] = 0;
  endfunction

  function void go_back(int p, bit [SeqWidth-1:0] first);
    if (trace && open[p][Tx])
      $display(
          "slot_trace %0t cycle %0d port %0d tx go back from %0d, A %0d S %0d",
          $time,
          cycle,
          p,
          first,
          acked[p],
          next[p]
      );
    for (bit [SeqWidth-1:0] s = first; s != next[p]; s++) begin
      naked[p][s] = 0;
      go_back_owed[p][s]++;
      if (selective_owed[p][s] != 0) request_grace[p][s] = cycle + RequestGrace;
      selective_owed[p][s] = 0;
    end
    go_back_until[p] = cycle + GoBackLag;
    if (open[p][Tx]) go_backs[p][Tx]++;
  endfunction

  function bit unacked(int p, bit [SeqWidth-1:0] sequence_number);
    return SeqWidth'(sequence_number - acked[p]) < SeqWidth'(next[p] - acked[p]);
  endfunction

  // Ack and NAK of a good partner flit, at its last beat on the wire
  function void design_takes(int p, ikr_link_control_t control, longint unsigned first_beat);
    bit [  SeqWidth:0] step;
    bit [SeqWidth-1:0] naked_sequence;
    step = (SeqWidth + 1)'(SeqWidth'(control.ack - (acked[p] - 1)));
    if (step >= 1 && step <= (SeqWidth + 1)'(SeqWidth'(next[p] - acked[p]))) begin
      retiring[p].push_back('{due: cycle + RetireDelay, first: acked[p], last: control.ack + 1});
      for (bit [SeqWidth-1:0] s = acked[p]; s != SeqWidth'(control.ack + 1); s++) naked[p][s] = 0;
      acked[p] = control.ack + 1;
      ack_progress[p] = cycle;
    end
    if (!(control.nak_kind inside {NakSelective, NakGoBackN, ikr_flit_codec::NakRepeat})) return;
    naked_sequence = control.ack + 1 + SeqWidth'(control.nak_offset);
    if (!unacked(p, naked_sequence)) return;
    // A repeat is a first NAK while the NAKed flag is clear, and is dropped once it is set
    if (control.nak_kind == ikr_flit_codec::NakRepeat && naked[p][naked_sequence]) return;
    if (control.nak_kind != NakGoBackN && !naked[p][naked_sequence]) begin
      naked[p][naked_sequence] = 1;
      selective_owed[p][naked_sequence]++;
    end else go_back(p, naked_sequence);
  endfunction

  function ikr_slot_cause_e tx_cause(int p, const ref wire_flit_t flit,
                                     input ikr_channel::record_t record);
    ikr_link_control_t control = record.control;
    bit [SeqWidth-1:0] sequence_number = control.sequence_number;
    if (control.flit_type == FlitTraining) begin
      if (flit.flit[3][7]) restart(p);
      return CauseNoFlit;
    end

    // After recovery the transmitter goes back from A
    if (in_training[p][Tx] && seen_l0[p][Tx] && next[p] != acked[p]) go_back(p, acked[p]);
    if (next[p] == acked[p]) ack_progress[p] = cycle;

    if (control.flit_type == FlitNop) begin
      next[p] = sequence_number;
      if (SeqWidth'(next[p] - acked[p]) >= SeqWidth'(WindowFlits)) return CauseNopWindowFull;
      if (flit.w_refused) return CauseNopBlocked;
      if (flit.w_taken) return CauseNopFilling;
      return CauseNopIdle;
    end
    if (control.flit_type != FlitPayload) return CauseUnowed;
    if (sequence_number == next[p]) begin
      if (flit.first_beat <= go_back_until[p]) go_back_owed[p][sequence_number]++;
      next[p]++;
      return CauseNew;
    end

    // Resend: a first selective NAK, else a go-back, else the ack timer from A
    if (selective_owed[p][sequence_number] != 0) begin
      selective_owed[p][sequence_number]--;
      return CauseSelective;
    end
    if (request_grace[p][sequence_number] >= flit.first_beat) begin
      request_grace[p][sequence_number] = 0;
      return CauseSelective;
    end
    if (go_back_owed[p][sequence_number] != 0) begin
      go_back_owed[p][sequence_number]--;
      return CauseGoBack;
    end
    if (sequence_number == acked[p] && cycle - ack_progress[p] >= AckTimeout) begin
      ack_timer_go_backs[p]++;
      go_back(p, acked[p]);
      go_back_owed[p][sequence_number]--;
      return CauseGoBack;
    end
    if (open[p][Tx] && details[p] < DetailLimit) begin
      details[p]++;
      $display(
          "port %0d tx: resend of %0d at %0t owed by no NAK, timer or recovery (A %0d, S %0d, %0d cycles since A moved)",
          p, sequence_number, $time, acked[p], next[p], cycle - ack_progress[p]);
    end
    return CauseUnowed;
  endfunction
endclass
