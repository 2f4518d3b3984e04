// Replay transmit properties, bound into every ikr_replay_transmit
module ikr_replay_transmit_checker
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg,
    parameter int unsigned SequenceWidth = SeqWidth
) (
    input logic clk,
    input logic rst_n,

    input logic flit_valid,
    input logic flit_half,
    input logic flit_good,
    input ikr_flit_type_e flit_type,
    input logic [SequenceWidth-1:0] flit_ack,
    input ikr_nak_kind_e flit_nak_kind,
    input logic [NakOffsetWidth-1:0] flit_nak_offset,
    input logic new_flit_sent,

    input logic [SequenceWidth-1:0] oldest,
    input logic [SequenceWidth-1:0] next,
    input logic nak_accepted,
    input logic nak_queue,
    input logic nak_go_back,
    input logic resend_start,
    input logic [SequenceWidth-1:0] candidate
);

  localparam int unsigned ReplayDepth = Cfg.replay_depth;
  localparam int unsigned CountWidth = SequenceWidth + 2;

  typedef logic [SequenceWidth-1:0] seq_t;
  typedef logic [CountWidth-1:0] count_t;

  // Link control of good flits, one and two cycles late
  logic control_valid;
  seq_t control_ack;
  ikr_nak_kind_e control_nak_kind;
  logic [NakOffsetWidth-1:0] control_nak_offset;
  logic nak_stage_valid;
  logic nak_stage_repeat;
  seq_t nak_stage_sequence;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_valid <= 1'b0;
      control_ack <= '0;
      control_nak_kind <= NakNone;
      control_nak_offset <= '0;
      nak_stage_valid <= 1'b0;
      nak_stage_repeat <= 1'b0;
      nak_stage_sequence <= '0;
    end else begin
      control_valid <= flit_valid && !flit_half && flit_good &&
          ((flit_type == FlitNop) || (flit_type == FlitPayload));
      control_ack <= flit_ack;
      control_nak_kind <= flit_nak_kind;
      control_nak_offset <= flit_nak_offset;
      nak_stage_valid <= control_valid && ((control_nak_kind == NakSelective) ||
          (control_nak_kind == NakGoBackN) || (control_nak_kind == NakRepeat));
      nak_stage_repeat <= control_valid && (control_nak_kind == NakRepeat);
      nak_stage_sequence <= control_ack + 1'b1 + seq_t'(control_nak_offset);
    end
  end

  // Reference A after the ack rule
  seq_t unacked;
  seq_t step;
  logic step_taken;
  seq_t expected_oldest;

  assign unacked = next - oldest;
  assign step = control_ack - (oldest - 1'b1);
  assign step_taken = control_valid && (step >= seq_t'(1)) && (step <= unacked);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_oldest <= '0;
    end else begin
      expected_oldest <= step_taken ? oldest + step : oldest;
    end
  end

  // Reference NAK window, checked after the ack of the same flit
  logic nak_in_window;

  assign nak_in_window = nak_stage_valid && ((nak_stage_sequence - oldest) < unacked);

  // Free replay slots as a place: sends take one, acks return the distance A moved
  seq_t   last_oldest;
  seq_t   last_next;
  logic   last_sent;
  seq_t   released;
  seq_t   taken;
  count_t free_slots;
  count_t free_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_oldest <= '0;
      last_next   <= '0;
      last_sent   <= 1'b0;
    end else begin
      last_oldest <= oldest;
      last_next   <= next;
      last_sent   <= new_flit_sent;
    end
  end

  assign released = oldest - last_oldest;
  assign taken = next - last_next;
  assign free_now = free_slots + count_t'(released) - count_t'(taken);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_slots <= count_t'(ReplayDepth);
    end else begin
      free_slots <= free_now;
    end
  end

  // Properties
  window_ordered :
  assert property (@(posedge clk) !rst_n || (unacked <= seq_t'(ReplayDepth)));
  next_steps_by_send :
  assert property (@(posedge clk) !rst_n || (next == last_next + seq_t'(last_sent)));
  ack_rule :
  assert property (@(posedge clk) !rst_n || (oldest == expected_oldest));
  nak_rule :
  assert property (@(posedge clk) !rst_n || !nak_accepted || nak_in_window);
  nak_taken_unless_repeat :
  assert property (@(posedge clk) !rst_n || !nak_in_window || nak_stage_repeat || nak_accepted);
  nak_accepted_has_effect :
  assert property (@(posedge clk) !rst_n || (nak_accepted == (nak_queue || nak_go_back)));
  nak_effect_in_window :
  assert property (@(posedge clk) !rst_n || !(nak_queue || nak_go_back) || nak_in_window);
  slots_conserved :
  assert property (@(posedge clk) !rst_n ||
      ((free_now + count_t'(unacked) == count_t'(ReplayDepth)) &&
       (free_now <= count_t'(ReplayDepth))));
  resend_in_window :
  assert property (@(posedge clk) !rst_n || !resend_start || ((candidate - oldest) < unacked));

  half_space_ack :
  cover property (@(posedge clk) rst_n && step_taken && (step == seq_t'(ReplayDepth)));
  stale_ack :
  cover property (@(posedge clk) rst_n && control_valid && (step > unacked));
  nak_refused :
  cover property (@(posedge clk) rst_n && nak_stage_valid && !nak_in_window);
  selective_nak_queued :
  cover property (@(posedge clk) rst_n && nak_queue);
  resend_of_full_window :
  cover property (@(posedge clk) rst_n && resend_start && (unacked == seq_t'(ReplayDepth)));

endmodule
