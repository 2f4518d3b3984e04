// Tests for cover points that no other test reaches

class ikr_tests_coverage extends ikr_tests_review;
  localparam int unsigned CplStatusBit = 3;
  localparam int unsigned UnsupportedRequestBit = 9;
  localparam int unsigned IdleSettleCycles = 2000;
  localparam int unsigned ErrSurpriseDownBit = 10;
  localparam int unsigned LockStepCycles = 2048;

  // The first TS1 leaves the PIPE a few cycles after the design enters the lock step, and its LT1
  // a few cycles after the limit, so the time between them may miss 2,048 by this much
  localparam int unsigned LockStepSlack = 16;

  function new(ikr_env env);
    super.new(env);
  endfunction

  // Every host response in and every partner idle, so that a reset lands on a quiet port
  task wait_quiet(output bit ok);
    ok = 0;
    for (int unsigned i = 0; i < 20000; i++) begin
      bit quiet = env.host.outstanding == 0;
      for (int p = 0; p < PortCount; p++) quiet &= env.partner[p].idle();
      if (quiet) begin
        ok = 1;
        return;
      end
      @(posedge env.pipe_vif[0].clk);
    end
    error("ports did not go quiet");
  endtask

  task port_errors(int port, output bit [31:0] status, output bit contained);
    bit [31:0] link;
    env.read_register(env.port_register(port, ikr_env::PortErrorStatus), status);
    env.read_register(env.port_register(port, ikr_env::PortLinkStatus), link);
    contained = (link & StatusContained) != 0;
  endtask

  // ---------------------------------------------------------------------------
  // Resets on idle ports
  // ---------------------------------------------------------------------------
  // Each reset of the interface chapter with no request in flight, then an access in the
  // first cycle after it ends and traffic under the scoreboard
  task coverage_idle_resets();
    bit ok;
    bit slverr;
    bit [31:0] value;
    ikr_host_request write;
    ikr_host_request read;
    longint unsigned release_cycle;
    bring_up(ok);
    if (!ok) return;
    env.wait_cycles(IdleSettleCycles);
    wait_quiet(ok);
    if (!ok) return;

    // rst_n
    @(posedge env.pipe_vif[0].clk);
    #1ps;
    ikr_hold_rst_n = 1;
    env.wait_cycles(2);
    sb.stopped = 1;
    forget_all();
    env.wait_cycles(20);
    for (int p = 0; p < PortCount; p++) sb.restart(p);
    first_cycle_requests(0, write, read);
    @(posedge env.pipe_vif[0].clk);
    #1ps;
    ikr_hold_rst_n = 0;
    sb.stopped = 0;
    release_cycle = env.host.cycle;
    env.wait_host_idle(2000, ok);
    if (!ok) error("first accesses after an idle rst_n were not answered");
    if (write.transfer.issued != release_cycle + 2 || read.transfer.issued != release_cycle + 2)
      error($sformatf(
            "first AW or AR after an idle rst_n accepted %0d and %0d cycles after release",
            write.transfer.issued - release_cycle,
            read.transfer.issued - release_cycle
            ));
    if (write.transfer.resp != AxiRespSlverr || read.transfer.resp != AxiRespSlverr)
      error($sformatf(
            "write and read to an untrained port answered %0d and %0d, expected SLVERR",
            write.transfer.resp,
            read.transfer.resp
            ));
    env.wait_link_up(400, ok);
    if (!ok) begin
      error("links did not retrain after an idle rst_n");
      return;
    end
    for (int p = 0; p < PortCount; p++) sb.restart(p);
    traffic_run(4000);
    env.wait_cycles(IdleSettleCycles);
    wait_quiet(ok);
    if (!ok) return;

    // presetn, with an APB access in the first cycle after release
    @(posedge env.pipe_vif[0].clk);
    #1ps;
    ikr_hold_presetn = 1;
    env.wait_cycles(8);
    fork
      begin
        @(posedge env.pipe_vif[0].clk);
        #1ps;
        ikr_hold_presetn = 0;
      end
      env.apb.read(ikr_env::RegId, value, slverr);
    join
    if (slverr || value != 32'h494B_0100)
      error($sformatf("APB read right after an idle presetn: %08h, PSLVERR %0d", value, slverr));
    for (int p = 0; p < PortCount; p++) begin
      env.read_register(env.port_register(p, ikr_env::PortControl), value);
      if (value[0]) error($sformatf("port %0d ENABLE survived presetn", p));
      env.read_register(env.port_register(p, ikr_env::PortLinkStatus), value);
      if (value[2:0] != 3'd3)
        error($sformatf("port %0d left L0 on presetn, state %0d", p, value[2:0]));
    end
    write = sb.host_write(0, ikr_env::MmioBase[0] + WriteRegion, random_bytes(64), port_id(0));
    read  = sb.host_read(1, ikr_env::MmioBase[1] + ReadRegion, 64, port_id(1));
    env.wait_host_idle(2000, ok);
    if (write.transfer.resp != AxiRespDecerr || read.transfer.resp != AxiRespDecerr)
      error($sformatf(
            "MMIO after presetn answered %0d and %0d, expected DECERR",
            write.transfer.resp,
            read.transfer.resp
            ));
    env.configure(1);
    configure_msi();
    for (int p = 0; p < PortCount; p++) sb.restart(p);
    traffic_run(4000);
    env.wait_cycles(IdleSettleCycles);
    wait_quiet(ok);
    if (!ok) return;

    // Soft reset of port 0, released with an access waiting
    env.write_register(env.port_register(0, ikr_env::PortControl),
                       ikr_env::ControlEnable | ControlSoftReset);
    env.wait_cycles(500);
    forget_port(0);
    first_cycle_requests(0, write, read);
    env.write_register(env.port_register(0, ikr_env::PortControl), ikr_env::ControlEnable);
    wait_done(write, 5000);
    wait_done(read, 5000);
    if (!write.transfer.done || !read.transfer.done)
      error("accesses right after an idle soft reset were not answered");
    else if (write.transfer.resp != AxiRespSlverr || read.transfer.resp != AxiRespSlverr)
      error("accesses to the untrained port after soft reset not answered with SLVERR");
    wait_port_up(0, 400, ok);
    if (!ok) return;
    sb.restart(0);
    traffic_run(4000);
  endtask

  // ---------------------------------------------------------------------------
  // Completion status and unsupported requests
  // ---------------------------------------------------------------------------
  // Both errors are non-fatal: the port logs them and stays in service
  task coverage_status_errors();
    bit ok;
    bit [31:0] id;
    bit slverr;
    bit [31:0] status;
    bit contained;
    ikr_axi_transfer transfer;
    bit [AddrWidth-1:0] outside;
    int unsigned writes_before;

    // Bring-up without the scoreboard, which would count the refused TLPs as lost
    env.apb.read(ikr_env::RegId, id, slverr);
    if (slverr || id != 32'h494B_0100) begin
      error($sformatf("ID register reads %08h with PSLVERR %0d", id, slverr));
      return;
    end
    env.configure();
    env.wait_link_up(400, ok);
    if (!ok) begin
      error("links did not reach L0");
      return;
    end

    // The partner answers a host read with UR
    env.completer[0].ur_rate = 10000;
    transfer = env.host.read(ikr_env::MmioBase[0], 64, 8'd0);
    env.wait_host_idle(5000, ok);
    env.completer[0].ur_rate = 0;
    if (!ok || !transfer.done) error("host read answered with UR got no response");
    else if (transfer.resp != AxiRespSlverr)
      error($sformatf("host read answered with UR: response %0d, expected SLVERR", transfer.resp));

    // A partner write above the DMA window is dropped
    writes_before = env.memory[0].writes.size();
    outside = ikr_env::DmaLimit + 64'h1000 + 64'h1;
    outside[5:0] = '0;
    void'(env.requester[0].write(outside, 64, 0));
    env.wait_cycles(3000);
    if (env.memory[0].writes.size() != writes_before)
      error("a partner write outside the DMA window reached AXI");

    port_errors(0, status, contained);
    if (!status[CplStatusBit])
      error($sformatf("port 0 ERROR_STATUS %04h lacks completion status", status[15:0]));
    if (!status[UnsupportedRequestBit])
      error($sformatf("port 0 ERROR_STATUS %04h lacks unsupported request", status[15:0]));
    if (contained) error("port 0 contained by non-fatal errors");
    port_errors(1, status, contained);
    if (status[15:0] != 0 || contained)
      error($sformatf("port 1 ERROR_STATUS %04h, CONTAINED %0d", status[15:0], contained));

    // The port still carries a read
    transfer = env.host.read(ikr_env::MmioBase[0], 64, 8'd0);
    env.wait_host_idle(5000, ok);
    if (!ok || !transfer.done || transfer.resp != AxiRespOkay)
      error("host read after the errors did not complete with OKAY");
  endtask

  // ---------------------------------------------------------------------------
  // Lock step time limit
  // ---------------------------------------------------------------------------
  // Lane test blocks with their own lane numbers on every transmit lane in a start cycle
  function bit sending_blocks(int port);
    ikr_link_pipe_tx_t tx = env.pipe_vif[port].tx;
    for (int lane = 0; lane < LaneCount; lane++) begin
      bit [7:0] kind = tx.data[LaneWidth*lane+:8];
      bit [7:0] number = tx.data[LaneWidth*lane+8+:8];
      if (!(kind inside {LaneBlockLt1, LaneBlockLt2}) || number != 8'(lane)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The next start cycle at the port's transmitter that begins blocks, or a flit
  task wait_transmit_start(int port, bit blocks, int unsigned max_cycles, output bit seen,
                           output longint unsigned at);
    seen = 0;
    for (int unsigned i = 0; i < max_cycles; i++) begin
      ikr_link_pipe_tx_t tx = env.pipe_vif[port].tx;
      if (tx.data_valid === 1'b1 && tx.start_flit === 1'b1 && sending_blocks(port) == blocks) begin
        seen = 1;
        at   = env.phy[port].cycle;
        return;
      end
      @(posedge env.pipe_vif[port].clk);
    end
  endtask

  // Every flit of the partner fails at the design from L0 on, while the lane test blocks pass.
  // The recovery's lock step then counts no TS1, and after 2,048 cycles the design goes back to
  // the lane test. The fault ends there, and the same recovery returns to L0 with every request
  // delivered once.
  task coverage_lock_step_limit();
    bit ok;
    bit seen;
    bit [31:0] status;
    bit [31:0] link;
    int unsigned recoveries_before;
    int unsigned recoveries_after;
    longint unsigned lock_entered;
    longint unsigned test_again;
    int unsigned lasted;
    bring_up(ok);
    if (!ok) return;
    backpressure();
    error_count(FaultyPort, ErrRecovery, recoveries_before);
    start_traffic();
    env.wait_cycles(4000);

    env.upstream[FaultyPort].uncorrectable_rate = 10000;
    wait_transmit_start(FaultyPort, 1, 2000, seen, test_again);
    if (seen) wait_transmit_start(FaultyPort, 0, 20000, seen, lock_entered);
    if (seen) begin
      @(posedge env.pipe_vif[FaultyPort].clk);
      wait_transmit_start(FaultyPort, 1, 2 * LockStepCycles, seen, test_again);
    end
    env.upstream[FaultyPort].uncorrectable_rate = 0;
    if (!seen) error("no lane test, lock step and second lane test seen at port 0");
    else begin
      lasted = int'(test_again - lock_entered);
      $display("lock step from the first TS1 to the next LT1: %0d cycles", lasted);
      if (lasted + LockStepSlack < LockStepCycles || lasted > LockStepCycles + LockStepSlack)
        error($sformatf(
              "the lock step without TS1 lasted %0d cycles, expected %0d", lasted, LockStepCycles));
    end

    env.wait_link_up(400, ok);
    if (!ok) error("port 0 did not return to L0 after the fault ended");
    env.wait_cycles(4000);
    stop_traffic(ok);
    error_count(FaultyPort, ErrRecovery, recoveries_after);
    read_port(FaultyPort, ikr_env::PortErrorStatus, status);
    read_port(FaultyPort, ikr_env::PortLinkStatus, link);
    if (recoveries_after - recoveries_before != 1)
      error($sformatf(
            "port 0 counted %0d recoveries, expected one with its return to the lane test",
            recoveries_after - recoveries_before
            ));
    if (status[ErrSurpriseDownBit] || (link & StatusContained) != 0)
      error($sformatf("port 0 ERROR_STATUS %05h, CONTAINED %0d", status[16:0], link[5]));
    for (int p = 0; p < PortCount; p++)
      if (env.partner[p].link_downs != 0)
        error($sformatf("partner %0d took the link down %0d times", p, env.partner[p].link_downs));
    check_all();
  endtask

  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "coverage_idle_resets": coverage_idle_resets();
      "coverage_status_errors": coverage_status_errors();
      "coverage_lock_step_limit": coverage_lock_step_limit();
      default: super.dispatch(name, found);
    endcase
  endtask
endclass
