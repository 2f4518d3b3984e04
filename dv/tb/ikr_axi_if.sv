// AXI4 bundle as the request and response structs of the package
interface ikr_axi_if (
    input logic clk
);
  ikr_pkg::ikr_axi_req_t  req;
  ikr_pkg::ikr_axi_resp_t resp;
endinterface
