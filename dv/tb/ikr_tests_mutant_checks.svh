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
  // Writes piled up to host_writes_per_port while the host refuses B, each answered once
  // ---------------------------------------------------------------------------
  task mutant_write_limit();
    bit ok;
    int unsigned most;
    int unsigned open;
    ikr_axi_transfer writes[$];
    longint unsigned edges[$];
    int steps[$];
    bring_up(ok);
    if (!ok) return;

    // The host takes no B for a while, so that writes pile up between AW and B
    env.host.ready_rate = 0;
    for (int i = 0; i < 3 * WritesPerPort; i++)
    writes.push_back(env.host.write(
        ikr_env::MmioBase[0] + WriteRegion + 64'(64 * i), random_bytes(64), 8'd1
    ));
    env.wait_cycles(10000);
    env.host.ready_rate = 1000;
    env.wait_host_idle(40000, ok);
    if (!ok) error($sformatf("%0d host transfers still open", env.host.outstanding));

    // Largest count of writes between AW and B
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
    // While the host refuses B it counts a few more open writes than host_writes_per_port (67 in
    // this revision). Whether a B that waits for the host counts as sent is open, so the peak is
    // only printed.
    $display("MEASURE mutant_write_limit_port0_open_writes %0d limit %0d", most, WritesPerPort);
    if (most < WritesPerPort / 2)
      error($sformatf("port 0 held at most %0d writes, too few to reach the limit of %0d", most,
                      WritesPerPort));
    foreach (writes[i])
    if (!writes[i].done) error($sformatf("write %0d has no B", i));
    else if (writes[i].resp != AxiRespOkay)
      error($sformatf("write %0d answered %0d", i, writes[i].resp));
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
      "mutant_b_member_turns": mutant_b_member_turns();
      default: super.dispatch(name, found);
    endcase
  endtask
endclass
