// Width decision checker, bound into every lane test with its frozen values at the end
bind ikr_lane_test ikr_lane_width_checker u_width_checker (
    .clk(clk),
    .rst_n(rst_n),
    .check(test_end),
    .own_mask(frozen_mask),
    .own_cap(frozen_cap_q),
    .partner_mask(partner_mask),
    .partner_cap (
        (kept_q.width_cap == 8'd8) ? WidthX8 : (kept_q.width_cap == 8'd4) ? WidthX4
        : (kept_q.width_cap == 8'd2) ? WidthX2 : WidthNone),
    .choice(decision)
);
