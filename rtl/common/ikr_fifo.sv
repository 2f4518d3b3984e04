// Flop FIFO whose head item is a register, so that pop_item leaves straight from a flop.
// A push into an empty FIFO, or into one whose head leaves while nothing waits behind it, goes
// directly into the head register; every other push goes into the storage behind it. A pushed
// item is visible one cycle after its push in both cases.
module ikr_fifo #(
    parameter type         item_t = logic,
    parameter int unsigned Depth  = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic  push_valid,
    output logic  push_ready,
    input  item_t push_item,

    output logic  pop_valid,
    input  logic  pop_ready,
    output item_t pop_item,

    output logic [$clog2(Depth+1)-1:0] count
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned StorageDepth = (Depth > 1) ? Depth - 1 : 1;
  localparam int unsigned PointerWidth = (StorageDepth > 1) ? $clog2(StorageDepth) : 1;

  localparam int unsigned ItemBits = $bits(item_t);
  localparam int unsigned FlopMaxBits = 4096;

  // A larger queue is a buffer and belongs in a RAM FIFO behind the RAM wrapper
  if (ItemBits * Depth > FlopMaxBits) begin : g_too_large
    $error(
        "ikr_fifo: %0d items of %0d bits exceed %0d bits of flops", Depth, ItemBits, FlopMaxBits
    );
  end

  // Packed, so that synthesis keeps it as registers
  item_t [StorageDepth-1:0] storage;
  item_t head;
  logic head_valid;
  logic [PointerWidth-1:0] write_pointer;
  logic [PointerWidth-1:0] read_pointer;
  logic push;
  logic pop;
  logic head_free;
  logic refill;
  logic bypass;
  logic store;

  assign push_ready = (count != CountWidth'(Depth));
  assign pop_valid = head_valid;
  assign pop_item = head;
  assign push = push_valid && push_ready;
  assign pop = head_valid && pop_ready;

  // Head routing
  assign head_free = !head_valid || pop;
  // Items wait in storage exactly when the count exceeds the head's one
  assign refill = head_free && (count > CountWidth'(1));
  assign bypass = head_free && (count <= CountWidth'(1)) && push;
  assign store = push && !bypass;

  function automatic logic [PointerWidth-1:0] advance(logic [PointerWidth-1:0] pointer);
    if (pointer == PointerWidth'(StorageDepth - 1)) begin
      return '0;
    end
    return pointer + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid    <= 1'b0;
      write_pointer <= '0;
      read_pointer  <= '0;
      count         <= '0;
    end else if (flush) begin
      head_valid    <= 1'b0;
      write_pointer <= '0;
      read_pointer  <= '0;
      count         <= '0;
    end else begin
      if (refill || bypass) begin
        head_valid <= 1'b1;
      end else if (pop) begin
        head_valid <= 1'b0;
      end

      if (store) begin
        write_pointer <= advance(write_pointer);
      end
      if (refill) begin
        read_pointer <= advance(read_pointer);
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  // The storage read is a select over the stored items only. A pointer value that reset never
  // reaches then still reads an item, and the equivalence checker has no unknown to match.
  item_t stored_item;

  always_comb begin
    stored_item = storage[0];
    for (int unsigned index = 1; index < StorageDepth; index++) begin
      if (read_pointer == PointerWidth'(index)) begin
        stored_item = storage[index];
      end
    end
  end

  // Data registers need no reset
  always_ff @(posedge clk) begin
    if (refill) begin
      head <= stored_item;
    end else if (bypass) begin
      head <= push_item;
    end
    if (store) begin
      storage[write_pointer] <= push_item;
    end
  end

`ifndef SYNTHESIS
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid && !push_ready |-> !push);
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= Depth);
  head_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid == (count != '0));
  pointers_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(read_pointer) < StorageDepth && 32'(write_pointer) < StorageDepth);
  storage_pointers_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      count <= CountWidth'(1) |-> write_pointer == read_pointer);
  pop_holds_item :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      pop_valid && !pop_ready |=> pop_valid && $stable(
      pop_item
  ));
`endif

endmodule
