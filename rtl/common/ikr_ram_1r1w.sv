// Simple dual-port RAM, one read and one write port, read data one cycle after the address.
// Arrays over 4,096 bits map to the PDK's register-file macros in a layout build (IKR_RAM_MACROS);
// the behavioural array serves simulation and small arrays.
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

`ifdef IKR_RAM_MACROS
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseMacros = (Width * Depth) > FlopMaxBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : g_macros
`ifdef IKR_RAM_MACROS
    // Tile shape
    // Deeper arrays take rows of 64-word tiles, because the 128-word macro carries its M4 supply
    // straps onto the tracks of its pins, and the router cannot reach those pins.
    localparam int unsigned TileDepth = (Depth > 32) ? 64 : 32;
    localparam int unsigned TileWidth = (TileDepth == 32) ? 46 : 64;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned FullAddrWidth = TileAddrWidth + RowWidth;
    localparam int unsigned PaddedWidth = Columns * TileWidth;

    logic [FullAddrWidth-1:0] write_address_full;
    logic [FullAddrWidth-1:0] read_address_full;
    logic [PaddedWidth-1:0] write_data_padded;
    logic [Rows-1:0] row_write;
    logic [Rows-1:0] row_read;
    logic [PaddedWidth-1:0] row_read_data[Rows];
    logic [RowWidth-1:0] read_row;

    assign write_address_full = FullAddrWidth'(write_address);
    assign read_address_full  = FullAddrWidth'(read_address);
    assign write_data_padded  = PaddedWidth'(write_data);

    // Row enables
    for (genvar row = 0; row < Rows; row++) begin : g_enable
      assign row_write[row] = write_enable
          && (write_address_full[FullAddrWidth-1:TileAddrWidth] == RowWidth'(row));
      assign row_read[row] = read_enable
          && (read_address_full[FullAddrWidth-1:TileAddrWidth] == RowWidth'(row));
    end

    // Tiles
    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (TileDepth == 64) begin : g_64x64
          fakeregfile_64x64 u_tile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read[row]),
              .wen_in   (row_write[row]),
              .raddr_in (read_address_full[TileAddrWidth-1:0]),
              .waddr_in (write_address_full[TileAddrWidth-1:0]),
              .wdata_in (write_data_padded[column*TileWidth+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}}),
              .rdata_out(row_read_data[row][column*TileWidth+:TileWidth])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_tile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read[row]),
              .wen_in   (row_write[row]),
              .raddr_in (read_address_full[TileAddrWidth-1:0]),
              .waddr_in (write_address_full[TileAddrWidth-1:0]),
              .wdata_in (write_data_padded[column*TileWidth+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}}),
              .rdata_out(row_read_data[row][column*TileWidth+:TileWidth])
          );
        end
      end
    end

    // Output row select
    // The row register follows the read enable, so read data holds between reads as the
    // behavioural array does.
    if (Rows > 1) begin : g_select
      always_ff @(posedge clk) begin
        if (read_enable) begin
          read_row <= read_address_full[FullAddrWidth-1:TileAddrWidth];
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
      if (write_enable) begin
        storage[write_address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= storage[read_address];
      end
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
