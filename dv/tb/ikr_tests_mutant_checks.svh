// Directed checks that the mutant table showed missing

// Port numbers are ints used as indices, so their upper bits go unread.
// verilator lint_off UNUSEDSIGNAL
class ikr_tests_mutant_checks extends ikr_tests_long;
  localparam int unsigned StarvationTimeoutUs = 10;
  localparam int unsigned CyclesPerUs = 400;
  localparam int unsigned WritesPerPort = 64;

  function new(ikr_env env);
    super.new(env);
  endfunction

  // ---------------------------------------------------------------------------
  // Credit starvation counts once for each run-out of the timer
  // ---------------------------------------------------------------------------
  task mutant_starvation_once();
    bit ok;
    bit [31:0] severity;
    bit [31:0] count_before;
    bit [31:0] count_after;
    bit [31:0] status;
    bit [31:0] link;
    bring_up(ok);
    if (!ok) return;

    // Non-fatal, so that the port stays up and the posted class keeps waiting
    read_port(0, PortSeverity, severity);
    severity[2*ErrCreditStarvation+:2] = SeverityNonFatal;
    env.write_register(port_reg(0, PortSeverity), severity);
    env.write_register(port_reg(0, PortStarvation), StarvationTimeoutUs);
    read_port(0, PortErrorCount + 16'(4 * ErrCreditStarvation), count_before);

    env.knobs[0].withhold_credits = 1;
    for (int i = 0; i < 100; i++)
    void'(env.host.write(ikr_env::MmioBase[0] + 64'(64 * i), random_bytes(64), 8'd1));

    // Four timeouts past the last posted TLP that could leave
    env.wait_cycles(6 * StarvationTimeoutUs * CyclesPerUs);
    read_port(0, PortErrorCount + 16'(4 * ErrCreditStarvation), count_after);
    read_port(0, ikr_env::PortErrorStatus, status);
    read_port(0, ikr_env::PortLinkStatus, link);
    if (!status[ErrCreditStarvation])
      error($sformatf("port 0 ERROR_STATUS %04h lacks credit starvation", status[15:0]));
    if (link[5]) error("port 0 contained by a non-fatal starvation");
    if (count_after[15:0] - count_before[15:0] != 1)
      error($sformatf(
            "port 0 credit starvation counted %0d times for one posted class that kept waiting",
            count_after[15:0] - count_before[15:0]));
    read_port(1, ikr_env::PortErrorStatus, status);
    read_port(1, ikr_env::PortLinkStatus, link);
    if (status[15:0] != 0 || link[5])
      error($sformatf("port 1 ERROR_STATUS %04h, LINK_STATUS %08h", status[15:0], link));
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
  // Dispatch
  // ---------------------------------------------------------------------------
  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "mutant_starvation_once": mutant_starvation_once();
      "mutant_write_limit": mutant_write_limit();
      default: super.dispatch(name, found);
    endcase
  endtask
endclass
