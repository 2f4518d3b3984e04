// Reference queue of the merge proof, head at index 0
module ikr_dma_merge_queue #(
    parameter type         item_t = logic,
    parameter int unsigned Depth  = 2
) (
    input logic clk,
    input logic rst_n,

    input logic  push,
    input item_t push_item,
    input logic  pop,

    output logic [$clog2(Depth+1)-1:0] count,
    output item_t [Depth-1:0] items
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic [CountWidth-1:0] kept;
  item_t [Depth-1:0] next_items;

  assign kept = pop ? count - 1'b1 : count;

  always_comb begin
    next_items = items;
    if (pop) begin
      for (int unsigned index = 0; index + 1 < Depth; index++) begin
        next_items[index] = items[index+1];
      end
    end
    for (int unsigned index = 0; index < Depth; index++) begin
      if (push && (kept == CountWidth'(index))) begin
        next_items[index] = push_item;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= kept + CountWidth'(push);
    end
  end

  always_ff @(posedge clk) begin
    items <= next_items;
  end

endmodule
