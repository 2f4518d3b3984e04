// FIFO in a 1R1W RAM with a two-entry registered head.
// An item pushed into an empty FIFO bypasses the RAM and is visible in the next cycle. Otherwise
// the RAM is read ahead into the head registers, so one item can be popped every cycle.
module ikr_order_ram_fifo #(
    parameter type         item_t = logic,
    parameter int unsigned Depth  = 32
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

  localparam int unsigned ItemWidth = $bits(item_t);
  localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned HeadDepth = 2;

  logic [PointerWidth-1:0] write_pointer;
  logic [PointerWidth-1:0] read_pointer;
  logic [CountWidth-1:0] ram_count;
  logic read_in_flight;
  logic [1:0] head_count;
  item_t head_item[HeadDepth];
  logic [ItemWidth-1:0] ram_read_data;

  logic push;
  logic pop;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic head_fill;
  item_t head_fill_item;
  logic [1:0] head_after_pop;

  function automatic logic [PointerWidth-1:0] advance(logic [PointerWidth-1:0] pointer);
    if (pointer == PointerWidth'(Depth - 1)) begin
      return '0;
    end
    return pointer + 1'b1;
  endfunction

  // Handshakes
  assign push_ready = (count != CountWidth'(Depth));
  assign pop_valid = (head_count != '0);
  assign pop_item = head_item[0];
  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;
  assign head_after_pop = head_count - 2'(pop);

  // Bypass or RAM
  assign bypass = push && (ram_count == '0) && !read_in_flight && (head_after_pop < 2'(HeadDepth));
  assign ram_write = push && !bypass;
  assign ram_read = (ram_count != '0) && ((head_after_pop + 2'(read_in_flight)) < 2'(HeadDepth));

  assign head_fill = read_in_flight || bypass;
  assign head_fill_item = read_in_flight ? item_t'(ram_read_data) : push_item;

  ikr_ram_1r1w #(
      .Width(ItemWidth),
      .Depth(Depth)
  ) u_ram (
      .clk          (clk),
      .write_enable (ram_write),
      .write_address(write_pointer),
      .write_data   (ItemWidth'(push_item)),
      .read_enable  (ram_read),
      .read_address (read_pointer),
      .read_data    (ram_read_data)
  );

  // Pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer  <= '0;
      read_pointer   <= '0;
      ram_count      <= '0;
      read_in_flight <= 1'b0;
      head_count     <= '0;
      count          <= '0;
    end else if (flush) begin
      write_pointer  <= '0;
      read_pointer   <= '0;
      ram_count      <= '0;
      read_in_flight <= 1'b0;
      head_count     <= '0;
      count          <= '0;
    end else begin
      if (ram_write) begin
        write_pointer <= advance(write_pointer);
      end
      if (ram_read) begin
        read_pointer <= advance(read_pointer);
      end
      ram_count      <= ram_count + CountWidth'(ram_write) - CountWidth'(ram_read);
      read_in_flight <= ram_read;
      head_count     <= head_after_pop + 2'(head_fill);
      count          <= count + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // Head registers
  always_ff @(posedge clk) begin
    if (pop) begin
      head_item[0] <= head_item[1];
    end
    if (head_fill) begin
      if (head_after_pop == '0) begin
        head_item[0] <= head_fill_item;
      end else begin
        head_item[1] <= head_fill_item;
      end
    end
  end

`ifndef SYNTHESIS
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid && !push_ready |-> !push);
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(Depth));
  count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      count == ram_count + CountWidth'(read_in_flight) + CountWidth'(head_count));
  head_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) head_count <= 2'(HeadDepth));
  fill_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_in_flight && bypass));
  pop_holds_item :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      pop_valid && !pop_ready |=> pop_valid && $stable(
      pop_item
  ));
`endif

endmodule
