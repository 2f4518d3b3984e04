module ikr_axi_slave_bridge
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg,
    parameter type axi_req_t = ikr_axi_req_t,
    parameter type axi_resp_t = ikr_axi_resp_t
) (
    input logic clk,
    input logic rst_n,
    input ikr_host_control_t host_control,
    input ikr_port_control_t [PortCount-1:0] port_control,
    input axi_req_t axi_req,
    output axi_resp_t axi_resp,
    output logic [PortCount-1:0] host_p_hdr_valid,
    input logic [PortCount-1:0] host_p_hdr_ready,
    output ikr_tlp_hdr_t [PortCount-1:0] host_p_hdr,
    output logic [PortCount-1:0] host_p_beat_valid,
    input logic [PortCount-1:0] host_p_beat_ready,
    output ikr_beat_t [PortCount-1:0] host_p_beat,
    output logic [PortCount-1:0] host_np_valid,
    input logic [PortCount-1:0] host_np_ready,
    output ikr_tlp_hdr_t [PortCount-1:0] host_np_hdr,
    output logic [PortCount-1:0][31:0] host_np_data,
    output logic [PortCount-1:0] tag_request_valid,
    input logic [PortCount-1:0] tag_request_ready,
    output ikr_tag_request_t [PortCount-1:0] tag_request,
    input logic [PortCount-1:0][TagWidth-1:0] tag_grant,
    input logic [PortCount-1:0] host_return_valid,
    output logic [PortCount-1:0] host_return_ready,
    input ikr_host_return_t [PortCount-1:0] host_return,
    input logic [PortCount-1:0] port_available,
    input logic [PortCount-1:0] port_contained,
    input logic [PortCount-1:0] port_in_reset,
    output logic [PortCount-1:0] host_idle,
    output logic [PortCount-1:0] host_admission_timeout
);

  assign axi_resp = '0;
  assign host_p_hdr_valid = '0;
  assign host_p_hdr = '0;
  assign host_p_beat_valid = '0;
  assign host_p_beat = '0;
  assign host_np_valid = '0;
  assign host_np_hdr = '0;
  assign host_np_data = '0;
  assign tag_request_valid = '0;
  assign tag_request = '0;
  assign host_return_ready = '0;
  assign host_idle = '0;
  assign host_admission_timeout = '0;

endmodule
