// Receive side of the flit layer: the decoder aligns, corrects and checks flits from the lane unit
// and hands each one to the replay engine, and the unpacker reads accepted flits back from the hold
// buffer in sequence order and cuts out the TLPs.
module ikr_flit_receiver
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input ikr_link_state_e link_state,
    input logic [BeatWidth-1:0] rx_beat,
    input logic rx_beat_valid,
    input logic rx_beat_start,
    output logic flit_valid,
    output logic flit_half,
    output logic [WideWidth-1:0] flit_data,
    output ikr_link_control_t flit_control,
    output logic flit_good,
    output logic training_valid,
    output ikr_training_set_t training_set,
    output ikr_fec_fix_t fec_fix,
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

  logic fec_corrected;
  logic flit_uncorrectable;
  logic malformed;
  logic [HeaderWidth-1:0] malformed_header;

  ikr_flit_decoder #(
      .Cfg(Cfg)
  ) u_decoder (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_state        (link_state),
      .rx_beat           (rx_beat),
      .rx_beat_valid     (rx_beat_valid),
      .rx_beat_start     (rx_beat_start),
      .flit_valid        (flit_valid),
      .flit_half         (flit_half),
      .flit_data         (flit_data),
      .flit_control      (flit_control),
      .flit_good         (flit_good),
      .training_valid    (training_valid),
      .training_set      (training_set),
      .fec_corrected     (fec_corrected),
      .fec_fix           (fec_fix),
      .flit_uncorrectable(flit_uncorrectable)
  );

  ikr_flit_unpacker u_unpacker (
      .clk             (clk),
      .rst_n           (rst_n),
      .hold_available  (hold_available),
      .hold_read_enable(hold_read_enable),
      .hold_read_half  (hold_read_half),
      .hold_read_data  (hold_read_data),
      .hold_release    (hold_release),
      .tlp_hdr_valid   (tlp_hdr_valid),
      .tlp_hdr_ready   (tlp_hdr_ready),
      .tlp_hdr         (tlp_hdr),
      .tlp_beat_valid  (tlp_beat_valid),
      .tlp_beat_ready  (tlp_beat_ready),
      .tlp_beat        (tlp_beat),
      .malformed       (malformed),
      .malformed_header(malformed_header)
  );

  always_comb begin
    report = '0;
    report.events[ErrFecCorrected] = fec_corrected;
    report.events[ErrFlitUncorrectable] = flit_uncorrectable;
    report.events[ErrMalformed] = malformed;
    report.header_valid = malformed;
    report.header = malformed_header;
  end

`ifndef SYNTHESIS
  header_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      tlp_hdr_valid && !tlp_hdr_ready |=> tlp_hdr_valid && $stable(
      tlp_hdr
  ));
  beat_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      tlp_beat_valid && !tlp_beat_ready |=> tlp_beat_valid && $stable(
      tlp_beat
  ));
  training_only_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n) training_valid |-> flit_valid && flit_good);
`endif

endmodule
