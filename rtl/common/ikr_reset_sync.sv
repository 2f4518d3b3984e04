// Reset synchronizer: asynchronous assertion, release after two clock edges
module ikr_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk,
    input  logic rst_n,
    input  logic hold,      // synchronous request, asserts the output reset
    output logic rst_n_out
);

  logic [Stages-1:0] chain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain <= '0;
    end else if (hold) begin
      chain <= '0;
    end else begin
      chain <= {chain[Stages-2:0], 1'b1};
    end
  end

  assign rst_n_out = chain[Stages-1];

`ifndef SYNTHESIS
  initial assert (Stages >= 2);
`endif

endmodule
