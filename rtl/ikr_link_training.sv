module ikr_link_training
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input ikr_port_control_t control,
    input logic contained,
    input ikr_credit_t advertised_posted,
    input ikr_credit_t advertised_non_posted,
    input ikr_credit_t advertised_completion,
    output logic partner_credit_valid,
    output ikr_credit_t partner_posted,
    output ikr_credit_t partner_non_posted,
    output ikr_credit_t partner_completion,
    output logic transmit_enable,
    output logic training_enable,
    output ikr_training_set_t training_set_tx,
    input logic training_sent,
    input logic training_valid,
    input ikr_training_set_t training_set_rx,
    input logic flit_valid,
    input logic flit_half,
    input logic flit_good,
    input ikr_link_control_t flit_control,
    output logic pipe_elec_idle,
    output logic [1:0] pipe_power_down,
    output logic pipe_phy_reset_n,
    input logic [LaneCount-1:0] pipe_rx_valid,
    input logic [LaneCount-1:0] pipe_rx_elec_idle,
    input logic pipe_phy_status,
    output ikr_link_state_e link_state,
    output logic link_up,
    output logic link_trained,
    output logic recovery_exit,
    output ikr_error_report_t report
);

  assign partner_credit_valid = '0;
  assign partner_posted = '0;
  assign partner_non_posted = '0;
  assign partner_completion = '0;
  assign transmit_enable = '0;
  assign training_enable = '0;
  assign training_set_tx = '0;
  assign pipe_elec_idle = '0;
  assign pipe_power_down = '0;
  assign pipe_phy_reset_n = '0;
  assign link_state = LinkDetect;
  assign link_up = '0;
  assign link_trained = '0;
  assign recovery_exit = '0;
  assign report = '0;

endmodule
