// Simple dual-port RAM, one read and one write port, read data one cycle after the address.
// Arrays over 4,096 bits map to the PDK's register-file macros in a layout build; the
// behavioural array below serves simulation and small arrays.
module ikr_ram_1r1w #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 64,
    parameter int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 write_enable,
    input  logic [AddrWidth-1:0] write_address,
    input  logic [    Width-1:0] write_data,
    input  logic                 read_enable,
    input  logic [AddrWidth-1:0] read_address,
    output logic [    Width-1:0] read_data
);

  logic [Width-1:0] storage[Depth];

  always_ff @(posedge clk) begin
    if (write_enable) begin
      storage[write_address] <= write_data;
    end
  end

  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_data <= storage[read_address];
    end
  end

`ifndef SYNTHESIS
  write_in_range :
  assert property (@(posedge clk) write_enable |-> int'(write_address) < Depth);
  read_in_range :
  assert property (@(posedge clk) read_enable |-> int'(read_address) < Depth);
  write_known :
  assert property (@(posedge clk) !$isunknown(write_enable) && !$isunknown(read_enable));
`endif

endmodule
