// Clock gate: the enable is latched while the clock is low, so the gated clock cannot glitch
module ikr_clock_gate (
    input  logic clk,
    input  logic enable,
    output logic clk_gated
);

  logic enable_latched;

  always_latch begin
    if (!clk) begin
      enable_latched = enable;
    end
  end

  assign clk_gated = clk & enable_latched;

endmodule
