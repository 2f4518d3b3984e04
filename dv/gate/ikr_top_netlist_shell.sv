// RTL ports and parameters of ikr_top around the synthesized netlist, for the top-level testbench

// Tells the testbench that the register file's internal outputs are not there to watch
`define IKR_GATE_NETLIST

module ikr_top
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg,
    parameter type host_req_t = ikr_axi_req_t,
    parameter type host_resp_t = ikr_axi_resp_t,
    parameter type dma_req_t = ikr_dma_req_t,
    parameter type dma_resp_t = ikr_dma_resp_t
) (
    input logic clk,
    input logic rst_n,

    input  logic                    presetn,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic [ApbDataWidth-1:0] pwdata,
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [ApbDataWidth-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    input  host_req_t  host_req,
    output host_resp_t host_resp,

    output dma_req_t  [PortCount-1:0] dma_req,
    input  dma_resp_t [PortCount-1:0] dma_resp,

    output ikr_pipe_tx_t [PortCount-1:0] pipe_tx,
    input  ikr_pipe_rx_t [PortCount-1:0] pipe_rx,

    output logic [LinkTargetCount-1:0] irq
);

  // The netlist is the default build only
  if (Cfg != IkrDefaultCfg) begin : g_wrong_build
    $error("the netlist is synthesized from the default configuration");
  end

  ikr_top_netlist u_netlist (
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

endmodule
