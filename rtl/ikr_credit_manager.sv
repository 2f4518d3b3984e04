module ikr_credit_manager
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input ikr_port_control_t control,
    input logic tick_us,
    input logic link_up,
    input logic partner_credit_valid,
    input ikr_credit_t partner_posted,
    input ikr_credit_t partner_non_posted,
    input ikr_credit_t partner_completion,
    output ikr_credit_t advertised_posted,
    output ikr_credit_t advertised_non_posted,
    output ikr_credit_t advertised_completion,
    input logic flit_valid,
    input logic flit_half,
    input logic flit_good,
    input ikr_link_control_t flit_control,
    output ikr_credit_t [2:0] tx_credit_room,
    output logic [2:0] tx_header_infinite,
    output logic [2:0] tx_data_infinite,
    input logic tx_consume_valid,
    input ikr_class_e tx_consume_class,
    input logic [DataCreditWidth-1:0] tx_consume_data,
    input logic [2:0] tx_class_waiting,
    input logic window_full,
    input logic rx_consume_valid,
    input ikr_class_e rx_consume_class,
    input logic [DataCreditWidth-1:0] rx_consume_data,
    input logic rx_release_valid,
    input ikr_class_e rx_release_class,
    input logic [DataCreditWidth-1:0] rx_release_data,
    output ikr_class_e update_class,
    output ikr_credit_t update_credit,
    input logic update_sent,
    output ikr_error_report_t report
);

  assign advertised_posted = '0;
  assign advertised_non_posted = '0;
  assign advertised_completion = '0;
  assign tx_credit_room = '0;
  assign tx_header_infinite = '0;
  assign tx_data_infinite = '0;
  assign update_class = ClassNone;
  assign update_credit = '0;
  assign report = '0;

endmodule
