// Lite build: FEC and selective replay left out
module ikr_top_lite
  import ikr_pkg::*;
(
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

    input  ikr_axi_req_t  host_req,
    output ikr_axi_resp_t host_resp,

    output ikr_dma_req_t  [PortCount-1:0] dma_req,
    input  ikr_dma_resp_t [PortCount-1:0] dma_resp,

    output ikr_pipe_tx_t [PortCount-1:0] pipe_tx,
    input  ikr_pipe_rx_t [PortCount-1:0] pipe_rx,

    output logic [LinkTargetCount-1:0] irq
);

  ikr_top #(
      .Cfg(IkrLiteCfg)
  ) u_top (
      .clk      (clk),
      .rst_n    (rst_n),
      .presetn  (presetn),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .host_req (host_req),
      .host_resp(host_resp),
      .dma_req  (dma_req),
      .dma_resp (dma_resp),
      .pipe_tx  (pipe_tx),
      .pipe_rx  (pipe_rx),
      .irq      (irq)
  );

endmodule
