// Flop FIFO with registered full and empty flags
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

  localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  item_t storage[Depth];
  logic [PointerWidth-1:0] write_pointer;
  logic [PointerWidth-1:0] read_pointer;
  logic push;
  logic pop;

  assign push_ready = (count != CountWidth'(Depth));
  assign pop_valid = (count != '0);
  assign pop_item = storage[read_pointer];
  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;

  function automatic logic [PointerWidth-1:0] advance(logic [PointerWidth-1:0] pointer);
    if (pointer == PointerWidth'(Depth - 1)) begin
      return '0;
    end
    return pointer + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      count         <= '0;
    end else if (flush) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      count         <= '0;
    end else begin
      if (push) begin
        write_pointer <= advance(write_pointer);
      end
      if (pop) begin
        read_pointer <= advance(read_pointer);
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  // Data array needs no reset
  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_pointer] <= push_item;
    end
  end

`ifndef SYNTHESIS
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid && !push_ready |-> !push);
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(Depth));
  pop_holds_item :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      pop_valid && !pop_ready |=> pop_valid && $stable(
      pop_item
  ));
`endif

endmodule
