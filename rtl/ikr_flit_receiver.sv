module ikr_flit_receiver
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input ikr_link_state_e link_state,
    input logic [BeatWidth-1:0] pipe_data,
    input logic pipe_data_valid,
    input logic pipe_start_flit,
    output logic flit_valid,
    output logic flit_half,
    output logic [WideWidth-1:0] flit_data,
    output ikr_link_control_t flit_control,
    output logic flit_good,
    output logic training_valid,
    output ikr_training_set_t training_set,
    input logic hold_available,
    output logic hold_read_enable,
    output logic hold_read_half,
    input logic [WideWidth-1:0] hold_read_data,
    output logic hold_release,
    output logic tlp_hdr_valid,
    input logic tlp_hdr_ready,
    output logic [HeaderWidth-1:0] tlp_hdr,
    output logic tlp_beat_valid,
    input logic tlp_beat_ready,
    output ikr_wide_beat_t tlp_beat,
    output ikr_error_report_t report
);

  assign flit_valid = '0;
  assign flit_half = '0;
  assign flit_data = '0;
  assign flit_control = '0;
  assign flit_good = '0;
  assign training_valid = '0;
  assign training_set = '0;
  assign hold_read_enable = '0;
  assign hold_read_half = '0;
  assign hold_release = '0;
  assign tlp_hdr_valid = '0;
  assign tlp_hdr = '0;
  assign tlp_beat_valid = '0;
  assign tlp_beat = '0;
  assign report = '0;

endmodule
