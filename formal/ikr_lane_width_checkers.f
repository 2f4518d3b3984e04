formal/ikr_lane_width_checker.sv
formal/ikr_lane_width_bind.sv
