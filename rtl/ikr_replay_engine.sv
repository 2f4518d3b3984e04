// Replay engine of one port: the transmit half keeps unacked flits and resends them, the receive
// half orders received flits through the hold buffer and chooses the ack and NAK to return.
// Both halves read the link control of every good received flit, the transmit half for its ack
// and NAK and the receive half for the sequence.
module ikr_replay_engine
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    // Only the timeouts and the NAK repeat time of the port control are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input ikr_port_control_t control,
    /* verilator lint_on UNUSEDSIGNAL */
    input ikr_width_e width,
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
    // The credit update fields belong to the credit manager
    /* verilator lint_off UNUSEDSIGNAL */
    input ikr_link_control_t flit_control,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic flit_good,
    output logic hold_available,
    input logic hold_read_enable,
    input logic hold_read_half,
    output logic [WideWidth-1:0] hold_read_data,
    input logic hold_release,
    output logic [SeqWidth-1:0] acked_sequence,
    output logic [SeqWidth-1:0] expected_sequence,
    output logic [15:0] round_trip,
    output ikr_error_report_t report
);

  logic nak_accepted;
  logic ack_timer_expired;
  logic [15:0] nak_limit;

  // Automatic ack timeout, the larger of 1,000 cycles and the round trip plus the NAK timeout in
  // effect plus 64, so that a lost resend is found by the NAK timer before a second go-back. It
  // is registered for timing and, like the NAK timeout, follows a longer round trip a cycle late.
  localparam int unsigned AckTimeoutFloor = 1000;
  localparam int unsigned FirstRoundTrip = 400;
  localparam int unsigned AckMargin = 64;

  logic [17:0] ack_sum;
  logic [15:0] automatic_ack_timeout;
  logic [15:0] ack_timeout;

  assign ack_sum = 18'((round_trip == '0) ? 16'(FirstRoundTrip) : round_trip) + 18'(nak_limit)
      + 18'(AckMargin);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      automatic_ack_timeout <= 16'(AckTimeoutFloor);
    end else if (ack_sum < 18'(AckTimeoutFloor)) begin
      automatic_ack_timeout <= 16'(AckTimeoutFloor);
    end else if (ack_sum > 18'hFFFF) begin
      automatic_ack_timeout <= '1;
    end else begin
      automatic_ack_timeout <= ack_sum[15:0];
    end
  end

  assign ack_timeout = (control.ack_timeout != '0) ? control.ack_timeout : automatic_ack_timeout;

  ikr_replay_transmit #(
      .Cfg(Cfg)
  ) u_transmit (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ack_timeout          (ack_timeout),
      .link_up              (link_up),
      .recovery_exit        (recovery_exit),
      .replay_write_valid   (replay_write_valid),
      .replay_write_sequence(replay_write_sequence),
      .replay_write_index   (replay_write_index),
      .replay_write_data    (replay_write_data),
      .resend_valid         (resend_valid),
      .resend_ready         (resend_ready),
      .resend_sequence      (resend_sequence),
      .resend_index         (resend_index),
      .resend_data          (resend_data),
      .next_sequence        (next_sequence),
      .window_full          (window_full),
      .new_flit_sent        (new_flit_sent),
      .flit_valid           (flit_valid),
      .flit_half            (flit_half),
      .flit_type            (flit_control.flit_type),
      .flit_ack             (flit_control.ack),
      .flit_nak_kind        (flit_control.nak_kind),
      .flit_nak_offset      (flit_control.nak_offset),
      .flit_good            (flit_good),
      .acked_sequence       (acked_sequence),
      .nak_accepted         (nak_accepted),
      .ack_timer_expired    (ack_timer_expired),
      .round_trip           (round_trip)
  );

  ikr_replay_receive #(
      .Cfg(Cfg)
  ) u_receive (
      .clk               (clk),
      .rst_n             (rst_n),
      .nak_timeout       (control.nak_timeout),
      .nak_repeat        (control.nak_repeat),
      .round_trip        (round_trip),
      .width             (width),
      .nak_limit         (nak_limit),
      .link_up           (link_up),
      .recovery_exit     (recovery_exit),
      .flit_valid        (flit_valid),
      .flit_half         (flit_half),
      .flit_data         (flit_data),
      .flit_type         (flit_control.flit_type),
      .flit_sequence     (flit_control.sequence_number),
      .flit_good         (flit_good),
      .control_ack       (control_ack),
      .control_nak_kind  (control_nak_kind),
      .control_nak_offset(control_nak_offset),
      .nak_sent          (nak_sent),
      .hold_available    (hold_available),
      .hold_read_enable  (hold_read_enable),
      .hold_read_half    (hold_read_half),
      .hold_read_data    (hold_read_data),
      .hold_release      (hold_release),
      .expected_sequence (expected_sequence)
  );

  // Error events
  always_comb begin
    report = '0;
    report.events[ErrReplay] = nak_accepted;
    report.events[ErrReplayStall] = ack_timer_expired;
  end

`ifndef SYNTHESIS
  function automatic int unsigned expected_ack_timeout(logic [15:0] trip, logic [15:0] nak);
    int unsigned sum;
    sum = ((trip == '0) ? 400 : int'(trip)) + int'(nak) + 64;
    if (sum < 1000) return 1000;
    return (sum > 65535) ? 65535 : sum;
  endfunction

  automatic_ack_timeout_rule :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> int'(automatic_ack_timeout) == expected_ack_timeout(
      $past(round_trip), $past(nak_limit)
  ));
  ack_timer_always_on :
  assert property (@(posedge clk) disable iff (!rst_n) ack_timeout != '0);
  events_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(report.events));
`endif

endmodule
