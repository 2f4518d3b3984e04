rtl/ikr_pkg.sv
rtl/ikr_lane_pkg.sv
rtl/ikr_lane_tx.sv
rtl/ikr_lane_rx.sv
rtl/ikr_lane_block_check.sv
rtl/ikr_lane_test.sv
rtl/ikr_lane_errors.sv
rtl/ikr_lane_repair.sv
rtl/ikr_lane_unit.sv
dv/unit/lane/ikr_lane_tb.sv
