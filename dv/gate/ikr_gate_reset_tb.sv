// Reset from unknown state: every control output must be known once the resets have been held
`timescale 1ns / 1ps

module ikr_gate_reset_tb;
  import ikr_pkg::*;

  localparam realtime HalfPeriod = 1.25ns;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned IdleCycles = 200;

  logic clk;
  logic rst_n;
  logic presetn;
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [ApbDataWidth-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [ApbDataWidth-1:0] prdata;
  logic pready;
  logic pslverr;
  ikr_axi_req_t host_req;
  ikr_axi_resp_t host_resp;
  ikr_dma_req_t [PortCount-1:0] dma_req;
  ikr_dma_resp_t [PortCount-1:0] dma_resp;
  ikr_pipe_tx_t [PortCount-1:0] pipe_tx;
  ikr_pipe_rx_t [PortCount-1:0] pipe_rx;
  logic [LinkTargetCount-1:0] irq;

  ikr_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .presetn(presetn),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .host_req(host_req),
      .host_resp(host_resp),
      .dma_req(dma_req),
      .dma_resp(dma_resp),
      .pipe_tx(pipe_tx),
      .pipe_rx(pipe_rx),
      .irq(irq)
  );

  // Control outputs by name
  function automatic int unsigned unknown_controls(output string names);
    int unsigned count = 0;
    names = "";
    begin
      logic [63:0] bits[string];
      bits["pready"] = 64'(pready);
      bits["pslverr"] = 64'(pslverr);
      bits["host aw_ready"] = 64'(host_resp.aw_ready);
      bits["host w_ready"] = 64'(host_resp.w_ready);
      bits["host b_valid"] = 64'(host_resp.b_valid);
      bits["host ar_ready"] = 64'(host_resp.ar_ready);
      bits["host r_valid"] = 64'(host_resp.r_valid);
      bits["irq"] = 64'(irq);
      for (int port = 0; port < PortCount; port++) begin
        string prefix = $sformatf("port %0d ", port);
        bits[{prefix, "dma aw_valid"}] = 64'(dma_req[port].aw_valid);
        bits[{prefix, "dma w_valid"}] = 64'(dma_req[port].w_valid);
        bits[{prefix, "dma b_ready"}] = 64'(dma_req[port].b_ready);
        bits[{prefix, "dma ar_valid"}] = 64'(dma_req[port].ar_valid);
        bits[{prefix, "dma r_ready"}] = 64'(dma_req[port].r_ready);
        bits[{prefix, "pipe data_valid"}] = 64'(pipe_tx[port].data_valid);
        bits[{prefix, "pipe start_flit"}] = 64'(pipe_tx[port].start_flit);
        bits[{prefix, "pipe elec_idle"}] = 64'(pipe_tx[port].elec_idle);
        bits[{prefix, "pipe power_down"}] = 64'(pipe_tx[port].power_down);
        bits[{prefix, "pipe phy_reset_n"}] = 64'(pipe_tx[port].phy_reset_n);
        bits[{prefix, "pipe mode"}] = 64'(pipe_tx[port].mode);
      end
      foreach (bits[name]) begin
        if ($isunknown(bits[name])) begin
          count++;
          names = {names, " ", name};
        end
      end
    end
    return count;
  endfunction

  function automatic int unsigned unknown_bits();
    int unsigned count = 0;
    logic [$bits(host_resp)+$bits(dma_req)+$bits(pipe_tx)+$bits(prdata)-1:0] outputs;
    outputs = {host_resp, dma_req, pipe_tx, prdata};
    foreach (outputs[index]) begin
      if ($isunknown(outputs[index])) count++;
    end
    return count;
  endfunction

  // Clock
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // Idle inputs, resets held, then released
  initial begin
    int unsigned errors;
    int unsigned checked;
    string names;
    errors = 0;
    checked = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    host_req = '0;
    dma_resp = '0;
    pipe_rx = '0;
    rst_n = 1'b0;
    presetn = 1'b0;

    repeat (ResetCycles) @(posedge clk);
    #0.1;
    if (unknown_controls(names) != 0) begin
      $error("unknown at the end of reset:%s", names);
      errors++;
    end
    checked++;
    // Data behind unreset flops is still unknown here, which shows the run started from X
    $display("MEASURE unknown_output_bits_in_reset %0d", unknown_bits());
    rst_n   = 1'b1;
    presetn = 1'b1;

    for (int cycle = 0; cycle < IdleCycles; cycle++) begin
      @(posedge clk);
      #0.1;
      checked++;
      if (unknown_controls(names) != 0) begin
        $error("unknown %0d cycles after reset:%s", cycle + 1, names);
        errors++;
        if (errors >= 10) break;
      end
    end

    $display("MEASURE control_outputs_checked_cycles %0d", checked);
    if (errors == 0) $display("TEST gate_reset PASSED");
    else $display("TEST gate_reset FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
