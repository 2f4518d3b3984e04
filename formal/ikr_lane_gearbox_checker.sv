// Beats through a transmit and a receive gearbox, in order and unchanged
module ikr_lane_gearbox_checker
  import ikr_pkg::*;
  import ikr_lane_pkg::*;
#(
    parameter int unsigned Depth = 5,
    parameter int unsigned DeliveryBound = 8
) (
    input logic clk,
    input logic rst_n,

    input ikr_lane_choice_t choice,
    input logic             lane_test_active,

    input logic [BeatWidth-1:0] tx_beat,
    input logic                 tx_beat_valid,
    input logic                 tx_beat_start,

    input logic [BeatWidth-1:0] rx_beat,
    input logic                 rx_beat_valid,
    input logic                 rx_beat_start
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned AgeWidth = $clog2(DeliveryBound + 2);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [AgeWidth-1:0] age_t;

  // Frames of lane test blocks
  // The receiver passes on the cycles of lane test blocks like flit cycles, and a frame that it
  // starts with a block kind in byte 0 is one of them. The packer never sends such a byte there.
  logic block_frame_q;
  logic block_frame;
  logic flit_beat;

  assign block_frame = rx_beat_start ? lane_kind_known(rx_beat[7:0]) : block_frame_q;
  assign flit_beat   = rx_beat_valid && !block_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_frame_q <= 1'b0;
    end else if (rx_beat_valid) begin
      block_frame_q <= block_frame;
    end
  end

  // Beats sent and not yet returned, oldest first
  logic   [Depth-1:0][BeatWidth-1:0] sent_beat;
  logic   [Depth-1:0]                sent_start;
  age_t   [Depth-1:0]                sent_age;
  count_t                            sent_count;
  logic                              returned;
  logic                              overflow;
  count_t                            push_slot;

  assign returned  = flit_beat && (sent_count != '0);
  assign overflow  = tx_beat_valid && !returned && (sent_count == count_t'(Depth));
  assign push_slot = returned ? count_t'(sent_count - 1'b1) : sent_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_beat  <= '0;
      sent_start <= '0;
      sent_age   <= '0;
      sent_count <= '0;
    end else begin
      for (int slot = 0; slot < Depth; slot++) begin
        if (returned && (slot + 1 < Depth)) begin
          sent_beat[slot]  <= sent_beat[slot+1];
          sent_start[slot] <= sent_start[slot+1];
          sent_age[slot]   <= (sent_age[slot+1] == '1) ? '1 : sent_age[slot+1] + 1'b1;
        end else begin
          sent_age[slot] <= (sent_age[slot] == '1) ? '1 : sent_age[slot] + 1'b1;
        end
      end
      if (tx_beat_valid && !overflow) begin
        sent_beat[push_slot]  <= tx_beat;
        sent_start[push_slot] <= tx_beat_start;
        sent_age[push_slot]   <= '0;
      end
      if (!overflow) begin
        sent_count <= sent_count + count_t'(tx_beat_valid) - count_t'(returned);
      end
    end
  end

  // Properties
  beat_not_added :
  assert property (@(posedge clk) !rst_n || !flit_beat || (sent_count != '0));

  beat_unchanged :
  assert property (@(posedge clk) !rst_n || !returned
      || ((rx_beat == sent_beat[0]) && (rx_beat_start == sent_start[0])));

  beats_in_flight_bounded :
  assert property (@(posedge clk) !rst_n || !overflow);

  beat_delivered_in_bound :
  assert property (@(posedge clk) !rst_n || (sent_count == '0)
      || (sent_age[0] <= age_t'(DeliveryBound)));

  returned_at_x8 :
  cover property (@(posedge clk) rst_n && returned && (choice.width == WidthX8));
  returned_at_x4_group_1 :
  cover property (@(posedge clk) rst_n && returned && (choice.width == WidthX4)
      && (choice.group == 2'd1));
  returned_at_x2_group_3 :
  cover property (@(posedge clk) rst_n && returned && (choice.width == WidthX2)
      && (choice.group == 2'd3));
  returned_in_lane_test :
  cover property (@(posedge clk) rst_n && returned && lane_test_active);

endmodule
