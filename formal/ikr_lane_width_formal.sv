// Proof harness of the width decision, every mask and cap in one cycle
module ikr_lane_width_formal
  import ikr_pkg::*;
(
    input logic           clk,
    input ikr_lane_mask_t own_mask,
    input ikr_width_e     own_cap,
    input ikr_lane_mask_t partner_mask,
    input ikr_width_e     partner_cap
);

  ikr_lane_choice_t choice;

  assign choice = ikr_width_decision(own_mask, own_cap, partner_mask, partner_cap);

  ikr_lane_width_checker u_width_checker (
      .clk         (clk),
      .rst_n       (1'b1),
      .check       (1'b1),
      .own_mask    (own_mask),
      .own_cap     (own_cap),
      .partner_mask(partner_mask),
      .partner_cap (partner_cap),
      .choice      (choice)
  );

endmodule
