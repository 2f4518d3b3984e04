rtl/ikr_pkg.sv
rtl/common/ikr_reset_sync_edge.sv
rtl/ikr_reg_port.sv
rtl/ikr_apb_registers.sv
dv/unit/registers/ikr_registers_tb.sv
