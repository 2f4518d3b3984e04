module ikr_rx_checker
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input ikr_port_control_t control,
    input logic contained,
    input logic tlp_hdr_valid,
    output logic tlp_hdr_ready,
    input logic [HeaderWidth-1:0] tlp_hdr,
    input logic tlp_beat_valid,
    output logic tlp_beat_ready,
    input ikr_wide_beat_t tlp_beat,
    output logic rx_p_hdr_valid,
    input logic rx_p_hdr_ready,
    output ikr_tlp_hdr_t rx_p_hdr,
    output logic rx_p_beat_valid,
    input logic rx_p_beat_ready,
    output ikr_wide_beat_t rx_p_beat,
    output logic rx_np_valid,
    input logic rx_np_ready,
    output ikr_tlp_hdr_t rx_np_hdr,
    output ikr_stamp_t rx_np_stamp,
    output logic cpl_hdr_valid,
    input logic cpl_hdr_ready,
    output ikr_tlp_hdr_t cpl_hdr,
    output ikr_stamp_t cpl_stamp,
    output logic cpl_beat_valid,
    input logic cpl_beat_ready,
    output ikr_wide_beat_t cpl_beat,
    output logic ur_valid,
    input logic ur_ready,
    output ikr_tlp_hdr_t ur_hdr,
    output logic rx_consume_valid,
    output ikr_class_e rx_consume_class,
    output logic [DataCreditWidth-1:0] rx_consume_data,
    output ikr_error_report_t report
);

  assign tlp_hdr_ready = '0;
  assign tlp_beat_ready = '0;
  assign rx_p_hdr_valid = '0;
  assign rx_p_hdr = '0;
  assign rx_p_beat_valid = '0;
  assign rx_p_beat = '0;
  assign rx_np_valid = '0;
  assign rx_np_hdr = '0;
  assign rx_np_stamp = '0;
  assign cpl_hdr_valid = '0;
  assign cpl_hdr = '0;
  assign cpl_stamp = '0;
  assign cpl_beat_valid = '0;
  assign cpl_beat = '0;
  assign ur_valid = '0;
  assign ur_hdr = '0;
  assign rx_consume_valid = '0;
  assign rx_consume_class = ClassNone;
  assign rx_consume_data = '0;
  assign report = '0;

endmodule
