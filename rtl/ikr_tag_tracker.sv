module ikr_tag_tracker
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input ikr_port_control_t control,
    input logic tick_us,
    input logic contained,
    input logic tag_request_valid,
    output logic tag_request_ready,
    input ikr_tag_request_t tag_request,
    output logic [TagWidth-1:0] tag_grant,
    input logic cpl_hdr_valid,
    output logic cpl_hdr_ready,
    input ikr_tlp_hdr_t cpl_hdr,
    input ikr_stamp_t cpl_stamp,
    input logic cpl_beat_valid,
    output logic cpl_beat_ready,
    input ikr_wide_beat_t cpl_beat,
    input logic [StampWidth-1:0] b_count_total,
    input logic [BucketCount-1:0][StampWidth-1:0] b_count_bucket,
    output logic host_return_valid,
    input logic host_return_ready,
    output ikr_host_return_t host_return,
    output logic idle,
    output ikr_error_report_t report
);

  assign tag_request_ready = '0;
  assign tag_grant = '0;
  assign cpl_hdr_ready = '0;
  assign cpl_beat_ready = '0;
  assign host_return_valid = '0;
  assign host_return = '0;
  assign idle = '0;
  assign report = '0;

endmodule
