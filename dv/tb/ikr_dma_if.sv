// DMA master bundle of one port, with the ID bit that names the link core
interface ikr_dma_if (
    input logic clk
);
  logic rst_n;
  ikr_pkg::ikr_dma_req_t req;
  ikr_pkg::ikr_dma_resp_t resp;
endinterface
