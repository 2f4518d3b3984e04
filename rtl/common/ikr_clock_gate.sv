// Clock gate: the enable is latched while the clock is low, so the gated clock cannot glitch
module ikr_clock_gate (
    input  logic clk,
    input  logic enable,
    output logic clk_gated
);

`ifdef IKR_CELL_CLOCK_GATE
  // The layout build places the library's integrated clock gate, so that timing checks the
  // enable against the clock at the cell and clock tree synthesis sees a gate, not a latch.
  ICGx1_ASAP7_75t_R u_cell (
      .CLK (clk),
      .ENA (enable),
      .SE  (1'b0),
      .GCLK(clk_gated)
  );
`else
  logic enable_latched;

  always_latch begin
    if (!clk) begin
      enable_latched = enable;
    end
  end

  assign clk_gated = clk & enable_latched;
`endif

endmodule
