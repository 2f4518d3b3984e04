// Resend after an ack timer expiry, bound into every ikr_replay_transmit
module ikr_replay_timer_checker
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg,
    parameter int unsigned SequenceWidth = SeqWidth
) (
    input logic clk,
    input logic rst_n,
    input logic resend_ready,

    input logic [SequenceWidth-1:0] oldest,
    input logic [SequenceWidth-1:0] next,
    input logic restart,
    input logic ack_timer_expired,
    input logic flit_active,
    input logic resend_start,
    input logic [SequenceWidth-1:0] candidate
);

  // Requested slots go ahead of the resend pointer, so A waits for the resend in progress and at
  // most one requested resend of every later sequence, four beats each, then the pick stage
  localparam int unsigned BeatsPerFlit = 4;
  localparam int unsigned TimerBound = BeatsPerFlit * Cfg.replay_depth + 2;
  localparam int unsigned WaitWidth = $clog2(TimerBound + 2);

  typedef logic [SequenceWidth-1:0] seq_t;
  typedef logic [WaitWidth-1:0] wait_t;

  seq_t unacked;
  logic wire_free;

  assign unacked   = next - oldest;
  assign wire_free = resend_ready || !flit_active;

  // Free cycles from the expiry until A starts to go out again, ended by a later go-back
  logic  timer_waiting;
  seq_t  timer_sequence;
  wait_t timer_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_waiting <= 1'b0;
      timer_sequence <= '0;
      timer_wait <= '0;
    end else if (ack_timer_expired && !(resend_start && (candidate == oldest))) begin
      timer_waiting <= 1'b1;
      timer_sequence <= oldest;
      timer_wait <= '0;
    end else if (!timer_waiting || (resend_start && (candidate == timer_sequence))
        || (seq_t'(timer_sequence - oldest) >= unacked) || restart) begin
      timer_waiting <= 1'b0;
      timer_wait <= '0;
    end else if (wire_free && (timer_wait != '1)) begin
      timer_wait <= timer_wait + 1'b1;
    end
  end

  // Properties
  timer_resend_in_bound :
  assert property (@(posedge clk) !rst_n || (timer_wait <= wait_t'(TimerBound)));

  timer_resend_started :
  cover property (@(posedge clk) rst_n && timer_waiting && resend_start
      && (candidate == timer_sequence));

endmodule
