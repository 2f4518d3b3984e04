// Directed checks that the mutant table showed missing

// Port numbers are ints used as indices, so their upper bits go unread.
// verilator lint_off UNUSEDSIGNAL
class ikr_tests_mutant_checks extends ikr_tests_long;
  localparam int unsigned StarvationTimeoutUs = 10;
  localparam int unsigned CyclesPerUs = 400;
  localparam int unsigned WritesPerPort = 64;
  localparam int unsigned CfgWritesPerPort = 8;

  function new(ikr_env env);
    super.new(env);
  endfunction

  // ---------------------------------------------------------------------------
  // Credit starvation counts once for each run-out of the timer. Port 0 keeps the default
  // uncorrectable severity and is contained, which drops its writes, so its timer stops. Port 1
  // is set to non-fatal, so it stays up and its posted class keeps waiting.
  // ---------------------------------------------------------------------------
  task mutant_starvation_once();
    bit ok;
    bit [31:0] severity;
    bit [31:0] count_before[PortCount];
    bit [31:0] count_after;
    bit [31:0] status;
    bit [31:0] link;
    bring_up(ok);
    if (!ok) return;

    read_port(1, PortSeverity, severity);
    severity[2*ErrCreditStarvation+:2] = SeverityNonFatal;
    env.write_register(port_reg(1, PortSeverity), severity);
    for (int p = 0; p < PortCount; p++) begin
      env.write_register(port_reg(p, PortStarvation), StarvationTimeoutUs);
      read_port(p, PortErrorCount + 16'(4 * ErrCreditStarvation), count_before[p]);
      env.knobs[p].withhold_credits = 1;
    end
    for (int i = 0; i < 100; i++)
      for (int p = 0; p < PortCount; p++)
      void'(env.host.write(ikr_env::MmioBase[p] + 64'(64 * i), random_bytes(64), 8'(p)));

    // Four timeouts past the last posted TLP that could leave
    env.wait_cycles(6 * StarvationTimeoutUs * CyclesPerUs);
    for (int p = 0; p < PortCount; p++) begin
      read_port(p, PortErrorCount + 16'(4 * ErrCreditStarvation), count_after);
      read_port(p, ikr_env::PortErrorStatus, status);
      read_port(p, ikr_env::PortLinkStatus, link);
      if (!status[ErrCreditStarvation])
        error($sformatf("port %0d ERROR_STATUS %04h lacks credit starvation", p, status[15:0]));
      if (link[5] != (p == 0))
        error($sformatf("port %0d CONTAINED %0d after a credit starvation of severity %0d", p,
                        link[5], p == 0 ? SeverityUncorrectable : SeverityNonFatal));
      if (count_after[15:0] - count_before[p][15:0] != 1)
        error($sformatf("port %0d credit starvation counted %0d times for one run-out", p,
                        count_after[15:0] - count_before[p][15:0]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Writes per port, counted from the AW handshake to the B handshake (Host AXI4 slave, Read
  // limits). The largest count over the run, from the host's own handshake cycles.
  // ---------------------------------------------------------------------------
  function int unsigned most_open(ikr_axi_transfer writes[$]);
    int unsigned most;
    int unsigned open;
    longint unsigned edges[$];
    int steps[$];
    // A B in the cycle of an AW ends its write first
    foreach (writes[i]) begin
      if (writes[i].issued == 0) continue;
      edges.push_back(2 * writes[i].issued + 1);
      steps.push_back(1);
      if (writes[i].done) begin
        edges.push_back(2 * writes[i].finished);
        steps.push_back(-1);
      end
    end
    while (edges.size() != 0) begin
      int first = 0;
      foreach (edges[i]) if (edges[i] < edges[first]) first = i;
      open += steps[first];
      if (open > most) most = open;
      edges.delete(first);
      steps.delete(first);
    end
    return most;
  endfunction

  // Writes of one port accepted on AW while B is held, and the first AW after the limit
  function void check_write_limit(string port_name, ikr_axi_transfer writes[$],
                                  int unsigned accepted, longint unsigned released);
    longint unsigned first_b = 0;
    int unsigned most;
    if (accepted != WritesPerPort)
      error($sformatf("%s: %0d writes accepted on AW with B held, expected %0d", port_name,
                      accepted, WritesPerPort));
    foreach (writes[i])
    if (writes[i].done && (first_b == 0 || writes[i].finished < first_b))
      first_b = writes[i].finished;
    if (writes.size() > WritesPerPort && writes[WritesPerPort].issued != 0) begin
      if (writes[WritesPerPort].issued < released || writes[WritesPerPort].issued <= first_b)
        error($sformatf(
              "%s: write %0d accepted on AW in cycle %0d, first B handshake of the port in %0d",
              port_name, WritesPerPort + 1, writes[WritesPerPort].issued, first_b));
    end
    most = most_open(writes);
    $display("MEASURE %s_open_writes %0d limit %0d", port_name, most, WritesPerPort);
    if (most != WritesPerPort)
      error($sformatf("%s: at most %0d writes between AW and B, expected %0d", port_name, most,
                      WritesPerPort));
  endfunction

  // ---------------------------------------------------------------------------
  // With BREADY low, exactly host_writes_per_port writes of one port are accepted on AW, and the
  // next waits on AW until a B handshake of the port
  // ---------------------------------------------------------------------------
  task mutant_write_limit();
    bit ok;
    int unsigned accepted;
    longint unsigned released;
    ikr_axi_transfer writes[$];
    bring_up(ok);
    if (!ok) return;

    env.host.b_hold = 1;
    for (int i = 0; i < 3 * WritesPerPort; i++)
    writes.push_back(env.host.write(
        ikr_env::MmioBase[0] + WriteRegion + 64'(64 * i), random_bytes(64), 8'd1
    ));
    env.wait_cycles(10000);
    foreach (writes[i]) if (writes[i].issued != 0) accepted++;
    released = env.host.cycle;
    env.host.b_hold = 0;
    env.wait_host_idle(40000, ok);
    if (!ok) error($sformatf("%0d host transfers still open", env.host.outstanding));

    check_write_limit("mutant_write_limit_port0", writes, accepted, released);
    foreach (writes[i])
    if (!writes[i].done) error($sformatf("write %0d has no B", i));
    else if (writes[i].resp != AxiRespOkay)
      error($sformatf("write %0d answered %0d", i, writes[i].resp));
  endtask

  // ---------------------------------------------------------------------------
  // A port 1 write whose ID has a port 0 write outstanding waits in per-ID order (design review,
  // case 9) and still counts toward port 1's limit. Port 1 has 63 writes on another ID first, so
  // the held write is its 64th and the next one waits on AW.
  // ---------------------------------------------------------------------------
  task meet_write_limit_b_held();
    localparam bit [AxiIdWidth-1:0] SharedId = 8'd7;
    localparam bit [AxiIdWidth-1:0] OwnId = 8'd1;
    bit ok;
    int unsigned accepted;
    longint unsigned released;
    ikr_axi_transfer first;
    ikr_axi_transfer held;
    ikr_axi_transfer writes[$];
    bring_up(ok);
    if (!ok) return;

    env.host.b_hold = 1;
    first = env.host.write(ikr_env::MmioBase[0] + WriteRegion, random_bytes(64), SharedId);
    for (int i = 0; i < WritesPerPort + 4; i++) begin
      bit [AxiIdWidth-1:0] id = (i == WritesPerPort - 1) ? SharedId : OwnId;
      writes.push_back(env.host.write(
          ikr_env::MmioBase[1] + WriteRegion + 64'(64 * i), random_bytes(64), id
      ));
    end
    held = writes[WritesPerPort-1];
    env.wait_cycles(10000);
    foreach (writes[i]) if (writes[i].issued != 0) accepted++;
    if (first.issued == 0) error("port 0 write not accepted on AW");
    if (held.issued == 0) error("port 1 write on the shared ID not accepted on AW");
    released = env.host.cycle;
    env.host.b_hold = 0;
    env.wait_host_idle(40000, ok);
    if (!ok) begin
      error($sformatf("%0d host transfers still open", env.host.outstanding));
      return;
    end

    check_write_limit("meet_write_limit_b_held_port1", writes, accepted, released);
    if (held.finished <= first.finished)
      error($sformatf("port 1 B on ID %02h in cycle %0d, before the port 0 B of that ID in %0d",
                      SharedId, held.finished, first.finished));
    if (first.resp != AxiRespOkay) error($sformatf("port 0 write answered %0d", first.resp));
    foreach (writes[i])
    if (writes[i].resp != AxiRespOkay)
      error($sformatf("port 1 write %0d answered %0d", i, writes[i].resp));
  endtask

  // ---------------------------------------------------------------------------
  // Posted writes and CfgWr of one port take turns on B once both have B free to leave
  // ---------------------------------------------------------------------------
  task mutant_b_member_turns();
    bit ok;
    int unsigned left[2];
    ikr_axi_transfer writes[$];
    bit config_write[$];
    int order[$];
    bring_up(ok);
    if (!ok) return;

    // B held until every CfgWr has its completion and every MWr is queued
    env.host.ready_rate = 0;
    for (int i = 0; i < 2 * CfgWritesPerPort; i++) begin
      ikr_axi_transfer transfer;
      if (i % 2 == 0) begin
        bit [27:0] offset = {8'd1, 5'(i), 3'd0, 10'($urandom_range(1023)), 2'b00};
        transfer = env.host.write(ikr_env::ConfigBase | AddrWidth'(offset), random_bytes(4), 8'd2);
        transfer.size = 3'd2;
      end else begin
        transfer = env.host.write(ikr_env::MmioBase[0] + WriteRegion + 64'(64 * i),
                                  random_bytes(64), 8'd1);
      end
      writes.push_back(transfer);
      config_write.push_back(i % 2 == 0);
      left[i%2 == 0]++;
    end
    // B ready then comes one cycle in four, so that the next B of each kind is ready in time
    env.wait_cycles(6000);
    env.host.ready_rate = 250;
    env.wait_host_idle(20000, ok);
    env.host.ready_rate = 1000;
    if (!ok) begin
      error($sformatf("%0d host transfers still open", env.host.outstanding));
      return;
    end

    // B order by handshake cycle
    foreach (writes[i]) order.push_back(i);
    order.sort() with (writes[item].finished);
    begin
      string kinds = "";
      foreach (order[k]) kinds = {kinds, config_write[order[k]] ? "C" : "P"};
      $display("mutant_b_member_turns: port 0 B kinds in order %s", kinds);
    end
    for (int k = 0; k < order.size(); k++) begin
      bit kind = config_write[order[k]];
      if (k > 0 && kind == config_write[order[k-1]] && left[!kind] != 0)
        error($sformatf("port 0 B %0d is a second %s in a row while %0d %s wait", k,
                        kind ? "CfgWr" : "MWr", left[!kind], kind ? "MWr" : "CfgWr"));
      left[kind]--;
      if (writes[order[k]].resp != AxiRespOkay)
        error($sformatf("write %0d answered %0d", order[k], writes[order[k]].resp));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "mutant_starvation_once": mutant_starvation_once();
      "mutant_write_limit": mutant_write_limit();
      "meet_write_limit_b_held": meet_write_limit_b_held();
      "mutant_b_member_turns": mutant_b_member_turns();
      default: super.dispatch(name, found);
    endcase
  endtask
endclass
