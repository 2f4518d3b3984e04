// Single-port RAM, one access a cycle, read data one cycle after the address.
// Arrays over 4,096 bits map to the PDK's SRAM macros in a layout build (IKR_RAM_MACROS).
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

`ifdef IKR_RAM_MACROS
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseMacros = (Width * Depth) > FlopMaxBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : g_macros
`ifdef IKR_RAM_MACROS
    // Tile shape
    localparam int unsigned TileDepth = (Depth > 64) ? 256 : 64;
    localparam int unsigned TileWidth = 256;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned FullAddrWidth = TileAddrWidth + RowWidth;
    localparam int unsigned PaddedWidth = Columns * TileWidth;

    logic [FullAddrWidth-1:0] address_full;
    logic [PaddedWidth-1:0] write_data_padded;
    logic [Rows-1:0] row_enable;
    logic [PaddedWidth-1:0] row_read_data[Rows];
    logic [RowWidth-1:0] read_row;

    assign address_full = FullAddrWidth'(address);
    assign write_data_padded = PaddedWidth'(write_data);

    // Row enables
    for (genvar row = 0; row < Rows; row++) begin : g_enable
      assign row_enable[row] = enable
          && (address_full[FullAddrWidth-1:TileAddrWidth] == RowWidth'(row));
    end

    // Tiles
    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (TileDepth == 256) begin : g_256x256
          fakeram7_256x256 u_tile (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (write_enable),
              .addr_in(address_full[TileAddrWidth-1:0]),
              .wd_in  (write_data_padded[column*TileWidth+:TileWidth]),
              .rd_out (row_read_data[row][column*TileWidth+:TileWidth])
          );
        end else begin : g_64x256
          fakeram7_64x256 u_tile (
              .clk    (clk),
              .ce_in  (row_enable[row]),
              .we_in  (write_enable),
              .addr_in(address_full[TileAddrWidth-1:0]),
              .wd_in  (write_data_padded[column*TileWidth+:TileWidth]),
              .rd_out (row_read_data[row][column*TileWidth+:TileWidth])
          );
        end
      end
    end

    // Output row select
    // The row register follows reads only, so read data holds across writes and idle cycles
    // as the behavioural array does.
    if (Rows > 1) begin : g_select
      always_ff @(posedge clk) begin
        if (enable && !write_enable) begin
          read_row <= address_full[FullAddrWidth-1:TileAddrWidth];
        end
      end
    end else begin : g_single
      assign read_row = '0;
    end

    assign read_data = Width'(row_read_data[read_row]);
`endif
  end else begin : g_flops
    logic [Width-1:0] storage[Depth];

    always_ff @(posedge clk) begin
      if (enable && write_enable) begin
        storage[address] <= write_data;
      end else if (enable) begin
        read_data <= storage[address];
      end
    end
  end

`ifndef SYNTHESIS
  address_in_range :
  assert property (@(posedge clk) enable |-> int'(address) < Depth);
  control_known :
  assert property (@(posedge clk) !$isunknown(enable));
`endif

endmodule
