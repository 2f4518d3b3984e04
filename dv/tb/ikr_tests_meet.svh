// Directed tests of the host slave's response, containment and reset rules

// Port numbers are ints used as indices, so their upper bits go unread.
// verilator lint_off UNUSEDSIGNAL
class ikr_tests_meet extends ikr_tests_long;
  localparam bit [15:0] StarvationMax = 16'hFFFF;
  localparam int unsigned BacklogBytes = 2048;
  localparam int unsigned StallCycles = 300;
  localparam int unsigned DeliveryCycles = 500;
  localparam int unsigned AnswerCycles = 2000;
  localparam int unsigned SettleCycles = 1500;
  localparam bit [AxiIdWidth-1:0] ProbeId = 8'h3C;
  localparam bit [AddrWidth-1:0] ProbeRegion = 64'h3000_0000;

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
      if (held_reads[k].done && held_reads[k].finished > contained + ResponseBound)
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
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "meet_unavailable_at_handshake": meet_unavailable_at_handshake();
      "meet_reset_outstanding": meet_reset_outstanding();
      "meet_contained_requests": meet_contained_requests();
      default: super.dispatch(name, found);
    endcase
  endtask
endclass
// verilator lint_on UNUSEDSIGNAL
