// Width decision over two frozen masks and caps, bound into every lane test
module ikr_lane_width_checker
  import ikr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic check,

    input ikr_lane_mask_t   own_mask,
    input ikr_width_e       own_cap,
    input ikr_lane_mask_t   partner_mask,
    input ikr_width_e       partner_cap,
    input ikr_lane_choice_t choice
);

  typedef logic [3:0] lanes_t;

  function automatic lanes_t lanes_of(ikr_width_e width);
    case (width)
      WidthX8: return 4'd8;
      WidthX4: return 4'd4;
      WidthX2: return 4'd2;
      default: return 4'd0;
    endcase
  endfunction

  // Lanes w * g to w * g + w - 1
  function automatic ikr_lane_mask_t lanes_in_group(lanes_t lanes, logic [2:0] group);
    ikr_lane_mask_t mask = '0;
    for (int lane = 0; lane < LaneCount; lane++) begin
      for (int first = 0; first < LaneCount; first++) begin
        if ((first == int'(lanes) * int'(group)) && (lane >= first)
            && (lane < first + int'(lanes))) begin
          mask[lane] = 1'b1;
        end
      end
    end
    return mask;
  endfunction

  function automatic logic group_usable(ikr_lane_mask_t usable, lanes_t lanes, logic [2:0] group);
    ikr_lane_mask_t mask = lanes_in_group(lanes, group);
    return (mask != '0) && ((usable & mask) == mask);
  endfunction

  // Any usable group at this lane count
  function automatic logic width_usable(ikr_lane_mask_t usable, lanes_t lanes);
    logic found = 1'b0;
    for (int group = 0; group < LaneCount / 2; group++) begin
      if (group * int'(lanes) < LaneCount) begin
        found |= group_usable(usable, lanes, 3'(group));
      end
    end
    return found;
  endfunction

  ikr_lane_mask_t usable;
  lanes_t own_cap_lanes;
  lanes_t partner_cap_lanes;
  lanes_t cap_lanes;
  lanes_t chosen_lanes;
  ikr_lane_mask_t chosen_mask;
  logic chosen_in_range;
  logic wider_usable;
  logic lower_usable;
  logic any_usable;

  assign usable = own_mask & partner_mask;
  assign own_cap_lanes = lanes_of(own_cap);
  assign partner_cap_lanes = lanes_of(partner_cap);
  assign cap_lanes = (own_cap_lanes < partner_cap_lanes) ? own_cap_lanes : partner_cap_lanes;
  assign chosen_lanes = lanes_of(choice.width);
  assign chosen_in_range = (chosen_lanes != 0)
      && (int'(chosen_lanes) * int'(choice.group) < LaneCount);
  assign chosen_mask = lanes_in_group(chosen_lanes, 3'(choice.group));

  always_comb begin
    wider_usable = 1'b0;
    lower_usable = 1'b0;
    any_usable   = 1'b0;
    for (int lanes = 2; lanes <= LaneCount; lanes *= 2) begin
      if (lanes_t'(lanes) <= cap_lanes) begin
        any_usable |= width_usable(usable, lanes_t'(lanes));
        if (lanes_t'(lanes) > chosen_lanes) begin
          wider_usable |= width_usable(usable, lanes_t'(lanes));
        end
      end
    end
    if (chosen_in_range) begin
      for (int group = 0; group < LaneCount / 2; group++) begin
        if (group < int'(choice.group)) begin
          lower_usable |= group_usable(usable, chosen_lanes, 3'(group));
        end
      end
    end
  end

  // Properties
  decision_lanes_usable :
  assert property (@(posedge clk) !rst_n || !check || (choice.width == WidthNone)
      || (chosen_in_range && ((usable & chosen_mask) == chosen_mask)));

  decision_within_caps :
  assert property (@(posedge clk) !rst_n || !check || (chosen_lanes <= cap_lanes));

  decision_widest :
  assert property (@(posedge clk) !rst_n || !check || !wider_usable);

  decision_lowest_group :
  assert property (@(posedge clk) !rst_n || !check || !lower_usable);

  decision_none_only_without_group :
  assert property (@(posedge clk) !rst_n || !check || ((choice.width == WidthNone) == !any_usable));

  group_mask_matches :
  assert property (@(posedge clk) !rst_n || !check || !chosen_in_range || (ikr_group_mask(
      choice
  ) == chosen_mask));

  decision_x8 :
  cover property (@(posedge clk) rst_n && check && (choice.width == WidthX8));
  decision_x4_group_1 :
  cover property (@(posedge clk) rst_n && check && (choice.width == WidthX4) && (choice.group == 2'd1));
  decision_x2_group_3 :
  cover property (@(posedge clk) rst_n && check && (choice.width == WidthX2) && (choice.group == 2'd3));
  decision_none :
  cover property (@(posedge clk) rst_n && check && (choice.width == WidthNone));

endmodule
