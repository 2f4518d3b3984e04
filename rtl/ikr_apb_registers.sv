module ikr_apb_registers
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic presetn,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic [ApbDataWidth-1:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [ApbDataWidth-1:0] prdata,
    output logic pready,
    output logic pslverr,
    output ikr_port_control_t [PortCount-1:0] port_control,
    input ikr_port_status_t [PortCount-1:0] port_status,
    output ikr_host_control_t host_control
);

  assign prdata = '0;
  assign pready = '0;
  assign pslverr = '0;
  assign port_control = '0;
  assign host_control = '0;

endmodule
