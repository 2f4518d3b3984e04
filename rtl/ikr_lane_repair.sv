// Repair watch in L0 below x8. Our view is the active lanes plus the unused lanes that count
// good on LT0 and are not marked bad; we send it in every LT0 and keep the partner's view and cap
// from the last good LT0 since entering L0. A repair is due once a wider group inside both caps
// has had every lane in both views for REPAIR_TIME without a break.
module ikr_lane_repair
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input ikr_port_control_t control,
    input logic tick_us,
    input logic link_in_l0,
    input ikr_lane_choice_t choice,
    input ikr_lane_mask_t lane_good,
    input ikr_lane_mask_t bad_lanes,
    input ikr_lane_mask_t block_done,
    input ikr_lane_mask_t block_good,
    input ikr_lane_block_t [LaneCount-1:0] block_fields,
    output ikr_lane_block_t block,
    output logic repair_due
);

  // ---------------------------------------------------------------------------
  // Both views
  // ---------------------------------------------------------------------------
  ikr_lane_mask_t active;
  ikr_lane_mask_t own_view_q;
  ikr_lane_mask_t seen_lt0;
  ikr_lane_mask_t heard_view;
  logic [7:0] heard_cap;
  ikr_lane_mask_t partner_view_q;
  ikr_width_e partner_cap_q;

  assign active = ikr_group_mask(choice);

  always_comb begin
    heard_view = '0;
    heard_cap  = '0;
    for (int lane = 0; lane < LaneCount; lane++) begin
      seen_lt0[lane] = block_done[lane] && block_good[lane]
          && (block_fields[lane].kind == LaneBlockLt0);
    end
    for (int lane = LaneCount - 1; lane >= 0; lane--) begin
      if (seen_lt0[lane]) begin
        heard_view = block_fields[lane].mask;
        heard_cap  = block_fields[lane].width_cap;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_view_q <= '0;
      partner_view_q <= '0;
      partner_cap_q <= WidthNone;
    end else begin
      own_view_q <= active | (lane_good & ~bad_lanes);
      if (!link_in_l0) begin
        partner_view_q <= '0;
        partner_cap_q  <= WidthNone;
      end else if (seen_lt0 != '0) begin
        partner_view_q <= heard_view;
        partner_cap_q  <= ikr_lanes_width(heard_cap);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Wider group and its timer
  // ---------------------------------------------------------------------------
  ikr_lane_mask_t both_views;
  ikr_width_e cap;
  logic wider_q;
  logic [15:0] held_us_q;
  logic held_q;
  logic fired_q;

  assign both_views = own_view_q & partner_view_q;
  assign cap = (control.max_width < partner_cap_q) ? control.max_width : partner_cap_q;

  // The timer counts one tick more than REPAIR_TIME, so the condition has held for at least
  // that long whatever the phase of the first tick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wider_q <= 1'b0;
      held_us_q <= '0;
      held_q <= 1'b0;
      fired_q <= 1'b0;
    end else begin
      wider_q <= link_in_l0 && control.repair_enable
          && (choice.width inside {WidthX2, WidthX4}) && (
          (cap == WidthX8 && both_views == '1)
          || (cap >= WidthX4 && choice.width == WidthX2
          && (both_views[3:0] == 4'hF || both_views[7:4] == 4'hF)));

      if (!wider_q || !link_in_l0) begin
        held_us_q <= '0;
      end else if (tick_us && held_us_q != '1) begin
        held_us_q <= held_us_q + 1'b1;
      end
      held_q <= wider_q && link_in_l0 && (held_us_q > control.repair_time_us);

      if (!wider_q || !link_in_l0) begin
        fired_q <= 1'b0;
      end else if (repair_due) begin
        fired_q <= 1'b1;
      end
    end
  end

  assign repair_due = held_q && wider_q && link_in_l0 && !fired_q;

  // ---------------------------------------------------------------------------
  // LT0 to send
  // ---------------------------------------------------------------------------
  always_comb begin
    block = '0;
    block.kind = LaneBlockLt0;
    block.link_number = control.link_number;
    block.mask = own_view_q;
    block.width_cap = 8'(ikr_width_lanes(control.max_width));
  end

`ifndef SYNTHESIS
  a_due_in_l0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      repair_due |-> link_in_l0 && control.repair_enable && choice.width != WidthX8);
  a_due_once :
  assert property (@(posedge clk) disable iff (!rst_n) repair_due |=> !repair_due);
  // The view register follows the choice one cycle later
  a_view_has_active :
  assert property (@(posedge clk) disable iff (!rst_n) $stable(
      choice
  ) |-> (active & ~own_view_q) == '0);
`endif

endmodule
