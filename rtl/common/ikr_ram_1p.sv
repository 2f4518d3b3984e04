// Single-port RAM, one access a cycle, read data one cycle after the address.
// Arrays over 4,096 bits map to the PDK's SRAM macros in a layout build.
module ikr_ram_1p #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 64,
    parameter int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 enable,
    input  logic                 write_enable,
    input  logic [AddrWidth-1:0] address,
    input  logic [    Width-1:0] write_data,
    output logic [    Width-1:0] read_data
);

  logic [Width-1:0] storage[Depth];

  always_ff @(posedge clk) begin
    if (enable && write_enable) begin
      storage[address] <= write_data;
    end else if (enable) begin
      read_data <= storage[address];
    end
  end

`ifndef SYNTHESIS
  address_in_range :
  assert property (@(posedge clk) enable |-> address < AddrWidth'(Depth));
  control_known :
  assert property (@(posedge clk) !$isunknown(enable));
`endif

endmodule
