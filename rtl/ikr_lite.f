-f rtl/ikr_default.f
rtl/ikr_top_lite.sv
