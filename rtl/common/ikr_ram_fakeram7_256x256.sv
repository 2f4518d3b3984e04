// Simulation model of the PDK's 256-word by 256-bit single-port SRAM macro
// The module keeps the macro's own name and pins, so that synthesis binds it to the Liberty cell.
module fakeram7_256x256 #(
    localparam int unsigned Width = 256,
    localparam int unsigned Depth = 256,
    localparam int unsigned AddrWidth = 8
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    Width-1:0] wd_in,
    output logic [    Width-1:0] rd_out
);

  logic [Width-1:0] storage[Depth];

  // Write, or read with the data held until the next read
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      storage[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= storage[addr_in];
    end
  end

`ifndef SYNTHESIS
  enable_known :
  assert property (@(posedge clk) !$isunknown(ce_in));
  access_known :
  assert property (@(posedge clk) ce_in |-> !$isunknown(we_in) && !$isunknown(addr_in));
`endif

endmodule
