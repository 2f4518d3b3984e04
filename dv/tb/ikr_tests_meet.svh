// Directed tests of the host slave's response, containment and reset rules

// Port numbers are ints used as indices, so their upper bits go unread.
// verilator lint_off UNUSEDSIGNAL
// Turns of one response channel between the two ports, from what the testbench sees each cycle
class ikr_turn_watch;
  string channel;
  ikr_env env;
  int unsigned bound = 1;  // responses of the other port while one waits
  longint unsigned cycle;
  longint unsigned ready_since[PortCount];
  int unsigned passed[PortCount];
  int unsigned passed_most[PortCount];
  int unsigned given_count[PortCount];
  int unsigned contended[PortCount];
  int unsigned stretch[PortCount];
  int unsigned stretches;
  longint unsigned waited[PortCount];
  bit [2:0] state;
  longint unsigned state_since;
  int unsigned errors;

  function new(string channel, ikr_env env);
    this.channel = channel;
    this.env = env;
  endfunction

  function void error(string what);
    errors++;
    env.error($sformatf("%s turns: %s", channel, what));
  endfunction

  static function string ports_named(bit [1:0] ports);
    if (ports == 2'b11) return "ports 0 and 1";
    return ports[0] ? "port 0" : "port 1";
  endfunction

  // One line per run of cycles in which a response was free to leave and not given
  function void log_state(bit [2:0] next);
    if (next == state) return;
    if (state[1:0] != 0)
      $display(
          "%s wait: cycles %0d to %0d, %s waiting%s",
          channel,
          state_since,
          cycle - 1,
          ports_named(
              state[1:0]
          ),
          state[2] ? ", valid and not ready" : ""
      );
    state = next;
    state_since = cycle;
  endfunction

  // Each port gets at least half of a stretch with both ports waiting, rounded down
  function void close_stretch();
    int unsigned given = stretch[0] + stretch[1];
    if (given == 0) return;
    stretches++;
    for (int p = 0; p < PortCount; p++) begin
      if (stretch[p] < given / 2)
        error($sformatf(
              "port %0d got %0d of %0d in a stretch ending at cycle %0d with both ports waiting",
              p,
              stretch[p],
              given,
              cycle
              ));
      contended[p] += stretch[p];
      stretch[p] = 0;
    end
  endfunction

  // One cycle: the ports with a response free to leave, the port whose response was taken (or
  // -1), and whether a response sat on the channel unaccepted. Returns the since-text for the log.
  function string step(bit [1:0] waiting, int given, bit held);
    bit [1:0] not_given;
    bit contended_now;
    string since = "";
    cycle++;
    for (int p = 0; p < PortCount; p++)
    if (waiting[p] && ready_since[p] == 0) ready_since[p] = cycle;

    // Turns of the other port while one waits
    for (int p = 0; p < PortCount; p++) begin
      not_given[p] = waiting[p] && given != p;
      if (not_given[p]) waited[p]++;
      if (waiting[p] && given == 1 - p) begin
        passed[p]++;
        if (passed[p] > passed_most[p]) passed_most[p] = passed[p];
        if (passed[p] > bound)
          error($sformatf(
                "port %0d has waited since cycle %0d through %0d of port %0d",
                p,
                ready_since[p],
                passed[p],
                1 - p
                ));
      end
    end
    log_state({held, not_given});

    contended_now = waiting == 2'b11;
    if (contended_now && given >= 0) stretch[given]++;
    if (!contended_now) close_stretch();

    if (given >= 0) begin
      since = ready_since[given] != 0 ? $sformatf("free since cycle %0d", ready_since[given]) :
          "not yet seen free";
      since = $sformatf("%s, after %0d of port %0d", since, passed[given], 1 - given);
      given_count[given]++;
      passed[given] = 0;
      ready_since[given] = 0;
    end
    return since;
  endfunction

  function void finish(int unsigned minimum);
    int unsigned both;
    log_state(3'b000);
    close_stretch();
    both = contended[0] + contended[1];
    for (int p = 0; p < PortCount; p++)
    $display(
        "%s port %0d: %0d given, %0d while both ports waited, %0d cycles waited, at most %0d of port %0d in one wait",
        channel,
        p,
        given_count[p],
        contended[p],
        waited[p],
        passed_most[p],
        1 - p
    );
    if (both != 0)
      $display(
          "%s share with both ports waiting: port 0 %.1f%%, port 1 %.1f%% of %0d in %0d stretches",
          channel,
          100.0 * real'(contended[0]) / real'(both),
          100.0 * real'(contended[1]) / real'(both),
          both,
          stretches
      );
    if (both < minimum)
      error($sformatf(
            "only %0d given while both ports waited, under the %0d the share needs", both, minimum
            ));
    $display("%s turn checks: %0d errors", channel, errors);
  endfunction
endclass

// Passes the partners' TLPs on to coverage, and keeps each completion with its time of sending
class ikr_sent_log extends ikr_partner_observer;
  ikr_partner_observer next;
  ikr_tlp completions[PortCount][$];

  function new(ikr_partner_observer next);
    this.next = next;
  endfunction

  virtual function void flit_seen(int unsigned port, ikr_flit_t flit,
                                  ikr_codeword_status_e status[FecCodewords]);
    if (next != null) next.flit_seen(port, flit, status);
  endfunction

  virtual function void flit_lost(int unsigned port);
    if (next != null) next.flit_lost(port);
  endfunction

  virtual function void tlp_sent(int unsigned port, ikr_tlp tlp);
    if (tlp.kind == KindCplData) completions[port].push_back(tlp);
    if (next != null) next.tlp_sent(port, tlp);
  endfunction

  virtual function void tlp_received(int unsigned port, ikr_tlp tlp);
    if (next != null) next.tlp_received(port, tlp);
  endfunction
endclass

class ikr_tests_meet extends ikr_tests_mutant_checks;
  localparam bit [15:0] StarvationMax = 16'hFFFF;
  localparam int unsigned BacklogBytes = 2048;
  localparam int unsigned StallCycles = 300;
  localparam int unsigned DeliveryCycles = 500;
  localparam int unsigned AnswerCycles = 2000;
  localparam int unsigned ErrCplStatus = 3;
  localparam int unsigned ErrUnsupportedRequest = 9;
  localparam int unsigned SettleCycles = 1500;
  localparam bit [AxiIdWidth-1:0] ProbeId = 8'h3C;
  localparam bit [AddrWidth-1:0] ProbeRegion = 64'h3000_0000;
  localparam int unsigned FailedMrd = 2;
  localparam int SplitReadId = 'h40;
  localparam int TimedReadId = 'h45;
  localparam int unsigned TimedMrd = 1;
  localparam bit [31:0] ControlReset = 32'h0000_0220;
  localparam bit [31:0] SeverityReset = 32'h003B_FEA7;
  localparam bit [31:0] MaskReset = 32'h0000_F800;
  localparam int unsigned AdmissionTimeout = 3200;
  localparam int unsigned ReadSlots = 32;
  localparam bit [31:0] ControlDisable = 32'h0000_0004;

  typedef struct {
    string what;
    bit write;
    bit [AddrWidth-1:0] address;
    int unsigned bytes;
    bit [1:0] burst;
    bit [2:0] size;
    bit [1:0] want;
  } form_case_t;

  int unsigned backlog_from [PortCount];
  int unsigned backlog_slot;
  int unsigned probe_slot;
  int unsigned queue_ahead;

  function new(ikr_env env);
    super.new(env);
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function string resp_name(bit [1:0] resp);
    case (resp)
      AxiRespOkay: return "OKAY";
      AxiRespSlverr: return "SLVERR";
      AxiRespDecerr: return "DECERR";
      default: return "EXOKAY";
    endcase
  endfunction

  // Poll LINK_STATUS until LINK_UP; last_down is the start of the last poll that read it clear
  task wait_up_after(int port, int unsigned max_polls, output bit ok,
                     output longint unsigned last_down);
    bit [2:0] state;
    bit up;
    ok = 0;
    last_down = env.host.cycle;
    for (int unsigned i = 0; i < max_polls; i++) begin
      longint unsigned start = env.host.cycle;
      env.link_state(port, state, up);
      if (up && state == 3'd3) begin
        ok = 1;
        return;
      end
      last_down = start;
      env.wait_cycles(16);
    end
    error($sformatf("port %0d did not reach L0", port));
  endtask

  // The partner stops returning credit, and host writes to the port are queued until the
  // port's posted queue is full and W stops for both ports
  task build_backlog(int port, output bit ok);
    int unsigned still;
    int unsigned beat_seen;
    int unsigned queued_seen;
    env.write_register(port_reg(port, PortStarvation), 32'(StarvationMax));
    backlog_from[port] = env.partner[port].received.size();
    env.knobs[port].withhold_credits = 1;
    ok = 0;
    for (int unsigned i = 0; i < 40000; i++) begin
      if (env.host.aw_queue.size() == 0 && env.host.w_queue.size() < 2) begin
        void'(sb.host_write(
            port,
            ikr_env::MmioBase[port] + WriteRegion + AddrWidth'(PageBytes * backlog_slot),
            random_bytes(
                BacklogBytes
            ),
            port_id(
                port)
        ));
        backlog_slot++;
      end
      if (env.host.w_queue.size() != 0 && env.host.w_queue.size() == queued_seen &&
          env.host.w_beat == beat_seen)
        still++;
      else still = 0;
      queued_seen = env.host.w_queue.size();
      beat_seen   = env.host.w_beat;
      if (still >= StallCycles) begin
        ok = 1;
        $display("port %0d backlog: W stopped after %0d writes, %0d TLPs at the partner", port,
                 sb.host_writes[port].size(),
                 env.partner[port].received.size() - backlog_from[port]);
        return;
      end
      @(posedge env.pipe_vif[0].clk);
    end
    error($sformatf("port %0d backlog: W never stopped", port));
  endtask

  // Short writes to the port behind a stopped W, each waiting for its AW handshake; returns how
  // many were taken before AW stopped too, at most the limit
  task fill_admission(int port, int unsigned limit, output int unsigned taken);
    taken = 0;
    while (taken < limit) begin
      ikr_host_request request = sb.host_write(
          port,
          ikr_env::MmioBase[port] + WriteRegion + AddrWidth'(PageBytes * backlog_slot),
          random_bytes(
              64
          ),
          port_id(
              port)
      );
      backlog_slot++;
      for (int unsigned i = 0; i < 40 && request.transfer.issued == 0; i++)
      @(posedge env.pipe_vif[0].clk);
      if (request.transfer.issued == 0) return;
      taken++;
    end
  endtask

  // Return every credit withheld since the backlog began
  function void release_backlog(int port);
    env.knobs[port].withhold_credits = 0;
    for (int i = backlog_from[port]; i < env.partner[port].received.size(); i++) begin
      ikr_tlp tlp = env.partner[port].received[i];
      int c = int'(tlp.tlp_class());
      env.partner[port].own_header_limit[c] += 1;
      env.partner[port].own_data_limit[c] += DataCreditWidth'(tlp.data_units());
    end
  endfunction

  // A 64-byte write or read of its own page on the probe region, outside the scoreboard
  function ikr_axi_transfer probe_write(int port);
    bit [AddrWidth-1:0] address = ikr_env::MmioBase[port] + ProbeRegion +
        AddrWidth'(PageBytes * probe_slot);
    probe_slot++;
    return env.host.write(address, random_bytes(64), ProbeId);
  endfunction

  function ikr_axi_transfer probe_read(int port);
    bit [AddrWidth-1:0] address = ikr_env::MmioBase[port] + ProbeRegion +
        AddrWidth'(PageBytes * probe_slot);
    probe_slot++;
    return env.host.read(address, 64, ProbeId);
  endfunction

  // TLPs the port's partner received at or above an address, since a request count
  function int unsigned tlps_at(int port, bit [AddrWidth-1:0] address, int unsigned from);
    int unsigned count;
    for (int unsigned i = from; i < env.partner[port].received.size(); i++) begin
      ikr_tlp tlp = env.partner[port].received[i];
      if (tlp.kind inside {KindMemWrite, KindMemRead} && tlp.address >= address &&
          tlp.address < address + 64)
        count++;
    end
    return count;
  endfunction

  task wait_transfer(ikr_axi_transfer transfer, int unsigned max_cycles);
    for (int unsigned i = 0; i < max_cycles && !transfer.done; i++) @(posedge env.pipe_vif[0].clk);
  endtask

  // The response a rule gives, and no TLP of it at the partner
  function void expect_refused(string what, int port, ikr_axi_transfer transfer, bit [1:0] want,
                               int unsigned received_from);
    if (!transfer.done) begin
      error($sformatf("%s: no response", what));
      return;
    end
    $display("%s: AW or AR at %0d, answered %s at %0d", what, transfer.issued, resp_name(
             transfer.resp), transfer.finished);
    if (transfer.resp != want)
      error($sformatf(
            "%s: answered %s, expected %s", what, resp_name(transfer.resp), resp_name(want)));
    if (tlps_at(port, transfer.address, received_from) != 0)
      error($sformatf("%s: a TLP of the refused request reached the partner", what));
  endfunction

  // ---------------------------------------------------------------------------
  // Port not available at the AW or AR handshake
  // ---------------------------------------------------------------------------
  // A write and a read handed over in the last cycles of port 0's soft reset or the first cycles
  // after it, the write queued behind writes to port 1 that W cannot take, so that it is not
  // admitted at once. The backlog clears well after port 0 has trained.
  task untrained_case(bit before_release, output bit ok);
    longint unsigned last_down;
    ikr_axi_transfer write;
    ikr_axi_transfer read;
    int unsigned received_from;
    int unsigned taken;
    string when = before_release ? "in the last cycles of reset" : "after the reset";
    env.write_register(port_reg(0, ikr_env::PortControl),
                       ikr_env::ControlEnable | ControlSoftReset);
    env.wait_cycles(200);
    forget_port(0);
    sb.restart(0);
    build_backlog(1, ok);
    if (!ok) return;
    received_from = env.partner[0].received.size();
    if (before_release) begin
      fill_admission(1, queue_ahead, taken);
      write = probe_write(0);
      read  = probe_read(0);
    end
    env.write_register(port_reg(0, ikr_env::PortControl), ikr_env::ControlEnable);
    if (!before_release) begin
      fill_admission(1, queue_ahead, taken);
      write = probe_write(0);
      read  = probe_read(0);
    end
    wait_up_after(0, 400, ok, last_down);
    if (!ok) return;
    $display("port 0 untrained until cycle %0d, write AW at %0d, read AR at %0d", last_down,
             write.issued, read.issued);
    if (write.issued == 0 || write.issued > last_down || read.issued == 0 ||
        read.issued > last_down)
      error($sformatf(
            "stimulus: AW at %0d or AR at %0d not while port 0 was untrained (until %0d)",
            write.issued,
            read.issued,
            last_down
            ));
    env.wait_cycles(SettleCycles);
    release_backlog(1);
    wait_transfer(write, 20000);
    wait_transfer(read, 20000);
    env.wait_cycles(DeliveryCycles);
    expect_refused({"write handed over ", when}, 0, write, AxiRespSlverr, received_from);
    expect_refused({"read handed over ", when}, 0, read, AxiRespSlverr, received_from);
    stop_traffic(ok);
  endtask

  // A write handed over while port 0 is contained, behind the same backlog, with the release
  // written before the backlog clears
  task contained_case(output bit ok);
    longint unsigned released;
    longint unsigned contained;
    ikr_axi_transfer write;
    int unsigned received_from;
    int unsigned taken;
    bit [31:0] status;
    sb.restart(0);
    build_backlog(1, ok);
    if (!ok) return;
    env.partner[0].send(malformed_write());
    wait_contained(0, 4000, ok, contained);
    if (!ok) return;
    received_from = env.partner[0].received.size();
    fill_admission(1, queue_ahead, taken);
    write = probe_write(0);
    env.wait_cycles(50);
    env.write_register(port_reg(0, ikr_env::PortErrorStatus), 32'h0000_FFFF);
    env.write_register(port_reg(0, PortCommand), 32'h2);
    released = env.host.cycle;
    env.write_register(port_reg(0, PortCommand), 32'h1);
    for (int i = 0; i < 400; i++) begin
      read_port(0, ikr_env::PortLinkStatus, status);
      if ((status & StatusContained) == 0) break;
      env.wait_cycles(16);
    end
    $display("port 0 contained at %0d, write AW at %0d, RELEASE at %0d, released %0d", contained,
             write.issued, released, (status & StatusContained) == 0);
    if (write.issued == 0 || write.issued >= released)
      error($sformatf(
            "stimulus: AW at %0d not while port 0 was contained (RELEASE at %0d)",
            write.issued,
            released
            ));
    restore_partner(0);
    if ((status & StatusContained) != 0)
      $display("the release waits for the queued write, so it is admitted while contained");
    else begin
      wait_port_up(0, 400, ok);
      if (!ok) return;
      env.wait_cycles(SettleCycles);
    end
    release_backlog(1);
    wait_transfer(write, 20000);
    env.wait_cycles(DeliveryCycles);
    expect_refused("write handed over while port 0 was contained", 0, write, AxiRespSlverr,
                   received_from);
    if ((status & StatusContained) != 0) begin
      release_port(0, ok);
      if (!ok) return;
    end
    stop_traffic(ok);
  endtask

  // A write handed over while port 0 is available, put in reset before the backlog clears
  task reset_before_admission_case(output bit ok);
    ikr_axi_transfer write;
    int unsigned received_from;
    int unsigned taken;
    sb.restart(0);
    build_backlog(1, ok);
    if (!ok) return;
    received_from = env.partner[0].received.size();
    fill_admission(1, queue_ahead, taken);
    write = probe_write(0);
    for (int unsigned i = 0; i < 200 && write.issued == 0; i++) @(posedge env.pipe_vif[0].clk);
    env.write_register(port_reg(0, ikr_env::PortControl),
                       ikr_env::ControlEnable | ControlSoftReset);
    if (write.done)
      error(
          $sformatf(
          "stimulus: the write was answered %s before port 0 went into reset", resp_name(write.resp)
          ));
    release_backlog(1);
    wait_transfer(write, 20000);
    env.wait_cycles(DeliveryCycles);
    expect_refused("write handed over before port 0's soft reset and admitted in it", 0, write,
                   AxiRespSlverr, received_from);
    env.write_register(port_reg(0, ikr_env::PortControl), ikr_env::ControlEnable);
    forget_port(0);
    wait_port_up(0, 400, ok);
    if (!ok) return;
    stop_traffic(ok);
  endtask

  task meet_unavailable_at_handshake();
    bit ok;
    bring_up(ok);
    if (!ok) return;
    for (int p = 0; p < PortCount; p++) port_traffic[p] = 0;

    // How many writes AW takes while W is stopped
    build_backlog(1, ok);
    if (!ok) return;
    fill_admission(1, 64, queue_ahead);
    $display("AW took %0d writes after W stopped", queue_ahead);
    release_backlog(1);
    stop_traffic(ok);
    queue_ahead = queue_ahead > 2 ? queue_ahead - 2 : 0;

    untrained_case(1, ok);
    if (!ok) return;
    untrained_case(0, ok);
    if (!ok) return;
    contained_case(ok);
    if (!ok) return;
    reset_before_admission_case(ok);
    if (!ok) return;

    // Port 1's writes all arrived, and port 0 carries traffic again
    sb.check_host_requests(1);
    sb.restart(0);
    for (int p = 0; p < PortCount; p++) port_traffic[p] = 1;
    traffic_run(4000);
  endtask

  // ---------------------------------------------------------------------------
  // Port reset with requests outstanding
  // ---------------------------------------------------------------------------
  // Reads, configuration reads and writes whose completions the partner holds back, and posted
  // writes whose data the full posted queue has not taken, when port 0 goes into soft reset.
  // Each is answered SLVERR while the port is still held in reset.
  task meet_reset_outstanding();
    bit ok;
    ikr_host_request held[$];
    ikr_axi_transfer writes[$];
    longint unsigned reset_at;
    longint unsigned last;
    int unsigned requests_from;
    int unsigned expected_requests;
    int unsigned open_writes;
    bring_up(ok);
    if (!ok) return;
    for (int p = 0; p < PortCount; p++) port_traffic[p] = 0;
    env.knobs[0].withhold_completions = 1;
    requests_from = env.completer[0].requests.size();

    // Non-posted requests the partner never answers, each on an ID of its own
    for (int i = 0; i < 6; i++) begin
      int unsigned bytes = 64 << (i % 4);
      held.push_back(sb.host_read(
                     0,
                     ikr_env::MmioBase[0] + ReadRegion + AddrWidth'(PageBytes * i + 64 * i),
                     bytes,
                     8'(8'h10 + i)
                     ));
      expected_requests += held[$].expected.size();
    end
    for (int i = 0; i < 3; i++) begin
      held.push_back(sb.config_write(
                     0, {8'd1, 5'(i), 3'd0, 10'(4 * i), 2'b00}, $urandom, 4'hF, 8'(8'h20 + i)));
      expected_requests++;
    end
    held.push_back(sb.config_read(0, {8'd1, 5'd7, 3'd0, 10'd8, 2'b00}, 8'h28));
    expected_requests++;
    for (int unsigned i = 0; i < 4000; i++) begin
      if (env.completer[0].requests.size() - requests_from >= expected_requests) break;
      @(posedge env.pipe_vif[0].clk);
    end
    if (env.completer[0].requests.size() - requests_from != expected_requests) begin
      error($sformatf(
            "port 0 partner saw %0d of %0d requests before the reset",
            env.completer[0].requests.size() - requests_from,
            expected_requests
            ));
      return;
    end

    // Posted writes held up by the full posted queue
    build_backlog(0, ok);
    if (!ok) return;
    foreach (sb.host_writes[0][i])
      if (!sb.host_writes[0][i].transfer.done) writes.push_back(sb.host_writes[0][i].transfer);
    foreach (held[i])
      if (held[i].transfer.done)
        error($sformatf(
              "port 0 request to %016h answered %s before the reset",
              held[i].transfer.address,
              resp_name(
                  held[i].transfer.resp
              )
              ));
    $display("port 0 at reset: %0d requests held by the partner, %0d writes not taken",
             held.size(), writes.size());
    if (writes.size() == 0) error("stimulus: no write waits on the full posted queue");

    // Soft reset, held long enough to see that nothing waits for the port
    reset_at = env.host.cycle;
    env.write_register(port_reg(0, ikr_env::PortControl),
                       ikr_env::ControlEnable | ControlSoftReset);
    env.wait_cycles(AnswerCycles);
    last = 0;
    foreach (held[i])
      if (held[i].transfer.done && held[i].transfer.finished > last)
        last = held[i].transfer.finished;
    foreach (writes[i]) if (writes[i].done && writes[i].finished > last) last = writes[i].finished;
    $display("MEASURE reset_outstanding_last_answer %0d cycles after SOFT_RESET was written",
             last > reset_at ? last - reset_at : 0);
    foreach (held[i]) begin
      ikr_axi_transfer transfer = held[i].transfer;
      string what = $sformatf(
          "%s %s to %016h outstanding at the reset",
          held[i].config_space ? "configuration" : "MMIO",
          transfer.write ? "write" : "read",
          transfer.address
      );
      if (!transfer.done) error({what, ": not answered while the port is in reset"});
      else if (transfer.resp != AxiRespSlverr)
        error($sformatf("%s: answered %s, expected SLVERR", what, resp_name(transfer.resp)));
    end
    foreach (writes[i]) begin
      if (!writes[i].done) open_writes++;
      else if (writes[i].resp != AxiRespSlverr)
        error($sformatf(
              "write to %016h whose data the port had not taken: answered %s after the reset, expected SLVERR",
              writes[i].address,
              resp_name(
                  writes[i].resp
              )
              ));
    end
    if (open_writes != 0)
      error($sformatf(
            "%0d writes whose data the port had not taken not answered while the port is in reset",
            open_writes
            ));

    // Out of reset, the port trains and carries traffic again
    env.write_register(port_reg(0, ikr_env::PortControl), ikr_env::ControlEnable);
    restore_partner(0);
    forget_port(0);
    wait_port_up(0, 400, ok);
    if (!ok) return;
    stop_traffic(ok);
    sb.check_host_requests(1);
    for (int p = 0; p < PortCount; p++) begin
      sb.restart(p);
      port_traffic[p] = 1;
    end
    traffic_run(4000);
  endtask

  // ---------------------------------------------------------------------------
  // Requests that meet a contained port
  // ---------------------------------------------------------------------------
  // Reads and a configuration write of port 0 held by the partner when a malformed TLP contains
  // the port, then new requests on the same and on fresh IDs. A RELEASE written to either port
  // before the error is ignored, and a soft reset does not end the containment.
  task meet_contained_requests();
    bit ok;
    bit [31:0] status;
    bit [31:0] link;
    longint unsigned contained;
    int unsigned requests_from;
    int unsigned l0_before;
    int unsigned received_from;
    ikr_tlp header;
    ikr_axi_transfer held_reads[$];
    ikr_axi_transfer held_cfg_write;
    ikr_axi_transfer held_cfg_read;
    ikr_axi_transfer late[$];
    ikr_axi_transfer same_id_read;
    ikr_axi_transfer same_id_write;
    ikr_bytes_t data;
    bring_up(ok);
    if (!ok) return;
    backpressure(1000, 800, 20);
    port_traffic[0] = 0;
    start_traffic();
    env.knobs[0].withhold_completions = 1;
    requests_from = env.completer[0].requests.size();

    // Held by the partner: two reads on ID 0x50, a CfgWr on 0x51, a CfgRd on 0x52
    held_reads.push_back(env.host.read(ikr_env::MmioBase[0] + ReadRegion, 256, 8'h50));
    held_reads.push_back(env.host.read(ikr_env::MmioBase[0] + ReadRegion + 64'h1000, 128, 8'h50));
    for (int k = 0; k < 4; k++) data.push_back(8'($urandom));
    held_cfg_write = env.host.write(ikr_env::ConfigBase + 64'h0010_0010, data, 8'h51);
    held_cfg_write.size = 3'd2;
    held_cfg_read = env.host.read(ikr_env::ConfigBase + 64'h0010_0020, 4, 8'h52);
    held_cfg_read.size = 3'd2;
    for (int unsigned i = 0; i < 4000 && env.completer[0].requests.size() - requests_from < 4; i++)
      @(posedge env.pipe_vif[0].clk);
    if (env.completer[0].requests.size() - requests_from != 4) begin
      error($sformatf(
            "port 0 partner saw %0d of 4 requests", env.completer[0].requests.size() - requests_from
            ));
      return;
    end

    // RELEASE to ports that are not contained
    l0_before = env.partner[1].l0_entries;
    env.write_register(port_reg(0, PortCommand), 32'h1);
    env.write_register(port_reg(1, PortCommand), 32'h1);
    env.wait_cycles(500);
    read_port(1, ikr_env::PortLinkStatus, link);
    if (env.partner[1].l0_entries != l0_before || link[2:0] != 3'd3 || link[4] != 1'b1)
      error($sformatf(
            "a RELEASE to port 1, not contained, retrained it: LINK_STATUS %08h, %0d L0 entries",
            link,
            env.partner[1].l0_entries - l0_before
            ));

    // Containment, then new requests. The one-beat read on ID 0x50 must follow the flushed
    // beats of that ID, or the host agent sees RLAST on the first beat of a four-beat read.
    header = malformed_write();
    env.partner[0].send(header);
    wait_contained(0, 4000, ok, contained);
    if (!ok) return;
    received_from = env.partner[0].received.size();
    same_id_read  = env.host.read(ikr_env::MmioBase[0] + ReadRegion + 64'h2000, 64, 8'h50);
    same_id_write = env.host.write(ikr_env::MmioBase[0] + WriteRegion, random_bytes(64), 8'h51);
    late.push_back(same_id_read);
    late.push_back(same_id_write);
    late.push_back(env.host.write(
                   ikr_env::MmioBase[0] + WriteRegion + 64'h1000, random_bytes(192), 8'h53));
    late.push_back(env.host.read(ikr_env::MmioBase[0] + ReadRegion + 64'h3000, 512, 8'h54));
    late.push_back(env.host.write(ikr_env::ConfigBase + 64'h0010_0030, data, 8'h55));
    late[$].size = 3'd2;
    late.push_back(env.host.read(ikr_env::ConfigBase + 64'h0010_0040, 4, 8'h56));
    late[$].size = 3'd2;
    for (int unsigned i = 0; i < 4 * ResponseBound && env.host.outstanding != 0; i++) begin
      bit all_done = held_cfg_write.done && held_cfg_read.done;
      foreach (held_reads[k]) all_done &= held_reads[k].done;
      foreach (late[k]) all_done &= late[k].done;
      if (all_done) break;
      @(posedge env.pipe_vif[0].clk);
    end
    foreach (held_reads[k])
      expect_refused($sformatf("read %0d held at containment", k), 0, held_reads[k], AxiRespSlverr,
                     received_from);
    expect_refused("CfgWr held at containment", 0, held_cfg_write, AxiRespSlverr, received_from);
    expect_refused("CfgRd held at containment", 0, held_cfg_read, AxiRespSlverr, received_from);
    foreach (late[k])
      expect_refused($sformatf("%s %0d to the contained port", late[k].write ? "write" : "read", k),
                     0, late[k], AxiRespSlverr, received_from);
    foreach (held_reads[k]) begin
      if (held_reads[k].done && held_reads[k].finished > contained + longint'(ResponseBound))
        error($sformatf(
              "read %0d held at containment answered %0d cycles after it",
              k,
              held_reads[k].finished - contained
              ));
    end

    // A soft reset keeps the containment, status and header log
    env.write_register(port_reg(0, ikr_env::PortControl),
                       ikr_env::ControlEnable | ControlSoftReset);
    env.wait_cycles(200);
    env.write_register(port_reg(0, ikr_env::PortControl), ikr_env::ControlEnable);
    env.wait_cycles(200);
    read_port(0, ikr_env::PortLinkStatus, link);
    if ((link & StatusContained) == 0) error("port 0 left containment through a soft reset");
    check_logged(0, ErrMalformed, header);

    // Quiesced, and still contained: the RELEASE written before the error was not kept
    for (int i = 0; i < 200; i++) begin
      read_port(0, ikr_env::PortLinkStatus, link);
      if ((link & StatusQuiesced) != 0) break;
      env.wait_cycles(16);
    end
    if ((link & StatusQuiesced) == 0)
      error($sformatf("port 0 never quiesced, LINK_STATUS %08h", link));
    env.wait_cycles(1000);
    read_port(0, ikr_env::PortLinkStatus, link);
    if ((link & StatusContained) == 0)
      error("port 0 released without a RELEASE written while contained");

    // Release and traffic on both ports
    restore_partner(0);
    release_port(0, ok);
    if (!ok) return;
    forget_port(0);
    sb.restart(0);
    port_traffic[0] = 1;
    env.wait_cycles(6000);
    stop_traffic(ok);
    check_all();
  endtask

  // ---------------------------------------------------------------------------
  // Burst forms and address decode
  // ---------------------------------------------------------------------------
  // Address beat fields the host agent does not drive, laid over its AW or AR while the
  // transfer is at the head of its queue. The agent drives LEN + 1 beats as for INCR.
  ikr_axi_transfer form_transfer[$];
  ikr_axi_ax_t form_fields[$];
  bit forms_running;
  bit [1:0] beat_resps[int][$];
  bit monitor_running;

  function void set_form(ikr_axi_transfer transfer, bit [1:0] burst, bit [2:0] size, bit lock = 0);
    ikr_axi_ax_t fields = '0;
    fields.burst = burst;
    fields.size  = size;
    fields.lock  = lock;
    form_transfer.push_back(transfer);
    form_fields.push_back(fields);
  endfunction

  function void lay_form(ikr_axi_transfer transfer, bit write);
    foreach (form_transfer[i]) begin
      if (form_transfer[i] != transfer) continue;
      if (write) begin
        env.host.vif.req.aw.burst = form_fields[i].burst;
        env.host.vif.req.aw.size  = form_fields[i].size;
        env.host.vif.req.aw.lock  = form_fields[i].lock;
      end else begin
        env.host.vif.req.ar.burst = form_fields[i].burst;
        env.host.vif.req.ar.size  = form_fields[i].size;
        env.host.vif.req.ar.lock  = form_fields[i].lock;
      end
    end
  endfunction

  task lay_forms();
    forms_running = 1;
    forever begin
      @(posedge env.pipe_vif[0].clk);
      #1ps;
      if (env.host.aw_queue.size() != 0) lay_form(env.host.aw_queue[0], 1);
      if (env.host.ar_queue.size() != 0) lay_form(env.host.ar_queue[0], 0);
    end
  endtask

  // Response of every R beat, by ID
  task watch_beats();
    monitor_running = 1;
    forever begin
      ikr_axi_req_t  req;
      ikr_axi_resp_t resp;
      @(posedge env.pipe_vif[0].clk);
      req  = env.host.vif.req;
      resp = env.host.vif.resp;
      if (resp.r_valid && req.r_ready) beat_resps[int'(resp.r.id)].push_back(resp.r.resp);
    end
  endtask

  function void start_monitors();
    if (!forms_running)
      fork
        lay_forms();
      join_none
    if (!monitor_running)
      fork
        watch_beats();
      join_none
  endfunction

  // Every R beat of a read carries the response
  function void expect_beats(string what, ikr_axi_transfer transfer, bit [1:0] want);
    int id = int'(transfer.id);
    if (!beat_resps.exists(id) || beat_resps[id].size() != transfer.beats()) begin
      error($sformatf(
            "%s: %0d R beats on ID %02h, expected %0d",
            what,
            beat_resps.exists(
                id
            ) ? beat_resps[id].size() : 0,
            id,
            transfer.beats()
            ));
      return;
    end
    foreach (beat_resps[id][k])
    if (beat_resps[id][k] != want)
      error($sformatf(
            "%s: R beat %0d answered %s, expected %s",
            what,
            k,
            resp_name(
                beat_resps[id][k]
            ),
            resp_name(
                want
            )
            ));
  endfunction

  // Each unsupported form, and an address in no window, answered by the bridge without a TLP.
  // FIXED with LEN 0 and LOCK set are carried as plain INCR.
  task meet_unsupported_forms();
    form_case_t cases[$];
    ikr_axi_transfer transfers[$];
    bit [AddrWidth-1:0] mmio = ikr_env::MmioBase[0] + WriteRegion;
    bit [AddrWidth-1:0] limit = ikr_env::MmioBase[0] + 64'h0000_0000_0100_0FBF;
    bit [AddrWidth-1:0] config_address = ikr_env::ConfigBase + 64'h0010_0040;
    int unsigned received_from[PortCount];
    bit ok;
    bring_up(ok);
    if (!ok) return;
    start_monitors();
    for (int p = 0; p < PortCount; p++) port_traffic[p] = 0;

    // A window limit inside a 4 KB page, so that a burst can pass it without crossing 4 KB
    env.write_wide(ikr_env::RegMmioLimit[0], limit);
    cases = '{
        '{"FIXED write, LEN 3", 1, mmio + 64'h1000, 256, AxiBurstFixed, 3'd6, AxiRespSlverr},
        '{"FIXED read, LEN 3", 0, mmio + 64'h2000, 256, AxiBurstFixed, 3'd6, AxiRespSlverr},
        '{"WRAP write, LEN 3", 1, mmio + 64'h3000, 256, AxiBurstWrap, 3'd6, AxiRespSlverr},
        '{"WRAP read, LEN 1", 0, mmio + 64'h4000, 128, AxiBurstWrap, 3'd6, AxiRespSlverr},
        '{"reserved burst write", 1, mmio + 64'h5000, 64, 2'b11, 3'd6, AxiRespSlverr},
        '{"reserved burst read", 0, mmio + 64'h6000, 64, 2'b11, 3'd6, AxiRespSlverr},
        '{"SIZE 128 bytes write", 1, mmio + 64'h7000, 64, AxiBurstIncr, 3'd7, AxiRespSlverr},
        '{"SIZE 128 bytes read", 0, mmio + 64'h8000, 64, AxiBurstIncr, 3'd7, AxiRespSlverr},
        '{"write across 4 KB", 1, mmio + 64'h9FC0, 128, AxiBurstIncr, 3'd6, AxiRespSlverr},
        '{"read across 4 KB", 0, mmio + 64'hAFE0, 96, AxiBurstIncr, 3'd6, AxiRespSlverr},
        '{"write past the window limit", 1, limit - 64'h3F, 128, AxiBurstIncr, 3'd6, AxiRespSlverr},
        '{"read past the window limit", 0, limit - 64'h2F, 100, AxiBurstIncr, 3'd6, AxiRespSlverr},
        '{"configuration write, LEN 1", 1, config_address, 128, AxiBurstIncr, 3'd2, AxiRespSlverr},
        '{"configuration read, LEN 1", 0, config_address, 128, AxiBurstIncr, 3'd2, AxiRespSlverr},
        '{
            "configuration write, SIZE 8 bytes",
            1,
            config_address,
            8,
            AxiBurstIncr,
            3'd3,
            AxiRespSlverr
        },
        '{
            "configuration read, SIZE 64 bytes",
            0,
            config_address,
            64,
            AxiBurstIncr,
            3'd6,
            AxiRespSlverr
        },
        '{
            "write between the windows",
            1,
            64'h0000_0008_0000_0000,
            64,
            AxiBurstIncr,
            3'd6,
            AxiRespDecerr
        },
        '{
            "read between the windows",
            0,
            64'h0000_0008_0000_1000,
            256,
            AxiBurstIncr,
            3'd6,
            AxiRespDecerr
        },
        '{
            "write above the last window",
            1,
            64'hFFFF_FFFF_FFFF_F000,
            128,
            AxiBurstIncr,
            3'd6,
            AxiRespDecerr
        }
    };
    for (int p = 0; p < PortCount; p++) received_from[p] = env.partner[p].received.size();
    foreach (cases[i]) begin
      ikr_axi_transfer transfer;
      bit [AxiIdWidth-1:0] id = 8'(8'h60 + i);
      if (cases[i].write)
        transfer = env.host.write(cases[i].address, random_bytes(cases[i].bytes), id);
      else transfer = env.host.read(cases[i].address, cases[i].bytes, id);
      set_form(transfer, cases[i].burst, cases[i].size);
      transfers.push_back(transfer);
    end
    env.wait_host_idle(20000, ok);
    env.wait_cycles(DeliveryCycles);
    foreach (cases[i]) begin
      if (!transfers[i].done) begin
        error($sformatf(
              "%s: no response, %0d host responses missing", cases[i].what, env.host.outstanding));
        continue;
      end
      if (transfers[i].resp != cases[i].want)
        error($sformatf(
              "%s: answered %s, expected %s",
              cases[i].what,
              resp_name(
                  transfers[i].resp
              ),
              resp_name(
                  cases[i].want
              )
              ));
      if (!cases[i].write) expect_beats(cases[i].what, transfers[i], cases[i].want);
    end
    for (int p = 0; p < PortCount; p++)
      if (env.partner[p].received.size() != received_from[p])
        error($sformatf(
              "port %0d partner received %0d TLPs for requests the bridge refuses",
              p,
              env.partner[p].received.size() - received_from[p]
              ));

    // FIXED with LEN 0 and LOCK are carried as INCR; the scoreboard expects INCR
    env.write_wide(ikr_env::RegMmioLimit[0], ikr_env::MmioBase[0] + ikr_env::MmioSize - 1);
    set_form(sb.host_write(0, mmio + 64'hC010, random_bytes(48), 8'h7A).transfer, AxiBurstFixed,
             3'd6);
    set_form(sb.host_read(0, mmio + 64'hD000, 64, 8'h7B).transfer, AxiBurstFixed, 3'd6);
    set_form(sb.host_write(1, ikr_env::MmioBase[1] + 64'h0E00, random_bytes(64), 8'h7C).transfer,
             AxiBurstIncr, 3'd6, 1);
    set_form(sb.host_read(1, ikr_env::MmioBase[1] + ReadRegion + 64'h0F00, 256, 8'h7D).transfer,
             AxiBurstIncr, 3'd6, 1);
    env.wait_host_idle(20000, ok);
    stop_traffic(ok);
    check_all();
    for (int p = 0; p < PortCount; p++) port_traffic[p] = 1;
    traffic_run(4000);
  endtask

  // ---------------------------------------------------------------------------
  // Completion errors
  // ---------------------------------------------------------------------------
  // SLVERR on the two beats of one 128-byte MRd of a split read, partner data on the others
  function void expect_split_beats(string what, ikr_axi_transfer read, int id, int failed);
    if (!read.done) begin
      error($sformatf("%s: no response", what));
      return;
    end
    if (beat_resps[id].size() != read.beats()) begin
      error($sformatf("%s: %0d R beats for a read of %0d", what, beat_resps[id].size(), read.beats()
            ));
      return;
    end
    foreach (beat_resps[id][k]) begin
      bit [1:0] want = k / 2 == failed ? AxiRespSlverr : AxiRespOkay;
      if (beat_resps[id][k] != want)
        error($sformatf(
              "%s: R beat %0d answered %s, expected %s",
              what,
              k,
              resp_name(
                  beat_resps[id][k]
              ),
              resp_name(
                  want
              )
              ));
      if (want == AxiRespOkay)
        for (int b = 0; b < 64; b++)
        if (read.data[64*k+b] != env.completer[0].read_byte(
                read.address + AddrWidth'(64 * k + b)
            )) begin
          error($sformatf(
                "%s: R beat %0d byte %0d is %02h, partner memory holds %02h",
                what,
                k,
                b,
                read.data[64*k+b],
                env.completer[0].read_byte(
                    read.address + AddrWidth'(64 * k + b)
                )
                ));
          break;
        end
    end
  endfunction

  // The partner's answers to port 0, chosen per request: a 1 KB read split into eight MRds of
  // 128 bytes with the third answered UR, a CfgWr answered UR, a CfgRd answered CA, and a CfgWr
  // answered only after its completion timeout. Every error is non-fatal or advisory, so the
  // port stays in service.
  task meet_completion_errors();
    bit ok;
    bit [31:0] value;
    bit [31:0] link;
    bit [15:0] unexpected_before;
    int unsigned requests_from;
    ikr_axi_transfer read;
    ikr_axi_transfer cfg_write;
    ikr_axi_transfer cfg_read;
    ikr_axi_transfer late_write;
    ikr_axi_transfer timed_read;
    ikr_tlp requests[$];
    ikr_tlp first_failure;
    ikr_tlp late_completion;
    ikr_bytes_t data;
    longint unsigned now;
    bring_up(ok, 32'h0000_0021);
    if (!ok) return;
    start_monitors();
    for (int p = 0; p < PortCount; p++) port_traffic[p] = 0;
    env.knobs[0].withhold_completions = 1;
    env.write_register(port_reg(0, PortCplTimeout), 50);
    requests_from = env.completer[0].requests.size();
    beat_resps.delete();

    read = env.host.read(ikr_env::MmioBase[0] + ReadRegion + 64'h4000, 1024, 8'(SplitReadId));
    for (int k = 0; k < 4; k++) data.push_back(8'($urandom));
    cfg_write = env.host.write(ikr_env::ConfigBase + 64'h0010_0100, data, 8'h41);
    cfg_write.size = 3'd2;
    cfg_read = env.host.read(ikr_env::ConfigBase + 64'h0010_0104, 4, 8'h42);
    cfg_read.size = 3'd2;
    late_write = env.host.write(ikr_env::ConfigBase + 64'h0010_0108, data, 8'h43);
    late_write.size = 3'd2;
    timed_read = env.host.read(ikr_env::MmioBase[0] + ReadRegion + 64'h8000, 512, 8'(TimedReadId));
    for (int unsigned i = 0; i < 4000 && env.completer[0].requests.size() - requests_from < 15; i++)
      @(posedge env.pipe_vif[0].clk);
    for (int unsigned i = requests_from; i < env.completer[0].requests.size(); i++)
      requests.push_back(env.completer[0].requests[i]);
    if (requests.size() != 15) begin
      error($sformatf("port 0 partner saw %0d of 15 requests", requests.size()));
      return;
    end

    // The failing MRd's completion goes first, so that its header is the one logged
    now = env.phy[0].cycle;
    foreach (requests[i]) begin
      ikr_tlp request = requests[i];
      if (request.kind == KindMemRead && request.address == read.address + 128 * FailedMrd) begin
        first_failure = env.completer[0].completion(request, CplUnsupported, 0);
        env.completer[0].queue(first_failure, now);
      end
    end
    foreach (requests[i]) begin
      ikr_tlp request = requests[i];
      case (request.kind)
        KindMemRead:
        if (request.address != read.address + 128 * FailedMrd &&
            request.address != timed_read.address + 128 * TimedMrd)
          env.completer[0].complete_read(request, now + 200);
        KindCfgWrite:
        if (request.address[11:0] == 12'h100)
          env.completer[0].queue(env.completer[0].completion(request, CplUnsupported, 0),
                                 now + 200);
        else late_completion = env.completer[0].completion(request, CplSuccess, 0);
        KindCfgRead:
        env.completer[0].queue(env.completer[0].completion(request, CplAbort, 0), now + 200);
        default: error($sformatf("unexpected request %s", request.describe()));
      endcase
    end
    if (first_failure == null || late_completion == null) begin
      error("the failing MRd or the CfgWr to time out was not seen at the partner");
      return;
    end
    for (int unsigned i = 0; i < 4000 && !(read.done && cfg_write.done && cfg_read.done); i++)
      @(posedge env.pipe_vif[0].clk);

    // SLVERR only on the beats of the failing MRd
    expect_split_beats("read with an MRd answered UR", read, SplitReadId, FailedMrd);
    if (!cfg_write.done || cfg_write.resp != AxiRespSlverr)
      error($sformatf(
            "CfgWr answered UR: B %s, done %0d, expected SLVERR",
            resp_name(
                cfg_write.resp
            ),
            cfg_write.done
            ));
    expect_beats("CfgRd answered CA", cfg_read, AxiRespSlverr);
    check_logged(0, ErrCplStatus, first_failure);

    // The CfgWr and one MRd of the second read time out, and the CfgWr's completion afterwards
    // is dropped as unexpected
    for (int unsigned i = 0; i < 30000 && !(late_write.done && timed_read.done); i++)
      @(posedge env.pipe_vif[0].clk);
    expect_split_beats("read with an MRd timed out", timed_read, TimedReadId, TimedMrd);
    if (!late_write.done || late_write.resp != AxiRespSlverr)
      error($sformatf(
            "CfgWr without a completion: B %s, done %0d, expected SLVERR by timeout",
            resp_name(
                late_write.resp
            ),
            late_write.done
            ));
    read_port(0, ikr_env::PortErrorStatus, value);
    if (!value[ErrCplTimeout])
      error($sformatf("ERROR_STATUS %04h lacks the completion timeout", value[15:0]));
    read_port(0, PortErrorCount + 16'(4 * ErrUnexpectedCpl), value);
    unexpected_before = value[15:0];
    env.completer[0].queue(late_completion, env.phy[0].cycle);
    env.wait_cycles(DeliveryCycles);
    read_port(0, PortErrorCount + 16'(4 * ErrUnexpectedCpl), value);
    if (value[15:0] != unexpected_before + 1)
      error($sformatf(
            "the CfgWr's completion after its timeout counted %0d unexpected completions, expected 1",
            value[15:0] - unexpected_before
            ));
    read_port(0, ikr_env::PortLinkStatus, link);
    if ((link & StatusContained) != 0) error("non-fatal and advisory errors contained port 0");

    // The port still carries traffic
    restore_partner(0);
    stop_traffic(ok);
    for (int p = 0; p < PortCount; p++) begin
      sb.restart(p);
      port_traffic[p] = 1;
    end
    traffic_run(4000);
  endtask

  // ---------------------------------------------------------------------------
  // Register resets
  // ---------------------------------------------------------------------------
  task expect_register(int port, bit [15:0] offset, bit [31:0] want, string what);
    bit [31:0] value;
    read_port(port, offset, value);
    if (value != want)
      error($sformatf("port %0d %s reads %08h, expected %08h", port, what, value, want));
  endtask

  // Windows and identities as bring-up writes them, without CONFIG_BASE or ENABLE
  task write_windows();
    for (int p = 0; p < PortCount; p++) begin
      env.write_wide(ikr_env::RegMmioBase[p], ikr_env::MmioBase[p]);
      env.write_wide(ikr_env::RegMmioLimit[p], ikr_env::MmioBase[p] + ikr_env::MmioSize - 1);
      env.write_wide(port_reg(p, ikr_env::PortDmaBase), ikr_env::DmaBase);
      env.write_wide(port_reg(p, ikr_env::PortDmaLimit), ikr_env::DmaLimit);
      env.write_register(port_reg(p, ikr_env::PortIdentity), {8'd0, 8'(p), ikr_env::RequesterId[p]
                         });
    end
    configure_msi();
  endtask

  task pulse_presetn();
    @(posedge env.pipe_vif[0].clk);
    #1ps;
    ikr_hold_presetn = 1;
    env.wait_cycles(8);
    @(posedge env.pipe_vif[0].clk);
    #1ps;
    ikr_hold_presetn = 0;
    env.wait_cycles(2);
  endtask

  // presetn with both links in L0, then with port 0 held in soft reset and port 1 contained,
  // then rst_n alone, each checked against the Registers chapter's list of effects
  task meet_register_resets();
    bit ok;
    bit [31:0] value;
    bit [31:0] count_before;
    longint unsigned contained;
    int unsigned l0_before[PortCount];
    int unsigned received_other;
    int unsigned received_from;
    ikr_tlp stray;
    ikr_tlp malformed;
    ikr_axi_transfer write;
    ikr_axi_transfer read;
    bring_up(ok);
    if (!ok) return;
    for (int p = 0; p < PortCount; p++) port_traffic[p] = 0;

    // An advisory error with a header on port 0, and control values away from their reset
    stray = stray_completion(8'h11);
    env.partner[0].send(stray);
    env.wait_cycles(DeliveryCycles);
    read_port(0, PortErrorCount + 16'(4 * ErrUnexpectedCpl), count_before);
    env.write_register(port_reg(0, PortMask), 32'h0000_F801);
    env.write_register(port_reg(0, PortSeverity), 32'h0000_0000);
    env.write_register(port_reg(0, PortCplTimeout), 32'd1000);
    env.write_register(port_reg(0, PortStarvation), 32'd20);
    for (int p = 0; p < PortCount; p++) l0_before[p] = env.partner[p].l0_entries;

    // presetn with both links in L0
    pulse_presetn();
    for (int p = 0; p < PortCount; p++) begin
      expect_register(p, ikr_env::PortControl, ControlReset, "PORT_CONTROL after presetn");
      read_port(p, ikr_env::PortLinkStatus, value);
      if (value[2:0] != 3'd3 || env.partner[p].l0_entries != l0_before[p])
        error($sformatf("port %0d link left L0 on presetn: LINK_STATUS %08h", p, value));
    end
    expect_register(0, PortMask, MaskReset, "ERROR_MASK after presetn");
    expect_register(0, PortSeverity, SeverityReset, "ERROR_SEVERITY after presetn");
    expect_register(0, PortCplTimeout, 32'd50000, "CPL_TIMEOUT after presetn");
    expect_register(0, PortStarvation, 32'd10, "STARVATION_TIMEOUT after presetn");
    read_port(0, ikr_env::PortErrorStatus, value);
    if (!value[ErrUnexpectedCpl])
      error($sformatf(
            "port 0 ERROR_STATUS %04h lost the unexpected completion on presetn", value[15:0]));
    expect_register(0, PortErrorCount + 16'(4 * ErrUnexpectedCpl), count_before,
                    "ERROR_COUNT1 after presetn");
    check_logged(0, ErrUnexpectedCpl, stray);

    // Windows empty, the configuration window at address 0, ENABLE clear
    received_from = env.partner[0].received.size();
    write = probe_write(0);
    wait_transfer(write, AnswerCycles);
    expect_refused("MMIO write after presetn", 0, write, AxiRespDecerr, received_from);
    read = env.host.read(64'h0, 4, 8'h44);
    read.size = 3'd2;
    wait_transfer(read, AnswerCycles);
    expect_refused("configuration read at address 0 with ENABLE clear", 0, read, AxiRespSlverr,
                   received_from);
    write_windows();
    received_other = env.partner[1].received.size();
    write = probe_write(0);
    read = probe_read(1);
    wait_transfer(write, AnswerCycles);
    wait_transfer(read, AnswerCycles);
    env.wait_cycles(DeliveryCycles);
    expect_refused("MMIO write in L0 with ENABLE clear", 0, write, AxiRespSlverr, received_from);
    expect_refused("MMIO read in L0 with ENABLE clear", 1, read, AxiRespSlverr, received_other);

    // ENABLE again: the port is available at once, without training
    env.write_register(port_reg(0, ikr_env::PortControl), ikr_env::ControlEnable);
    env.write_register(port_reg(1, ikr_env::PortControl), ikr_env::ControlEnable);
    read = env.host.read(64'h0, 4, 8'h44);
    read.size = 3'd2;
    write = probe_write(0);
    wait_transfer(read, AnswerCycles);
    wait_transfer(write, AnswerCycles);
    if (!read.done || read.resp != AxiRespOkay || read.data.size() != 4)
      error($sformatf(
            "configuration read at address 0 after ENABLE: %s, done %0d",
            resp_name(
                read.resp
            ),
            read.done
            ));
    else begin
      bit [31:0] want = env.completer[0].read_config(28'h0);
      bit [31:0] seen = {read.data[3], read.data[2], read.data[1], read.data[0]};
      if (seen != want)
        error($sformatf(
              "configuration read at address 0 returned %08h, the partner holds %08h", seen, want));
    end
    if (!write.done || write.resp != AxiRespOkay)
      error($sformatf("MMIO write after ENABLE: %s, done %0d", resp_name(write.resp), write.done));
    for (int p = 0; p < PortCount; p++)
      if (env.partner[p].l0_entries != l0_before[p])
        error($sformatf("port %0d trained again after presetn", p));

    // presetn with port 0 held in soft reset and port 1 contained
    env.write_wide(ikr_env::RegConfigBase, ikr_env::ConfigBase);
    env.write_register(port_reg(0, ikr_env::PortControl),
                       ikr_env::ControlEnable | ControlSoftReset);
    malformed = malformed_write();
    env.partner[1].send(malformed);
    wait_contained(1, 4000, ok, contained);
    if (!ok) return;

    // presetn clears LINK_NUMBER, so it waits until port 1's disable flits are out
    for (int i = 0; i < 200; i++) begin
      read_port(1, ikr_env::PortLinkStatus, value);
      if (value[2:0] == 3'd5) break;
      env.wait_cycles(16);
    end
    if (value[2:0] != 3'd5)
      error($sformatf("contained port 1 did not reach disabled: LINK_STATUS %08h", value));
    env.wait_cycles(2000);
    forget_port(0);
    pulse_presetn();
    expect_register(0, ikr_env::PortControl, ControlReset, "PORT_CONTROL after presetn");
    read_port(1, ikr_env::PortLinkStatus, value);
    if ((value & StatusContained) == 0) error("port 1 left containment on presetn");
    check_logged(1, ErrMalformed, malformed);
    env.wait_cycles(3000);
    read_port(0, ikr_env::PortLinkStatus, value);
    if (value[2:0] != 3'd0 || env.partner[0].link_up())
      error($sformatf(
            "port 0 left soft reset on presetn but did not wait in detect: LINK_STATUS %08h", value
            ));
    env.configure(1);
    configure_msi();
    wait_port_up(0, 400, ok);
    if (!ok) return;
    restore_partner(1);
    release_port(1, ok);
    if (!ok) return;

    // rst_n alone: register values kept, error state cleared, links train again
    env.write_register(port_reg(0, PortSeverity), SeverityReset & ~32'h0000_000C);
    env.partner[0].send(stray_completion(8'h12));
    env.wait_cycles(DeliveryCycles);
    stop_traffic(ok);
    @(posedge env.pipe_vif[0].clk);
    #1ps;
    ikr_hold_rst_n = 1;
    env.wait_cycles(2);
    sb.stopped = 1;
    forget_all();
    env.wait_cycles(20);
    @(posedge env.pipe_vif[0].clk);
    #1ps;
    ikr_hold_rst_n = 0;
    sb.stopped = 0;
    env.wait_link_up(400, ok);
    if (!ok) begin
      error("links did not train again after rst_n");
      return;
    end
    expect_register(0, PortSeverity, SeverityReset & ~32'h0000_000C, "ERROR_SEVERITY after rst_n");
    expect_register(0, ikr_env::PortControl, ikr_env::ControlEnable, "PORT_CONTROL after rst_n");
    for (int p = 0; p < PortCount; p++) begin
      expect_register(p, ikr_env::PortErrorStatus, 32'h0, "ERROR_STATUS after rst_n");
      expect_register(p, PortErrorCount + 16'(4 * ErrUnexpectedCpl), 32'h0,
                      "ERROR_COUNT1 after rst_n");
      expect_register(p, PortErrorCount + 16'(4 * ErrMalformed), 32'h0, "ERROR_COUNT0 after rst_n");
      read_port(p, ikr_env::PortLinkStatus, value);
      if ((value & (StatusContained | StatusHeaderLogValid)) != 0)
        error($sformatf(
              "port %0d LINK_STATUS %08h after rst_n, header log or containment kept", p, value));
    end

    // Traffic on the windows kept by the register file
    for (int p = 0; p < PortCount; p++) begin
      sb.restart(p);
      port_traffic[p] = 1;
    end
    traffic_run(4000);
  endtask

  // ---------------------------------------------------------------------------
  // Response order
  // ---------------------------------------------------------------------------
  typedef struct {
    bit [AxiIdWidth-1:0] id;
    int port;
    bit config_space;
  } order_entry_t;

  order_entry_t ar_order_seen[PortCount][$];
  order_entry_t aw_order_seen[PortCount][$];
  int burst_id[PortCount];
  int unsigned order_errors;
  int unsigned bursts_seen[PortCount];
  int unsigned b_seen[PortCount];
  bit order_running;

  function order_entry_t decode_entry(ikr_axi_ax_t ax);
    order_entry_t entry;
    entry.id = ax.id;
    entry.config_space = ax.addr[63:29] == ikr_env::ConfigBase[63:29];
    entry.port = entry.config_space ? int'(ax.addr[28]) : (ax.addr >= ikr_env::MmioBase[1] ? 1 : 0);
    return entry;
  endfunction

  function void order_error(string what);
    order_errors++;
    error(what);
  endfunction

  // R of a port in AR order and one burst at a time; B of a port's posted writes in AW order,
  // and of its CfgWr likewise
  task watch_order();
    order_running = 1;
    for (int p = 0; p < PortCount; p++) burst_id[p] = -1;
    forever begin
      ikr_axi_req_t  req;
      ikr_axi_resp_t resp;
      @(posedge env.pipe_vif[0].clk);
      req  = env.host.vif.req;
      resp = env.host.vif.resp;
      if (req.ar_valid && resp.ar_ready) begin
        order_entry_t entry = decode_entry(req.ar);
        ar_order_seen[entry.port].push_back(entry);
      end
      if (req.aw_valid && resp.aw_ready) begin
        order_entry_t entry = decode_entry(req.aw);
        aw_order_seen[entry.port].push_back(entry);
      end
      if (resp.r_valid && req.r_ready) begin
        int port = -1;
        for (int p = 0; p < PortCount; p++) begin
          if (burst_id[p] == int'(resp.r.id)) port = p;
          else if (burst_id[p] < 0 && ar_order_seen[p].size() != 0 &&
                   ar_order_seen[p][0].id == resp.r.id && port < 0)
            port = p;
        end
        if (port < 0) begin
          string heads = "";
          for (int p = 0; p < PortCount; p++) begin
            string head = "idle";
            if (burst_id[p] >= 0) head = $sformatf("burst of ID %02h open", burst_id[p]);
            else if (ar_order_seen[p].size() != 0)
              head = $sformatf("next ID %02h", ar_order_seen[p][0].id);
            heads = {heads, $sformatf(" port %0d: %s", p, head)};
          end
          order_error($sformatf("R beat of ID %02h out of its port's order:%s", resp.r.id, heads));
        end else begin
          if (burst_id[port] < 0) begin
            burst_id[port] = int'(resp.r.id);
            void'(ar_order_seen[port].pop_front());
            bursts_seen[port]++;
          end
          if (resp.r.last) burst_id[port] = -1;
        end
      end
      if (resp.b_valid && req.b_ready) begin
        int port = -1;
        int at = -1;
        for (int p = 0; p < PortCount && at < 0; p++)
        foreach (aw_order_seen[p][i])
        if (aw_order_seen[p][i].id == resp.b.id) begin
          port = p;
          at   = i;
          break;
        end
        if (at < 0) order_error($sformatf("B of ID %02h with no write seen", resp.b.id));
        else begin
          for (int i = 0; i < at; i++)
          if (aw_order_seen[port][i].config_space == aw_order_seen[port][at].config_space)
            order_error($sformatf(
                        "port %0d B of ID %02h before the B of an earlier %s of ID %02h",
                        port,
                        resp.b.id,
                        aw_order_seen[port][i].config_space ? "CfgWr" : "posted write",
                        aw_order_seen[port][i].id
                        ));
          aw_order_seen[port].delete(at);
          b_seen[port]++;
        end
      end
    end
  endtask

  // Host reads and writes of both ports on many IDs, with partner latency spread wide so that
  // completions return out of issue order, and R and B ready at random
  task meet_response_order();
    bit ok;
    int unsigned next_id[PortCount];
    bring_up(ok);
    if (!ok) return;
    backpressure(600, 900, 20);
    if (!order_running)
      fork
        watch_order();
      join_none
    for (int p = 0; p < PortCount; p++) begin
      env.completer[p].latency_min = 4;
      env.completer[p].latency_max = 1200;
    end
    for (int unsigned round = 0; round < 120; round++) begin
      for (int p = 0; p < PortCount; p++) begin
        // A fresh ID for each request, reused only once its earlier user is answered
        bit [AxiIdWidth-1:0] id = 8'({p[0], 1'b0, 6'(next_id[p])});
        int unsigned draw = $urandom_range(99);
        next_id[p]++;
        if (draw < 45) void'(random_host_read(p));
        else if (draw < 55) void'(random_config(p));
        else void'(random_host_write(p));
        if (draw < 45) sb.host_reads[p][$].transfer.id = id;
        else if (draw >= 55) sb.host_writes[p][$].transfer.id = id;
      end
      while (env.host.outstanding > 40) @(posedge env.pipe_vif[0].clk);
      env.wait_cycles($urandom_range(20));
    end
    stop_traffic(ok);
    for (int p = 0; p < PortCount; p++)
      $display("port %0d: %0d R bursts and %0d B checked for order", p, bursts_seen[p], b_seen[p]);
    check_all();
  endtask

  // ---------------------------------------------------------------------------
  // DMA master responses
  // ---------------------------------------------------------------------------
  bit [AddrWidth-1:0] read_error_address[$];
  int unsigned read_error_beat[$];
  bit [1:0] read_error_resp[$];
  bit read_errors_running;

  // RRESP of chosen beats of port 0's AXI memory, laid over the OKAY it drives
  task lay_read_errors();
    read_errors_running = 1;
    forever begin
      ikr_axi_memory memory = env.memory[0];
      @(posedge env.pipe_vif[0].clk);
      #1ps;
      if (memory.r_queue.size() == 0 || !memory.vif.resp.r_valid) continue;
      foreach (read_error_address[i])
      if (memory.r_queue[0].ax.addr == read_error_address[i] &&
            memory.r_queue[0].beat == read_error_beat[i])
        memory.vif.resp.r.resp = read_error_resp[i];
    end
  endtask

  function ikr_tlp dma_request(bit [AddrWidth-1:0] address, int unsigned bytes,
                               bit [TagWidth-1:0] tag);
    ikr_tlp tlp = env.requester[0].read(address, bytes, 0);
    void'(env.requester[0].untagged.pop_back());
    tlp.tag = tag;
    sb.dma_reads[0].push_back(tlp);
    env.partner[0].send(tlp);
    return tlp;
  endfunction

  function void completions_of(ikr_tlp request, int unsigned from, ref ikr_tlp found[$]);
    found.delete();
    for (int unsigned i = from; i < env.partner[0].received.size(); i++) begin
      ikr_tlp tlp = env.partner[0].received[i];
      if (tlp.kind inside {KindCpl, KindCplData} && tlp.tag == request.tag &&
          tlp.requester_id == request.requester_id)
        found.push_back(tlp);
    end
  endfunction

  // One completion without data, status completer abort, byte count and lower address of the
  // first completion
  function void expect_abort(string what, ikr_tlp request, int unsigned from);
    ikr_tlp found[$];
    int unsigned first;
    int unsigned count;
    completions_of(request, from, found);
    ikr_completer::read_span(request, first, count);
    if (found.size() != 1) begin
      error($sformatf("%s: %0d completions, expected one completer abort", what, found.size()));
      return;
    end
    if (found[0].kind != KindCpl || found[0].status != CplAbort ||
        int'(found[0].byte_count) != count ||
        found[0].lower_address != 7'(request.address + AddrWidth'(first)) ||
        found[0].completer_id != ikr_env::RequesterId[0])
      error($sformatf(
            "%s: completion %s, expected Cpl CA byte count %0d lower address %02h",
            what,
            found[0].describe(),
            count,
            7'(request.address + AddrWidth'(first))
            ));
  endfunction

  // Completions with data that carry the AXI memory's bytes
  function void expect_data(string what, ikr_tlp request, int unsigned from);
    ikr_tlp found[$];
    int unsigned first;
    int unsigned count;
    ikr_bytes_t data;
    completions_of(request, from, found);
    ikr_completer::read_span(request, first, count);
    foreach (found[i]) begin
      int unsigned offset = int'(found[i].lower_address[1:0]);
      if (found[i].kind != KindCplData || found[i].status != CplSuccess) begin
        error($sformatf("%s: completion %s", what, found[i].describe()));
        return;
      end
      for (int unsigned k = offset; k < found[i].payload.size() && data.size() < count; k++)
      data.push_back(found[i].payload[k]);
    end
    if (data.size() != count) begin
      error($sformatf("%s: %0d of %0d bytes returned", what, data.size(), count));
      return;
    end
    foreach (data[k])
    if (data[k] != env.memory[0].read_byte(request.address + AddrWidth'(first + k))) begin
      error($sformatf(
            "%s: byte %0d is %02h, AXI memory holds %02h",
            what,
            k,
            data[k],
            env.memory[0].read_byte(
                request.address + AddrWidth'(first + k)
            )
            ));
      return;
    end
  endfunction

  // SLVERR and DECERR read beats give one completer abort each, and SLVERR write responses
  // count like OKAY, so the MSI and the read behind them go out
  task meet_dma_error_responses();
    bit ok;
    int unsigned from;
    int unsigned msi_bursts;
    ikr_requester requester;
    ikr_tlp slverr_read;
    ikr_tlp decerr_read;
    ikr_tlp good_read;
    ikr_tlp after_write;
    ikr_tlp write;
    ikr_tlp msi;
    bit [AddrWidth-1:0] base = ikr_env::DmaBase + ReadRegion;
    bring_up(ok);
    if (!ok) return;
    for (int p = 0; p < PortCount; p++) port_traffic[p] = 0;
    if (!read_errors_running)
      fork
        lay_read_errors();
      join_none

    // The test reads the completions from the partner's log itself
    requester = env.partner[0].requester;
    env.partner[0].requester = null;
    from = env.partner[0].received.size();
    read_error_address = '{base + 64'h140, base + 64'h1028};
    read_error_beat = '{1, 0};
    read_error_resp = '{AxiRespSlverr, AxiRespDecerr};
    slverr_read = dma_request(base + 64'h140, 256, 8'hA1);
    decerr_read = dma_request(base + 64'h1028, 16, 8'hA2);
    good_read = dma_request(base + 64'h2000, 128, 8'hA3);

    // A write answered SLVERR, then an MSI and a read of the written bytes
    env.memory[0].write_resp = AxiRespSlverr;
    write = env.requester[0].write(ikr_env::DmaBase + WriteRegion + 64'h3000, 128, 0);
    void'(env.requester[0].outbound.pop_back());
    env.partner[0].send(write);
    msi = env.requester[0].msi(5, 0);
    void'(env.requester[0].outbound.pop_back());
    env.partner[0].send(msi);
    after_write = dma_request(ikr_env::DmaBase + WriteRegion + 64'h3000, 128, 8'hA4);
    for (int unsigned i = 0; i < 8000; i++) begin
      ikr_tlp found[$];
      completions_of(after_write, from, found);
      if (found.size() != 0) break;
      @(posedge env.pipe_vif[0].clk);
    end
    env.wait_cycles(DeliveryCycles);
    expect_abort("DMA read with SLVERR on its second beat", slverr_read, from);
    expect_abort("DMA read with DECERR on its only beat", decerr_read, from);
    expect_data("DMA read after the two failed reads", good_read, from);
    expect_data("DMA read behind a write answered SLVERR", after_write, from);
    foreach (env.memory[0].bursts[i])
      if (env.memory[0].bursts[i].address == msi.address) msi_bursts++;
    if (msi_bursts != 1)
      error($sformatf("%0d MSI writes on AXI behind a write answered SLVERR, expected 1", msi_bursts
            ));

    // A read above the DMA window gets UR from the receive checker, logged with its header
    begin
      ikr_tlp outside = dma_request(ikr_env::DmaLimit + 64'h1001, 8, 8'hA5);
      ikr_tlp found[$];
      bit [31:0] value;
      void'(sb.dma_reads[0].pop_back());
      for (int unsigned i = 0; i < 4000 && found.size() == 0; i++) begin
        completions_of(outside, from, found);
        @(posedge env.pipe_vif[0].clk);
      end
      if (found.size() != 1 || found[0].kind != KindCpl || found[0].status != CplUnsupported ||
          found[0].completer_id != ikr_env::RequesterId[0])
        error($sformatf(
              "DMA read above the window: %0d completions%s",
              found.size(),
              found.size() != 0 ? {", first ", found[0].describe()} : ""
              ));
      check_logged(0, ErrUnsupportedRequest, outside);
      read_port(0, ikr_env::PortLinkStatus, value);
      if ((value & StatusContained) != 0) error("an unsupported request contained port 0");
    end

    // Back to the usual partner and memory
    env.memory[0].write_resp = AxiRespOkay;
    read_error_address.delete();
    read_error_beat.delete();
    read_error_resp.delete();
    env.partner[0].requester = requester;
    stop_traffic(ok);
    sb.check_dma_writes(0);
    for (int p = 0; p < PortCount; p++) begin
      sb.restart(p);
      port_traffic[p] = 1;
    end
    traffic_run(4000);
  endtask

  // ---------------------------------------------------------------------------
  // Admission timeout
  // ---------------------------------------------------------------------------
  // Port 0 holds its 32 read slots with reads the partner never answers. The next read waits at
  // AR until the admission timeout, with a port 1 read behind it. The waiting read gets SLVERR on
  // every beat after the flushed reads, and the port 1 read then goes through.
  task meet_admission_timeout();
    bit ok;
    bit [31:0] value;
    longint unsigned presented;
    longint unsigned contained;
    ikr_axi_transfer held[$];
    ikr_axi_transfer waiting;
    ikr_axi_transfer other;
    ikr_axi_transfer late;
    int unsigned requests_from;
    bring_up(ok);
    if (!ok) return;
    start_monitors();
    for (int p = 0; p < PortCount; p++) port_traffic[p] = 0;
    env.knobs[0].withhold_completions = 1;
    requests_from = env.completer[0].requests.size();
    for (int i = 0; i < ReadSlots; i++)
      held.push_back(
          env.host.read(
          ikr_env::MmioBase[0] + ReadRegion + AddrWidth'(PageBytes * i), 64, 8'(8'h10 + i % 16)));
    for (int unsigned i = 0; i < 4000; i++) begin
      if (env.completer[0].requests.size() - requests_from >= ReadSlots) break;
      @(posedge env.pipe_vif[0].clk);
    end
    if (env.completer[0].requests.size() - requests_from != ReadSlots) begin
      error($sformatf(
            "port 0 partner saw %0d of %0d reads",
            env.completer[0].requests.size() - requests_from,
            ReadSlots
            ));
      return;
    end
    env.wait_cycles(100);
    beat_resps.delete();
    presented = env.host.cycle;
    waiting = env.host.read(ikr_env::MmioBase[0] + ReadRegion + 64'h0010_0000, 256, 8'h3A);
    other = sb.host_read(1, ikr_env::MmioBase[1] + ReadRegion + 64'h1000, 128, 8'hBA).transfer;
    wait_contained(0, AdmissionTimeout + 2000, ok, contained);
    if (!ok) return;
    late = env.host.read(ikr_env::MmioBase[0] + ReadRegion + 64'h0020_0000, 64, 8'h3B);
    for (int unsigned i = 0; i < 4000 && env.host.outstanding != 0; i++)
      @(posedge env.pipe_vif[0].clk);

    $display("read waiting for a slot: presented at %0d, answered at %0d", presented,
             waiting.finished);
    if (waiting.done && waiting.finished < presented + longint'(AdmissionTimeout))
      error($sformatf(
            "the waiting read was answered %0d cycles after it was presented, before %0d",
            waiting.finished - presented,
            AdmissionTimeout
            ));
    expect_beats("read timed out waiting for a read slot", waiting, AxiRespSlverr);
    foreach (held[i]) begin
      if (!held[i].done || held[i].resp != AxiRespSlverr)
        error($sformatf(
              "read %0d holding a slot: %s, done %0d, expected SLVERR",
              i,
              resp_name(
                  held[i].resp
              ),
              held[i].done
              ));
      else if (held[i].finished > waiting.finished)
        error($sformatf("read %0d holding a slot answered after the timed-out read", i));
    end
    expect_beats("read to the contained port", late, AxiRespSlverr);
    if (!other.done || other.resp != AxiRespOkay)
      error($sformatf(
            "port 1 read behind the waiting read: %s, done %0d", resp_name(other.resp), other.done
            ));
    check_logged(0, ErrAdmissionTimeout, null);
    read_port(0, ikr_env::PortErrorStatus, value);
    $display("port 0 ERROR_STATUS %04h", value[15:0]);

    // Release and traffic
    restore_partner(0);
    release_port(0, ok);
    if (!ok) return;
    forget_port(0);
    stop_traffic(ok);
    sb.restart(0);
    check_all();
    for (int p = 0; p < PortCount; p++) begin
      sb.restart(p);
      port_traffic[p] = 1;
    end
    traffic_run(4000);
  endtask

  // ---------------------------------------------------------------------------
  // Disabled link and contained posted writes
  // ---------------------------------------------------------------------------
  // DISABLE_LINK with reads outstanding ends them with SLVERR, and the disabled port refuses new
  // requests. Then writes whose data the full posted queue has not taken when the port is
  // contained are answered SLVERR and their queued MWr are dropped and counted.
  task meet_disabled_and_contained_posted();
    bit ok;
    bit [31:0] value;
    longint unsigned contained;
    ikr_axi_transfer held[$];
    ikr_axi_transfer write;
    ikr_axi_transfer read;
    ikr_axi_transfer writes[$];
    int unsigned received_from;
    int unsigned requests_from;
    int unsigned okay_mwr;
    int unsigned arrived;
    bring_up(ok);
    if (!ok) return;
    start_monitors();
    for (int p = 0; p < PortCount; p++) port_traffic[p] = 0;

    // Reads held by the partner when the link is disabled
    env.knobs[0].withhold_completions = 1;
    requests_from = env.completer[0].requests.size();
    for (int i = 0; i < 4; i++)
      held.push_back(
          env.host.read(
          ikr_env::MmioBase[0] + ReadRegion + AddrWidth'(PageBytes * i), 128, 8'(8'h18 + i)));
    for (int unsigned i = 0; i < 4000 && env.completer[0].requests.size() - requests_from < 4; i++)
      @(posedge env.pipe_vif[0].clk);
    env.write_register(port_reg(0, ikr_env::PortControl), ikr_env::ControlEnable | ControlDisable);
    for (int i = 0; i < 200; i++) begin
      read_port(0, ikr_env::PortLinkStatus, value);
      if (value[2:0] == 3'd5) break;
      env.wait_cycles(16);
    end
    if (value[2:0] != 3'd5) error($sformatf("port 0 not disabled: LINK_STATUS %08h", value));
    for (int unsigned i = 0; i < AnswerCycles && env.host.outstanding != 0; i++)
      @(posedge env.pipe_vif[0].clk);
    foreach (held[i]) begin
      if (!held[i].done || held[i].resp != AxiRespSlverr)
        error($sformatf(
              "read %0d outstanding when the link was disabled: %s, done %0d",
              i,
              resp_name(
                  held[i].resp
              ),
              held[i].done
              ));
    end
    received_from = env.partner[0].received.size();
    write = probe_write(0);
    read = probe_read(0);
    wait_transfer(write, AnswerCycles);
    wait_transfer(read, AnswerCycles);
    expect_refused("write to the disabled port", 0, write, AxiRespSlverr, received_from);
    expect_refused("read to the disabled port", 0, read, AxiRespSlverr, received_from);
    read_port(0, ikr_env::PortErrorStatus, value);
    if (value[15:0] != 0)
      error($sformatf("port 0 ERROR_STATUS %04h after DISABLE_LINK", value[15:0]));

    // Soft reset while disabled, then train again
    env.write_register(port_reg(0, ikr_env::PortControl),
                       ikr_env::ControlEnable | ControlDisable | ControlSoftReset);
    env.write_register(port_reg(0, ikr_env::PortControl),
                       ikr_env::ControlEnable | ControlSoftReset);
    restore_partner(0);
    forget_port(0);
    env.write_register(port_reg(0, ikr_env::PortControl), ikr_env::ControlEnable);
    wait_port_up(0, 400, ok);
    if (!ok) return;
    sb.restart(0);

    // Contained with writes queued in the port and waiting on W
    build_backlog(0, ok);
    if (!ok) return;
    foreach (sb.host_writes[0][i]) begin
      if (!sb.host_writes[0][i].transfer.done) writes.push_back(sb.host_writes[0][i].transfer);
      else if (sb.host_writes[0][i].transfer.resp == AxiRespOkay)
        okay_mwr += sb.host_writes[0][i].expected.size();
    end
    env.partner[0].send(malformed_write());
    wait_contained(0, 4000, ok, contained);
    if (!ok) return;
    for (int unsigned i = 0; i < AnswerCycles && env.host.outstanding != 0; i++)
      @(posedge env.pipe_vif[0].clk);
    foreach (writes[i])
      if (!writes[i].done || writes[i].resp != AxiRespSlverr)
        error($sformatf(
              "write to %016h waiting on W at containment: %s, done %0d, expected SLVERR",
              writes[i].address,
              resp_name(
                  writes[i].resp
              ),
              writes[i].done
              ));
    arrived = env.completer[0].writes.size() - sb.completer_base[0];
    read_port(0, PortPostedDropped, value);
    $display(
        "port 0: %0d writes waiting on W, %0d MWr of OKAY writes, %0d at the partner, POSTED_DROPPED %0d",
        writes.size(), okay_mwr, arrived, value);
    if (writes.size() == 0) error("stimulus: no write waits on W at containment");
    if (value < okay_mwr - arrived)
      error($sformatf(
            "POSTED_DROPPED %0d, but %0d MWr accepted by the port never left it",
            value,
            okay_mwr - arrived
            ));

    // Release and traffic
    restore_partner(0);
    release_port(0, ok);
    if (!ok) return;
    forget_port(0);
    stop_traffic(ok);
    for (int p = 0; p < PortCount; p++) begin
      sb.restart(p);
      port_traffic[p] = 1;
    end
    traffic_run(4000);
  endtask

  // ---------------------------------------------------------------------------
  // One ID at the error responder and at a port
  // ---------------------------------------------------------------------------
  // Cycle the partner of a port first holds more requests or writes than a count, or 0
  task arrival_after(int port, bit writes, int unsigned count, int unsigned max_cycles,
                     output longint unsigned arrived);
    arrived = 0;
    for (int unsigned i = 0; i < max_cycles; i++) begin
      int unsigned seen = writes ? env.completer[port].writes.size() :
          env.completer[port].requests.size();
      if (seen > count) begin
        arrived = env.host.cycle;
        return;
      end
      @(posedge env.pipe_vif[0].clk);
    end
  endtask

  // With R and B ready one cycle in 20, a DECERR read and write keep their IDs at the bridge's
  // error responder for a long time. A port 0 read and write on those IDs must not reach the
  // partner before the DECERR answers are taken. A DECERR read behind a port 0 read of its ID
  // comes after the port's beats.
  task meet_error_responder_id();
    bit ok;
    bit [AddrWidth-1:0] nowhere = 64'h0000_0008_0000_0000;
    longint unsigned arrived;
    ikr_axi_transfer refused;
    ikr_axi_transfer held;
    ikr_axi_transfer later;
    int unsigned requests_from;
    int unsigned writes_from;
    bring_up(ok);
    if (!ok) return;
    for (int p = 0; p < PortCount; p++) port_traffic[p] = 0;

    // Read: error responder first, then port 0
    env.host.ready_rate = 50;
    requests_from = env.completer[0].requests.size();
    refused = env.host.read(nowhere, 1024, 8'h21);
    held = env.host.read(ikr_env::MmioBase[0] + ReadRegion, 64, 8'h21);
    arrival_after(0, 0, requests_from, 20000, arrived);
    if (!refused.done || refused.resp != AxiRespDecerr)
      error($sformatf("read in no window: %s, done %0d", resp_name(refused.resp), refused.done));
    $display("ID 21: DECERR read taken at %0d, last beat at %0d, port 0 MRd at the partner at %0d",
             refused.issued, refused.finished, arrived);
    if (arrived == 0) error("port 0 read on the ID of a DECERR read never reached the partner");
    else if (arrived < refused.finished)
      error($sformatf(
            "port 0 MRd on ID 21 at %0d, before the DECERR read's last beat at %0d",
            arrived,
            refused.finished
            ));

    // Write: error responder first, then port 0
    writes_from = env.completer[0].writes.size();
    refused = env.host.write(nowhere + 64'h1000, random_bytes(256), 8'h22);
    later = env.host.write(ikr_env::MmioBase[0] + WriteRegion, random_bytes(64), 8'h22);
    arrival_after(0, 1, writes_from, 20000, arrived);
    if (!refused.done || refused.resp != AxiRespDecerr)
      error($sformatf("write in no window: %s, done %0d", resp_name(refused.resp), refused.done));
    $display("ID 22: DECERR write taken at %0d, B at %0d, port 0 MWr at the partner at %0d",
             refused.issued, refused.finished, arrived);
    if (arrived == 0) error("port 0 write on the ID of a DECERR write never reached the partner");
    else if (arrived < refused.finished)
      error($sformatf(
            "port 0 MWr on ID 22 at %0d, before the DECERR write's B at %0d",
            arrived,
            refused.finished
            ));
    env.wait_host_idle(20000, ok);

    // Read: port 0 first, held by the partner for 1,000 cycles, then the error responder. The
    // host agent sees RLAST on the first beat of the four-beat read if the DECERR beat passes.
    env.host.ready_rate = 1000;
    env.completer[0].latency_min = 1000;
    env.completer[0].latency_max = 1000;
    held = env.host.read(ikr_env::MmioBase[0] + ReadRegion + 64'h1000, 256, 8'h23);
    refused = env.host.read(nowhere + 64'h2000, 64, 8'h23);
    env.wait_host_idle(20000, ok);
    if (!ok) error("reads on ID 23 were not answered");
    else if (held.resp != AxiRespOkay || refused.resp != AxiRespDecerr)
      error($sformatf(
            "port 0 read %s and read in no window %s on ID 23",
            resp_name(
                held.resp
            ),
            resp_name(
                refused.resp
            )
            ));
    env.completer[0].latency_min = 4;
    env.completer[0].latency_max = 400;

    // Traffic under the scoreboard
    stop_traffic(ok);
    for (int p = 0; p < PortCount; p++) begin
      sb.restart(p);
      port_traffic[p] = 1;
    end
    traffic_run(4000);
  endtask

  // ---------------------------------------------------------------------------
  // RELEASE written twice while held
  // ---------------------------------------------------------------------------
  // Port 0's AXI memory answers after 3,000 to 4,000 cycles and owes 40 writes when a malformed
  // TLP contains the port, so the two RELEASE writes that follow are held. The port is released
  // once and trains again. A second containment afterwards must wait for a new RELEASE, so
  // nothing of the held pair is left over.
  task meet_release_held_twice();
    bit ok;
    bit [31:0] link;
    longint unsigned contained;
    int unsigned l0_before;
    ikr_tlp header;
    bring_up(ok);
    if (!ok) return;
    for (int p = 0; p < PortCount; p++) port_traffic[p] = 0;
    env.memory[0].latency_min = 3000;
    env.memory[0].latency_max = 4000;
    for (int i = 0; i < 40; i++)
      void'(sb.dma_write(0, ikr_env::DmaBase + WriteRegion + AddrWidth'(PageBytes * i), 64, i % 8));
    for (int unsigned i = 0; i < 4000 && env.memory[0].b_queue.size() < 40; i++)
      @(posedge env.pipe_vif[0].clk);
    if (env.memory[0].b_queue.size() != 40) begin
      error($sformatf("%0d of 40 writes waiting for B", env.memory[0].b_queue.size()));
      return;
    end

    // Contained and released once
    env.partner[0].send(malformed_write());
    wait_contained(0, 4000, ok, contained);
    if (!ok) return;
    l0_before = env.partner[0].l0_entries;
    env.write_register(port_reg(0, ikr_env::PortErrorStatus), 32'h0000_FFFF);
    env.write_register(port_reg(0, PortCommand), 32'h3);
    env.write_register(port_reg(0, PortCommand), 32'h1);
    read_port(0, ikr_env::PortLinkStatus, link);
    if ((link & StatusContained) == 0 || !memory_busy(0))
      error($sformatf(
            "stimulus: released or memory idle before the second RELEASE, LINK_STATUS %08h", link));
    for (int i = 0; i < 600; i++) begin
      read_port(0, ikr_env::PortLinkStatus, link);
      if ((link & StatusContained) == 0) break;
      env.wait_cycles(16);
    end
    if ((link & StatusContained) != 0) begin
      error("port 0 not released after its memory finished");
      return;
    end
    restore_partner(0);
    env.memory[0].latency_min = 1;
    env.memory[0].latency_max = 20;
    wait_port_up(0, 400, ok);
    if (!ok) return;
    env.wait_cycles(2000);
    if (env.partner[0].l0_entries != l0_before + 1)
      error($sformatf(
            "port 0 entered L0 %0d times after two held RELEASE writes, expected once",
            env.partner[0].l0_entries - l0_before
            ));

    // A second containment stays until its own RELEASE
    sb.restart(0);
    header = malformed_write();
    env.partner[0].send(header);
    wait_contained(0, 4000, ok, contained);
    if (!ok) return;
    for (int i = 0; i < 200; i++) begin
      read_port(0, ikr_env::PortLinkStatus, link);
      if ((link & StatusQuiesced) != 0) break;
      env.wait_cycles(16);
    end
    if ((link & StatusQuiesced) == 0)
      error($sformatf("port 0 never quiesced, LINK_STATUS %08h", link));
    env.wait_cycles(2000);
    read_port(0, ikr_env::PortLinkStatus, link);
    if ((link & StatusContained) == 0)
      error("port 0 released from its second containment without a RELEASE");
    check_logged(0, ErrMalformed, header);
    restore_partner(0);
    release_port(0, ok);
    if (!ok) return;

    // Traffic on both ports
    stop_traffic(ok);
    for (int p = 0; p < PortCount; p++) begin
      sb.restart(p);
      port_traffic[p] = 1;
    end
    traffic_run(4000);
  endtask

  // ---------------------------------------------------------------------------
  // Turns of B and R between ports
  // ---------------------------------------------------------------------------
  localparam int unsigned TurnBursts = 60;
  localparam int unsigned TurnBurstMax = 32;  // requests per port and burst
  localparam int unsigned TurnPauseMax = 500;
  localparam int unsigned TurnWindow = 100;  // host requests outstanding
  localparam int unsigned TurnWriteBytes = 192;
  localparam int unsigned TurnReadChunks = 8;  // 64-byte beats, inside one 512-byte block
  localparam int unsigned HoldMin = 20;
  localparam int unsigned HoldMax = 400;
  localparam int unsigned OpenMax = 200;
  localparam int unsigned ContendedMinimum = 200;
  // Cycles from the partner sending a read's last completion until its beats count as free to
  // leave. The port takes completions whatever R does, since it advertises unlimited completion
  // credit, and a clean 8-flit link delivers them in well under 100 cycles.
  localparam int unsigned ArrivalMargin = 400;

  bit ready_holds_on;
  bit turns_running;
  bit turns_on;
  ikr_turn_watch b_watch;
  ikr_turn_watch r_watch;
  ikr_sent_log sent_log;
  ikr_host_request b_queue[PortCount][$];  // posted writes without B, in AW order
  ikr_host_request r_queue[PortCount][$];  // reads without their last beat, in AR order
  int unsigned mwr_base[PortCount];
  int unsigned received_from[PortCount];
  int unsigned mwr_seen[PortCount];
  ikr_host_request tag_read[PortCount][int];  // read of each MRd tag the partner holds
  longint unsigned read_sent[ikr_host_request];  // cycle its last completion was sent

  // B or R ready held low for random stretches, open at the host's rate between them
  task hold_ready(bit b_channel);
    while (ready_holds_on) begin
      if (b_channel) env.host.b_hold = 1;
      else env.host.r_hold = 1;
      env.wait_cycles($urandom_range(HoldMax, HoldMin));
      if (b_channel) env.host.b_hold = 0;
      else env.host.r_hold = 0;
      env.wait_cycles($urandom_range(OpenMax, 1));
    end
  endtask

  // Partner side of the last cycle: MWr that arrived, and the read behind each MRd and completion
  function void follow_partner(int port, longint unsigned cycle);
    for (int i = received_from[port]; i < env.partner[port].received.size(); i++) begin
      ikr_tlp tlp = env.partner[port].received[i];
      if (tlp.kind == KindMemWrite) mwr_seen[port]++;
      if (tlp.kind == KindMemRead)
        foreach (r_queue[port][k])
        if (r_queue[port][k].transfer.address == tlp.address)
          tag_read[port][int'(tlp.tag)] = r_queue[port][k];
    end
    received_from[port] = env.partner[port].received.size();
    if (sent_log == null) return;
    while (sent_log.completions[port].size() != 0) begin
      ikr_tlp tlp = sent_log.completions[port].pop_front();
      int tag = int'(tlp.tag);
      // Every byte of these reads is enabled, so the last completion carries the whole byte count
      if (tag_read[port].exists(tag) && int'(tlp.byte_count) == 4 * int'(tlp.length)) begin
        read_sent[tag_read[port][tag]] = cycle;
        tag_read[port].delete(tag);
      end
    end
  endfunction

  // B of a port's oldest posted write is free to leave once the port has taken the payload of its
  // last MWr, and R of its oldest read once the port holds the read's data. The testbench sees
  // the first only when the MWr reaches the partner and the second only a margin after the
  // partner sent the data, both later than the design, so the waits and turns counted here are
  // never more than the design's own.
  task watch_turns();
    longint unsigned cycle;
    turns_running = 1;
    forever begin
      ikr_axi_req_t req;
      ikr_axi_resp_t resp;
      bit [1:0] b_waiting;
      bit [1:0] r_waiting;
      int given;
      string since;
      @(posedge env.pipe_vif[0].clk);
      req  = env.host.vif.req;
      resp = env.host.vif.resp;
      if (!turns_on) continue;
      cycle++;
      for (int p = 0; p < PortCount; p++) begin
        follow_partner(p, cycle);
        b_waiting[p] = b_queue[p].size() != 0 && mwr_seen[p] >= b_queue[p][0].tlp_end - mwr_base[p];
        r_waiting[p] = r_queue[p].size() != 0 && read_sent.exists(r_queue[p][0]) &&
            cycle >= read_sent[r_queue[p][0]] + longint'(ArrivalMargin);
      end

      // B
      given = -1;
      if (resp.b_valid && req.b_ready) given = int'(resp.b.id[AxiIdWidth-1]);
      since = b_watch.step(b_waiting, given, resp.b_valid && !req.b_ready);
      if (given >= 0) begin
        if (b_queue[given].size() == 0)
          b_watch.error(
              $sformatf(
              "B of ID %02h for port %0d, which has no posted write waiting", resp.b.id, given));
        else begin
          ikr_host_request head = b_queue[given].pop_front();
          if (head.transfer.id != resp.b.id)
            b_watch.error($sformatf(
                          "B of ID %02h for port %0d, whose oldest posted write without B has ID %02h",
                          resp.b.id,
                          given,
                          head.transfer.id
                          ));
        end
        $display("B given: cycle %0d, port %0d, ID %02h, %s, %s", b_watch.cycle, given, resp.b.id,
                 resp_name(resp.b.resp), since);
      end

      // R
      given = -1;
      if (resp.r_valid && req.r_ready) given = int'(resp.r.id[AxiIdWidth-1]);
      since = r_watch.step(r_waiting, given, resp.r_valid && !req.r_ready);
      if (given >= 0) begin
        if (r_queue[given].size() == 0)
          r_watch.error(
              $sformatf(
              "R beat of ID %02h for port %0d, which has no read waiting", resp.r.id, given));
        else begin
          if (r_queue[given][0].transfer.id != resp.r.id)
            r_watch.error($sformatf(
                          "R beat of ID %02h for port %0d, whose oldest open read has ID %02h",
                          resp.r.id,
                          given,
                          r_queue[given][0].transfer.id
                          ));
          if (resp.r.last) begin
            read_sent.delete(r_queue[given][0]);
            void'(r_queue[given].pop_front());
          end
        end
        $display("R given: cycle %0d, port %0d, ID %02h, %s%s, %s", r_watch.cycle, given,
                 resp.r.id, resp_name(resp.r.resp), resp.r.last ? ", last" : "", since);
      end
    end
  endtask

  function void start_turns(bit reads);
    b_watch = new("B", env);
    r_watch = new("R", env);
    for (int p = 0; p < PortCount; p++) begin
      mwr_base[p] = sb.mwr_total[p];
      received_from[p] = env.partner[p].received.size();
      mwr_seen[p] = 0;
    end
    if (reads && sent_log == null) begin
      sent_log = new(env.partner[0].observer);
      for (int p = 0; p < PortCount; p++) env.partner[p].observer = sent_log;
    end
    turns_on = 1;
    if (!turns_running)
      fork
        watch_turns();
      join_none
  endfunction

  function void finish_turns(bit reads);
    turns_on = 0;
    b_watch.finish(ContendedMinimum);
    if (reads) r_watch.finish(ContendedMinimum);
    for (int p = 0; p < PortCount; p++) begin
      if (b_queue[p].size() != 0)
        error($sformatf("port %0d has %0d posted writes without B", p, b_queue[p].size()));
      if (r_queue[p].size() != 0)
        error($sformatf("port %0d has %0d reads without their last beat", p, r_queue[p].size()));
    end
  endfunction

  function void turn_write(int port);
    int unsigned bytes = $urandom_range(TurnWriteBytes, 1);
    bit [AddrWidth-1:0] address = random_address(ikr_env::MmioBase[port] + WriteRegion, bytes);
    b_queue[port].push_back(sb.host_write(port, address, random_bytes(bytes), port_id(port)));
  endfunction

  // Whole 64-byte chunks in one 512-byte block, so one MRd, and an address no open read of the
  // port shares, so that the MRd names its read
  function void turn_read(int port);
    int unsigned chunks = $urandom_range(TurnReadChunks, 1);
    bit [AddrWidth-1:0] address;
    bit fresh;
    do begin
      address = ikr_env::MmioBase[port] + ReadRegion +
          AddrWidth'(PageBytes * $urandom_range(RegionPages - 1)) +
          AddrWidth'(64 * $urandom_range(TurnReadChunks - chunks));
      fresh = 1;
      foreach (r_queue[port][k]) if (r_queue[port][k].transfer.address == address) fresh = 0;
    end while (!fresh);
    r_queue[port].push_back(sb.host_read(port, address, 64 * chunks, port_id(port)));
  endfunction

  // Bursts of random length per port, so that one port at times runs out of responses first
  task turn_traffic(bit reads);
    for (int unsigned burst = 0; burst < TurnBursts; burst++) begin
      int unsigned count[PortCount];
      for (int p = 0; p < PortCount; p++) count[p] = $urandom_range(TurnBurstMax, 1);
      for (int unsigned i = 0; i < TurnBurstMax; i++) begin
        for (int p = 0; p < PortCount; p++)
        if (i < count[p]) begin
          if (reads && $urandom_range(1) != 0) turn_read(p);
          else turn_write(p);
        end
        while (env.host.outstanding > TurnWindow) @(posedge env.pipe_vif[0].clk);
      end
      env.wait_cycles($urandom_range(TurnPauseMax));
    end
  endtask

  // Posted writes of both ports completing together while the host holds B ready low for random
  // stretches, so that both ports have a B free to leave when it opens
  task meet_b_turns();
    bit ok;
    bring_up(ok);
    if (!ok) return;
    if (!order_running)
      fork
        watch_order();
      join_none
    start_turns(0);
    ready_holds_on = 1;
    fork
      hold_ready(1);
    join_none
    turn_traffic(0);
    ready_holds_on = 0;
    stop_traffic(ok);
    finish_turns(0);
    check_all();
  endtask

  // Reads and posted writes of both ports completing together, with R and B ready each held low
  // for stretches of their own
  task meet_rb_turns();
    bit ok;
    bring_up(ok);
    if (!ok) return;
    if (!order_running)
      fork
        watch_order();
      join_none
    start_turns(1);
    ready_holds_on = 1;
    fork
      hold_ready(1);
      hold_ready(0);
    join_none
    turn_traffic(1);
    ready_holds_on = 0;
    stop_traffic(ok);
    finish_turns(1);
    check_all();
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "meet_unavailable_at_handshake": meet_unavailable_at_handshake();
      "meet_reset_outstanding": meet_reset_outstanding();
      "meet_contained_requests": meet_contained_requests();
      "meet_unsupported_forms": meet_unsupported_forms();
      "meet_completion_errors": meet_completion_errors();
      "meet_register_resets": meet_register_resets();
      "meet_response_order": meet_response_order();
      "meet_dma_error_responses": meet_dma_error_responses();
      "meet_admission_timeout": meet_admission_timeout();
      "meet_disabled_and_contained_posted": meet_disabled_and_contained_posted();
      "meet_error_responder_id": meet_error_responder_id();
      "meet_release_held_twice": meet_release_held_twice();
      "meet_b_turns": meet_b_turns();
      "meet_rb_turns": meet_rb_turns();
      default: super.dispatch(name, found);
    endcase
  endtask
endclass
// verilator lint_on UNUSEDSIGNAL
