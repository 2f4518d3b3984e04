// Top-level testbench of Ikaite-RC
`timescale 1ns / 1ps

module ikr_tb;
  import ikr_pkg::*;
  import ikr_model_pkg::*;
  import ikr_tb_pkg::*;

`ifdef IKR_LITE
  localparam ikr_cfg_t Cfg = IkrLiteCfg;
`else
  localparam ikr_cfg_t Cfg = IkrDefaultCfg;
`endif
  localparam realtime HalfPeriod = 1.25ns;

  logic clk;
  logic rst_n;
  logic presetn;
  logic [LinkTargetCount-1:0] irq;
  logic dut_rst_n;
  logic dut_presetn;

  // Resets the reset tests hold on their own
  assign dut_rst_n   = rst_n & ~ikr_hold_rst_n;
  assign dut_presetn = presetn & ~ikr_hold_presetn;

  ikr_apb_if apb_if (.clk(clk));
  ikr_axi_if host_if (.clk(clk));
  ikr_dma_if dma_if[PortCount] (.clk(clk));
  ikr_pipe_if pipe_if[PortCount] (.clk(clk));

  ikr_dma_req_t  [PortCount-1:0] dma_req;
  ikr_dma_resp_t [PortCount-1:0] dma_resp;
  ikr_pipe_tx_t  [PortCount-1:0] pipe_tx;
  ikr_pipe_rx_t  [PortCount-1:0] pipe_rx;

  for (genvar p = 0; p < PortCount; p++) begin : g_port
    assign dma_if[p].rst_n = dut_rst_n;
    assign dma_if[p].req = dma_req[p];
    assign dma_resp[p] = dma_if[p].resp;
    assign pipe_if[p].port_tx = pipe_tx[p];
    assign pipe_rx[p] = pipe_if[p].port_rx;
  end

  ikr_top #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(dut_rst_n),
      .presetn(dut_presetn),
      .psel(apb_if.psel),
      .penable(apb_if.penable),
      .pwrite(apb_if.pwrite),
      .paddr(apb_if.paddr),
      .pwdata(apb_if.pwdata),
      .pstrb(apb_if.pstrb),
      .pprot(apb_if.pprot),
      .prdata(apb_if.prdata),
      .pready(apb_if.pready),
      .pslverr(apb_if.pslverr),
      .host_req(host_if.req),
      .host_resp(host_if.resp),
      .dma_req(dma_req),
      .dma_resp(dma_resp),
      .pipe_tx(pipe_tx),
      .pipe_rx(pipe_rx),
      .irq(irq)
  );

  // Interrupts for the tests
  always_comb ikr_irq = irq;

  // AXI protocol checkers
  ikr_axi_checker #(
      .Name("host"),
      .DesignIsMaster(1'b0)
  ) host_checker (
      .clk(clk),
      .rst_n(dut_rst_n),
      .req(host_if.req),
      .resp(host_if.resp)
  );

  for (genvar p = 0; p < PortCount; p++) begin : g_dma_checker
    ikr_axi_checker #(
        .Name(p == 0 ? "dma0" : "dma1"),
        .DesignIsMaster(1'b1),
        .AlwaysReady(1'b1),
        .req_t(ikr_dma_req_t),
        .resp_t(ikr_dma_resp_t)
    ) dma_checker (
        .clk(clk),
        .rst_n(dut_rst_n),
        .req(dma_req[p]),
        .resp(dma_resp[p])
    );
  end

  // Clock
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // Register file outputs change only in the time step of a rising clk edge, whatever the
  // timing of presetn, because their consumers are on rst_n and the port resets. A netlist has
  // no such outputs to watch.
  int unsigned field_errors;
`ifndef IKR_GATE_NETLIST
  realtime edge_time;

  always @(posedge clk) edge_time = $realtime;

  always @(dut.port_control or dut.host_control or dut.mode_command)
    if ($realtime != edge_time) begin
      $error("register file output changed between clock edges, %0.3f ns after the edge",
             $realtime - edge_time);
      field_errors++;
    end
`endif

  // Cycle watchdog
  longint unsigned cycle;
  longint unsigned max_cycles;
  string test_name;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void finish(string name, int unsigned errors);
    if (errors == 0) $display("TEST %s PASSED", name);
    else $display("TEST %s FAILED (%0d errors)", name, errors);
    $finish;
  endfunction

  initial begin
    string name;
    // The long run is bounded by its own epoch limit instead
    if (!$value$plusargs("max_cycles=%d", max_cycles))
      max_cycles = $value$plusargs("test=%s", name) && name inside {"uc1_long", "uc1_long_lanes", "bif_uc1_long"}
          ? 20000000 : 600000;
    wait (cycle >= max_cycles);
    $error("watchdog: %0d cycles passed", max_cycles);
    finish(test_name, 1);
  end

  // Test
  initial begin
    ikr_env env;
    ikr_tests tests;
    ikr_tests_bifurcation more_tests;
    ikr_tests_bif_figures figure_tests;
    ikr_tests_bif_closure closure_tests;
    ikr_tests_host_checks host_checks;
    ikr_tests_link_checks link_checks;
    ikr_tests_link_hold link_hold;
    ikr_tests_reset_checks reset_checks;
    string random_state;
    bit found;
    int unsigned reset_cycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = "link_up";
    // Assert the resets with an edge, so that a two-state random start state sees it at once. A
    // reset derived inside the design (a port reset) that starts at 0 makes no edge, so its flops
    // take reset only at the first clock edge: assertions are off until that edge has passed.
    $assertoff;
    rst_n = 1'b1;
    presetn = 1'b1;
    #0.1;
    rst_n = 1'b0;
    presetn = 1'b0;
    fork
      begin
        @(posedge clk);
        #0.1;
        $asserton;
      end
    join_none
    env = new(Cfg, pipe_if[0], pipe_if[1], apb_if, host_if, dma_if[0], dma_if[1]);
    tests = new(env);
    env.start();
    reset_cycles = $urandom_range(20, 8);
    repeat (reset_cycles) @(posedge clk);
    rst_n   <= 1'b1;
    presetn <= 1'b1;
    repeat (4) @(posedge clk);

    more_tests = new(env);
    more_tests.dispatch(test_name, found);
    if (!found) begin
      random_state = process::self().get_randstate();
      figure_tests = new(env);
      closure_tests = new(env);
      host_checks = new(env);
      link_checks = new(env);
      link_hold = new(env);
      reset_checks = new(env);
      process::self().set_randstate(random_state);
      figure_tests.dispatch(test_name, found);
      if (!found) closure_tests.dispatch(test_name, found);
      if (!found) host_checks.dispatch(test_name, found);
      if (!found) link_checks.dispatch(test_name, found);
      if (!found) link_hold.dispatch(test_name, found);
      if (!found) reset_checks.dispatch(test_name, found);
    end
    if (!found) tests.run(test_name);
    env.report();
    finish(test_name,
           env.errors + ikr_model_errors + env.host.protocol_errors + env.memory[0].protocol_errors +
           env.memory[1].protocol_errors + field_errors);
  end

  // Port coverage runs outside the test's thread, whose random stream a new fork would move
  always @(posedge clk) if (ikr_coverage::current != null) ikr_coverage::current.sample_ports();
endmodule
