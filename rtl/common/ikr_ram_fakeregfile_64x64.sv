// Simulation model of the PDK's 64-word by 64-bit register-file macro
// The module keeps the macro's own name and pins, so that synthesis binds it to the Liberty cell.
module fakeregfile_64x64 #(
    localparam int unsigned Width = 64,
    localparam int unsigned Depth = 64,
    localparam int unsigned AddrWidth = 6
) (
    input  logic                 rclk,
    input  logic                 wclk,
    input  logic                 ren_in,
    input  logic                 wen_in,
    input  logic [AddrWidth-1:0] raddr_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic [    Width-1:0] wdata_in,
    input  logic [    Width-1:0] wmask_in,
    output logic [    Width-1:0] rdata_out
);

  logic [Width-1:0] storage[Depth];

  // Masked write
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      storage[waddr_in] <= (storage[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read data holds between reads, and a read beside a write to the same word gives the old word
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= storage[raddr_in];
    end
  end

`ifndef SYNTHESIS
  enables_known :
  assert property (@(posedge wclk) !$isunknown(wen_in) && !$isunknown(ren_in));
  write_address_known :
  assert property (@(posedge wclk) wen_in |-> !$isunknown(waddr_in));
  read_address_known :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in));
`endif

endmodule
