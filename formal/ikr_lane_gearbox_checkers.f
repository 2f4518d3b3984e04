rtl/ikr_pkg.sv
rtl/ikr_lane_pkg.sv
rtl/ikr_lane_tx.sv
rtl/ikr_lane_rx.sv
rtl/ikr_lane_block_check.sv
formal/ikr_lane_gearbox_checker.sv
formal/ikr_lane_gearbox_formal.sv
formal/ikr_lane_gearbox_bind.sv
formal/ikr_lane_gearbox_sim.sv
