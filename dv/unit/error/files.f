rtl/ikr_pkg.sv
rtl/common/ikr_reset_sync.sv
rtl/ikr_error_unit.sv
dv/unit/error/ikr_error_tb.sv
