module ikr_flit_packer
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic tlp_hdr_valid,
    output logic tlp_hdr_ready,
    input ikr_tlp_hdr_t tlp_hdr,
    input logic tlp_beat_valid,
    output logic tlp_beat_ready,
    input ikr_beat_t tlp_beat,
    output logic replay_write_valid,
    output logic [SeqWidth-1:0] replay_write_sequence,
    output logic [1:0] replay_write_index,
    output logic [BeatWidth-1:0] replay_write_data,
    input logic resend_valid,
    output logic resend_ready,
    input logic [SeqWidth-1:0] resend_sequence,
    input logic [1:0] resend_index,
    input logic [BeatWidth-1:0] resend_data,
    input logic [SeqWidth-1:0] next_sequence,
    input logic window_full,
    output logic new_flit_sent,
    input logic [SeqWidth-1:0] control_ack,
    input ikr_nak_kind_e control_nak_kind,
    input logic [NakOffsetWidth-1:0] control_nak_offset,
    output logic nak_sent,
    input ikr_class_e update_class,
    input ikr_credit_t update_credit,
    output logic update_sent,
    input logic transmit_enable,
    input logic training_enable,
    input ikr_training_set_t training_set,
    output logic training_sent,
    output logic [BeatWidth-1:0] pipe_data,
    output logic pipe_data_valid,
    output logic pipe_start_flit
);

  assign tlp_hdr_ready = '0;
  assign tlp_beat_ready = '0;
  assign replay_write_valid = '0;
  assign replay_write_sequence = '0;
  assign replay_write_index = '0;
  assign replay_write_data = '0;
  assign resend_ready = '0;
  assign new_flit_sent = '0;
  assign nak_sent = '0;
  assign update_sent = '0;
  assign training_sent = '0;
  assign pipe_data = '0;
  assign pipe_data_valid = '0;
  assign pipe_start_flit = '0;

endmodule
