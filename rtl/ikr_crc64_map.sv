// CRC-64 register after ByteCount data bytes, as one XOR tree per register bit
module ikr_crc64_map
  import ikr_pkg::*;
  import ikr_flit_pkg::*;
#(
    parameter int unsigned ByteCount = BeatBytes
) (
    input  crc_t                   state,
    input  logic [8*ByteCount-1:0] data,
    output crc_t                   crc
);

  for (genvar row = 0; row < CrcWidth; row++) begin : g_row
    localparam logic [FlitWidth-1:0] DataRow = crc64_data_row(row, ByteCount);
    localparam crc_t StateRow = crc64_state_row(row, ByteCount);

    assign crc[row] = ^(data & DataRow[8*ByteCount-1:0]) ^ ^(state & StateRow);
  end

endmodule
