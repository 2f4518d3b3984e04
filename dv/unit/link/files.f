rtl/ikr_pkg.sv
rtl/ikr_link_training.sv
dv/unit/link/ikr_link_tb.sv
