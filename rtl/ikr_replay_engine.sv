module ikr_replay_engine
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input ikr_port_control_t control,
    input logic link_up,
    input logic recovery_exit,
    input logic replay_write_valid,
    input logic [SeqWidth-1:0] replay_write_sequence,
    input logic [1:0] replay_write_index,
    input logic [BeatWidth-1:0] replay_write_data,
    output logic resend_valid,
    input logic resend_ready,
    output logic [SeqWidth-1:0] resend_sequence,
    output logic [1:0] resend_index,
    output logic [BeatWidth-1:0] resend_data,
    output logic [SeqWidth-1:0] next_sequence,
    output logic window_full,
    input logic new_flit_sent,
    output logic [SeqWidth-1:0] control_ack,
    output ikr_nak_kind_e control_nak_kind,
    output logic [NakOffsetWidth-1:0] control_nak_offset,
    input logic nak_sent,
    input logic flit_valid,
    input logic flit_half,
    input logic [WideWidth-1:0] flit_data,
    input ikr_link_control_t flit_control,
    input logic flit_good,
    output logic hold_available,
    input logic hold_read_enable,
    input logic hold_read_half,
    output logic [WideWidth-1:0] hold_read_data,
    input logic hold_release,
    output logic [SeqWidth-1:0] acked_sequence,
    output logic [SeqWidth-1:0] expected_sequence,
    output ikr_error_report_t report
);

  assign resend_valid = '0;
  assign resend_sequence = '0;
  assign resend_index = '0;
  assign resend_data = '0;
  assign next_sequence = '0;
  assign window_full = '0;
  assign control_ack = '0;
  assign control_nak_kind = NakNone;
  assign control_nak_offset = '0;
  assign hold_available = '0;
  assign hold_read_data = '0;
  assign acked_sequence = '0;
  assign expected_sequence = '0;
  assign report = '0;

endmodule
