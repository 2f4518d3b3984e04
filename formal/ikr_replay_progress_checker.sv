// Resend and ack timer bounds, bound into every ikr_replay_transmit
module ikr_replay_progress_checker
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg,
    parameter int unsigned SequenceWidth = SeqWidth
) (
    input logic clk,
    input logic rst_n,
    input logic [15:0] ack_timeout,
    input logic link_up,
    input logic recovery_exit,
    input logic resend_ready,

    input logic [SequenceWidth-1:0] oldest,
    input logic [SequenceWidth-1:0] next,
    input logic ack_take,
    input logic nak_queue,
    input logic [SequenceWidth-1:0] nak_sequence,
    input logic restart,
    input logic ack_timer_expired,
    input logic flit_active,
    input logic resend_start,
    input logic [SequenceWidth-1:0] candidate
);

  localparam int unsigned ReplayDepth = Cfg.replay_depth;
  localparam int unsigned SlotWidth = $clog2(ReplayDepth);
  localparam int unsigned BeatsPerFlit = 4;

  // A queued NAK waits for at most the resend in progress and one resend of every older
  // sequence, four beats each, plus the request and pick stages
  localparam int unsigned NakBound = BeatsPerFlit * (ReplayDepth + 1) + 2;
  localparam int unsigned WaitWidth = $clog2(NakBound + 2);

  typedef logic [SequenceWidth-1:0] seq_t;
  typedef logic [WaitWidth-1:0] wait_t;

  seq_t unacked;
  logic wire_free;

  assign unacked   = next - oldest;

  // The packer takes resend beats, or nothing is being resent
  assign wire_free = resend_ready || !flit_active;

  // Each queued NAK counts the free cycles until its sequence starts to go out again. A go-back
  // restart hands every flit from its start to the resend pointer, so it ends the count.
  logic  [ReplayDepth-1:0] nak_waiting;
  seq_t  [ReplayDepth-1:0] nak_waiting_sequence;
  wait_t [ReplayDepth-1:0] nak_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nak_waiting <= '0;
      nak_waiting_sequence <= '0;
      nak_wait <= '0;
    end else begin
      for (int unsigned slot = 0; slot < ReplayDepth; slot++) begin
        logic live;
        logic served;
        live   = (seq_t'(nak_waiting_sequence[slot] - oldest) < unacked);
        served = resend_start && (candidate == nak_waiting_sequence[slot]);
        if (restart) begin
          nak_waiting[slot] <= 1'b0;
          nak_wait[slot] <= '0;
        end else if (nak_queue && (nak_sequence[SlotWidth-1:0] == SlotWidth'(slot))) begin
          nak_waiting[slot] <= 1'b1;
          nak_waiting_sequence[slot] <= nak_sequence;
          nak_wait[slot] <= '0;
        end else if (!nak_waiting[slot] || served || !live) begin
          nak_waiting[slot] <= 1'b0;
          nak_wait[slot] <= '0;
        end else if (wire_free && (nak_wait[slot] != '1)) begin
          nak_wait[slot] <= nak_wait[slot] + 1'b1;
        end
      end
    end
  end

  // Cycles with flits unacked and no ack, while the link is up, counted from the last change
  // of the timeout register
  logic [16:0] ack_silence;
  logic [15:0] last_ack_timeout;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_ack_timeout <= '0;
    end else begin
      last_ack_timeout <= ack_timeout;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_silence <= '0;
    end else if (ack_take || (unacked == '0) || ack_timer_expired || recovery_exit
        || (ack_timeout == '0) || (ack_timeout != last_ack_timeout)) begin
      ack_silence <= '0;
    end else if (link_up && (ack_silence != '1)) begin
      ack_silence <= ack_silence + 1'b1;
    end
  end

  logic nak_late;

  always_comb begin
    nak_late = 1'b0;
    for (int unsigned slot = 0; slot < ReplayDepth; slot++) begin
      nak_late = nak_late || (nak_wait[slot] > wait_t'(NakBound));
    end
  end

  // Properties
  nak_resent_in_bound :
  assert property (@(posedge clk) !rst_n || !nak_late);
  timer_fires_in_period :
  assert property (@(posedge clk) !rst_n || (ack_timeout == '0)
      || (ack_timeout != last_ack_timeout) || (ack_silence <= {1'b0, ack_timeout}));

  nak_wait_long :
  cover property (@(posedge clk) rst_n && (nak_wait[0] >= wait_t'(BeatsPerFlit * 2)));

endmodule
