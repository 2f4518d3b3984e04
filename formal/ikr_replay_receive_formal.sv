// Proof harness of the replay receive half at a small sequence space
module ikr_replay_receive_formal
  import ikr_pkg::*;
#(
    parameter bit Lite = 1'b0,
    parameter int unsigned SequenceWidth = 3,
    parameter int unsigned HoldDepth = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [15:0] nak_timeout,
    input logic [7:0] nak_repeat,
    input logic [15:0] round_trip,
    input logic link_up,
    input logic recovery_exit,
    input logic flit_valid,
    input logic flit_half,
    input logic [WideWidth-1:0] flit_data,
    input ikr_flit_type_e flit_type,
    input logic [SequenceWidth-1:0] flit_sequence,
    input logic flit_good,
    input logic nak_sent,
    input logic hold_read_enable,
    input logic hold_read_half,
    input logic hold_release
);

  function automatic ikr_cfg_t small_cfg();
    ikr_cfg_t cfg;
    cfg = Lite ? IkrLiteCfg : IkrDefaultCfg;
    cfg.hold_depth = HoldDepth;
    return cfg;
  endfunction

  localparam ikr_cfg_t Cfg = small_cfg();

  logic [SequenceWidth-1:0] control_ack;
  ikr_nak_kind_e control_nak_kind;
  logic [NakOffsetWidth-1:0] control_nak_offset;
  logic hold_available;
  logic [WideWidth-1:0] hold_read_data;
  logic [SequenceWidth-1:0] expected_sequence;

  // Start in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // Burst phase: first half, second half, then two idle cycles as at the link rate
  typedef enum logic [1:0] {
    PhaseIdle,
    PhaseSecond,
    PhaseGap,
    PhaseLastGap
  } phase_e;

  phase_e phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= PhaseIdle;
    end else begin
      case (phase)
        PhaseIdle: phase <= (flit_valid && !flit_half) ? PhaseSecond : PhaseIdle;
        PhaseSecond: phase <= PhaseGap;
        PhaseGap: phase <= PhaseLastGap;
        default: phase <= PhaseIdle;
      endcase
    end
  end

  // Partner bursts and the unpacker reading only what is available
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (phase == PhaseIdle) begin
      assume (!(flit_valid && flit_half));
    end
    if (phase == PhaseSecond) begin
      assume (flit_valid && flit_half);
    end
    if ((phase == PhaseGap) || (phase == PhaseLastGap)) begin
      assume (!flit_valid);
    end
    if (hold_release || hold_read_enable) begin
      assume (hold_available);
    end
  end

  ikr_replay_receive #(
      .Cfg(Cfg),
      .SequenceWidth(SequenceWidth)
  ) u_receive (
      .clk               (clk),
      .rst_n             (rst_n),
      .nak_timeout       (nak_timeout),
      .nak_repeat        (nak_repeat),
      .round_trip        (round_trip),
      .width             (WidthX8),
      .nak_limit         (),
      .link_up           (link_up),
      .recovery_exit     (recovery_exit),
      .flit_valid        (flit_valid),
      .flit_half         (flit_half),
      .flit_data         (flit_data),
      .flit_type         (flit_type),
      .flit_sequence     (flit_sequence),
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

endmodule
