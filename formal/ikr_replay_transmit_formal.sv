// Proof harness of the replay transmit half at a small sequence space
module ikr_replay_transmit_formal
  import ikr_pkg::*;
#(
    parameter bit Lite = 1'b0,
    parameter int unsigned SequenceWidth = 3,
    parameter int unsigned ReplayDepth = 4,
    parameter bit WriteContract = 1'b0,
    parameter int unsigned TimeoutLimit = 16'hFFFF
) (
    input logic clk,
    input logic rst_n,
    input logic [15:0] ack_timeout,
    input logic link_up,
    input logic recovery_exit,
    input logic replay_write_valid,
    input logic [SequenceWidth-1:0] replay_write_sequence,
    input logic [1:0] replay_write_index,
    input logic [BeatWidth-1:0] replay_write_data,
    input logic resend_ready,
    input logic new_flit_sent,
    input logic flit_valid,
    input logic flit_half,
    input ikr_flit_type_e flit_type,
    input logic [SequenceWidth-1:0] flit_ack,
    input ikr_nak_kind_e flit_nak_kind,
    input logic [NakOffsetWidth-1:0] flit_nak_offset,
    input logic flit_good
);

  function automatic ikr_cfg_t small_cfg();
    ikr_cfg_t cfg;
    cfg = Lite ? IkrLiteCfg : IkrDefaultCfg;
    cfg.replay_depth = ReplayDepth;
    return cfg;
  endfunction

  localparam ikr_cfg_t Cfg = small_cfg();

  logic resend_valid;
  logic [SequenceWidth-1:0] resend_sequence;
  logic [1:0] resend_index;
  logic [BeatWidth-1:0] resend_data;
  logic [SequenceWidth-1:0] next_sequence;
  logic window_full;
  logic [SequenceWidth-1:0] acked_sequence;
  logic nak_accepted;
  logic ack_timer_expired;
  logic [15:0] round_trip;

  // Start in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // The packer counts a new flit only with room in the window
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (new_flit_sent) begin
      assume (!window_full);
    end
  end

  // The packer writes each new flit as four beats on consecutive cycles, the first with the count
  logic last_write_valid;
  logic [1:0] last_write_index;
  logic [SequenceWidth-1:0] last_write_sequence;

  always_ff @(posedge clk) begin
    last_write_valid <= rst_n && replay_write_valid;
    last_write_index <= replay_write_index;
    last_write_sequence <= replay_write_sequence;
  end

  always_comb begin
    assume (ack_timeout <= 16'(TimeoutLimit));
    if (WriteContract && rst_n) begin
      assume (!new_flit_sent || (replay_write_valid && (replay_write_index == 2'd0)
          && (replay_write_sequence == next_sequence)));
      assume (!(replay_write_valid && (replay_write_index == 2'd0)) || new_flit_sent);
      if (last_write_valid && (last_write_index != 2'd3)) begin
        assume (replay_write_valid && (replay_write_index == last_write_index + 2'd1)
            && (replay_write_sequence == last_write_sequence));
      end else if (replay_write_valid) begin
        assume (replay_write_index == 2'd0);
      end
    end
  end

  ikr_replay_transmit #(
      .Cfg(Cfg),
      .SequenceWidth(SequenceWidth)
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
      .flit_type            (flit_type),
      .flit_ack             (flit_ack),
      .flit_nak_kind        (flit_nak_kind),
      .flit_nak_offset      (flit_nak_offset),
      .flit_good            (flit_good),
      .acked_sequence       (acked_sequence),
      .nak_accepted         (nak_accepted),
      .ack_timer_expired    (ack_timer_expired),
      .round_trip           (round_trip)
  );

endmodule
