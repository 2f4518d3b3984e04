// Rotating pick among requesters.
// The first eligible requester at or after the pointer wins, counting upward with wrap. On advance
// the pointer moves to the one after the pick, so the winner goes last in the next round. The
// user decides when to advance, for example only on a handshake, or only when two contend.
module ikr_round_robin_pick #(
    parameter int unsigned Count = 3
) (
    input logic clk,
    input logic rst_n,

    input  logic [        Count-1:0] eligible,
    input  logic                     advance,
    output logic                     pick_valid,
    output logic [$clog2(Count)-1:0] pick
);

  localparam int unsigned IndexWidth = $clog2(Count);

  logic [IndexWidth-1:0] pointer;

  // A pointer value that reset never reaches still wraps here, so the pick stays defined
  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int offset = Count - 1; offset >= 0; offset--) begin
      logic [IndexWidth:0] index;
      index = (IndexWidth + 1)'(pointer) + (IndexWidth + 1)'(offset);
      if (index >= (IndexWidth + 1)'(Count)) begin
        index = index - (IndexWidth + 1)'(Count);
      end
      if (eligible[IndexWidth'(index)]) begin
        pick_valid = 1'b1;
        pick = IndexWidth'(index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (advance) begin
      pointer <= (pick == IndexWidth'(Count - 1)) ? '0 : pick + 1'b1;
    end
  end

`ifndef SYNTHESIS
  initial assert (Count >= 2);

  pointer_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pointer) < Count);
  advance_on_pick :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> pick_valid);
  pick_is_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> eligible[pick]);
  pointer_first :
  assert property (@(posedge clk) disable iff (!rst_n) eligible[pointer] |-> pick == pointer);

  // A requester that stays eligible sees every other one picked at most once before its own turn
  logic [Count-1:0][Count-1:0][1:0] passed_by;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_by <= '0;
    end else begin
      for (int waiting = 0; waiting < Count; waiting++) begin
        for (int other = 0; other < Count; other++) begin
          if (!eligible[waiting] || (advance && pick == IndexWidth'(waiting))) begin
            passed_by[waiting][other] <= '0;
          end else if (advance && pick == IndexWidth'(other) && passed_by[waiting][other] != '1) begin
            passed_by[waiting][other] <= passed_by[waiting][other] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar waiting = 0; waiting < Count; waiting++) begin : g_turns
    for (genvar other = 0; other < Count; other++) begin : g_other
      one_turn_each :
      assert property (@(posedge clk) disable iff (!rst_n) passed_by[waiting][other] <= 2'd1);
    end
  end
`endif

endmodule
