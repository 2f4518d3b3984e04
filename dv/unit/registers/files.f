rtl/ikr_pkg.sv
rtl/ikr_reg_port.sv
rtl/ikr_apb_registers.sv
dv/unit/registers/ikr_registers_tb.sv
