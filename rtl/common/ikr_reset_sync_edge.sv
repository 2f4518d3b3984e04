// Reset synchronizer whose output asserts and releases on clock edges only
module ikr_reset_sync_edge #(
    parameter int unsigned Stages = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_out
);

  logic [Stages-1:0] chain;

  // The chain has no reset of its own. An asynchronous clear would let the output fall between
  // edges, and the flops it resets synchronously would see it inside their setup window. The
  // clock runs during reset, so the chain fills with zeros after Stages edges.
  always_ff @(posedge clk) begin
    chain <= {chain[Stages-2:0], rst_n};
  end

  assign rst_n_out = chain[Stages-1];

`ifndef SYNTHESIS
  initial assert (Stages >= 2);

  // Output follows the input Stages edges later
  a_follows_input :
  assert property (@(posedge clk) ##Stages 1 |-> rst_n_out == $past(rst_n, Stages));
`endif

endmodule
