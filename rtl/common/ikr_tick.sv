// Periodic one-cycle tick
module ikr_tick #(
    parameter int unsigned Period = 400
) (
    input  logic clk,
    input  logic rst_n,
    output logic tick
);

  localparam int unsigned CountWidth = $clog2(Period);

  logic [CountWidth-1:0] count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      tick  <= 1'b0;
    end else begin
      tick <= (count == CountWidth'(Period - 1));
      if (count == CountWidth'(Period - 1)) begin
        count <= '0;
      end else begin
        count <= count + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  initial assert (Period >= 2);
`endif

endmodule
