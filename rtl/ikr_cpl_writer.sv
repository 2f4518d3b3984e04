// Write side of the completion buffer. Descriptors from the tag state pipeline arrive in order;
// each one either ends a request or names a completion whose payload beats are shifted to the
// completion's address offset and written as two chunks a cycle, one in each bank.
module ikr_cpl_writer
  import ikr_pkg::*;
  import ikr_tag_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic            descriptor_valid,
    output logic            descriptor_ready,
    input  cpl_descriptor_t descriptor,

    input  logic           cpl_beat_valid,
    output logic           cpl_beat_ready,
    input  ikr_wide_beat_t cpl_beat,

    output logic [1:0]                 bank_write_enable,
    output logic [1:0][ChunkWidth-2:0] bank_write_address,
    output logic [1:0][ BeatWidth-1:0] bank_write_data,

    output logic                         finish_valid,
    output logic         [SlotWidth-1:0] finish_slot,
    output done_record_t                 finish_record,

    output logic busy
);

  localparam int unsigned WideDwords = WideBytes / 4;
  localparam int unsigned DoubleWidth = 3;

  logic [    DoubleWidth-1:0] double_index;
  logic                       flushing;
  logic [      WideWidth-1:0] carry;
  logic [ChunkCountWidth-1:0] touched;
  logic [      LengthWidth:0] span;
  logic                       flush_needed;
  logic                       beat_taken;
  logic                       write_step;
  logic                       done_step;
  logic [      WideWidth-1:0] incoming;
  logic [    2*WideWidth-1:0] joined;
  logic [      WideWidth-1:0] aligned;
  logic [     ChunkWidth-1:0] low_chunk;
  logic [     ChunkWidth-1:0] high_chunk;
  logic [  ChunkCountWidth:0] low_index;

  // Beats in and double chunks out
  assign span = (LengthWidth + 1)'(descriptor.offset) + (LengthWidth + 1)'(descriptor.length);
  assign touched = chunks_needed(descriptor.offset, descriptor.length);
  assign flush_needed = ((span + (LengthWidth + 1)'(WideDwords - 1)) >> 5)
      > (((LengthWidth + 1)'(descriptor.length) + (LengthWidth + 1)'(WideDwords - 1)) >> 5);

  assign cpl_beat_ready = descriptor_valid && descriptor.payload && !flushing;
  assign beat_taken = cpl_beat_valid && cpl_beat_ready;
  assign write_step = descriptor.write && (beat_taken || flushing);
  assign done_step = descriptor_valid && (!descriptor.payload || flushing
      || (beat_taken && cpl_beat.last && !(descriptor.write && flush_needed)));
  assign descriptor_ready = done_step;

  // Shift to the address offset, carrying the top of the previous beat
  assign incoming = flushing ? '0 : cpl_beat.data;
  assign joined = {incoming, carry};
  assign aligned = joined[32*(WideDwords-32'(descriptor.offset))+:WideWidth];

  assign low_chunk = descriptor.chunk + ChunkWidth'({double_index, 1'b0});
  assign high_chunk = low_chunk + 1'b1;
  assign low_index = (ChunkCountWidth + 1)'({double_index, 1'b0});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      double_index <= '0;
      flushing <= 1'b0;
      bank_write_enable <= '0;
      finish_valid <= 1'b0;
    end else begin
      if (done_step) begin
        double_index <= '0;
        flushing <= 1'b0;
      end else if (beat_taken) begin
        double_index <= double_index + 1'b1;
        flushing <= cpl_beat.last;
      end

      bank_write_enable <= '0;
      if (write_step) begin
        bank_write_enable[low_chunk[0]]  <= (low_index < (ChunkCountWidth + 1)'(touched));
        bank_write_enable[high_chunk[0]] <= (low_index + 1'b1 < (ChunkCountWidth + 1)'(touched));
      end
      finish_valid <= done_step && descriptor.finish;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_taken) begin
      carry <= cpl_beat.data;
    end
    if (write_step) begin
      bank_write_address[low_chunk[0]] <= low_chunk[ChunkWidth-1:1];
      bank_write_address[high_chunk[0]] <= high_chunk[ChunkWidth-1:1];
      bank_write_data[low_chunk[0]] <= aligned[BeatWidth-1:0];
      bank_write_data[high_chunk[0]] <= aligned[WideWidth-1:BeatWidth];
    end
    if (done_step) begin
      finish_slot   <= descriptor.slot;
      finish_record <= descriptor.record;
    end
  end

  assign busy = descriptor_valid || (bank_write_enable != '0) || finish_valid;

`ifndef SYNTHESIS
  beats_only_with_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_taken |-> descriptor_valid && descriptor.payload);
  writes_stay_in_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_step |-> low_index < (ChunkCountWidth + 1)'(touched));
  beats_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_beat_valid && !cpl_beat_ready |=> cpl_beat_valid && $stable(
      cpl_beat
  ));
`endif

endmodule
