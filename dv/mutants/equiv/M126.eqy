# A port has two links, so the bifurcation bit of BUILD is one either way
[gold]
read_slang --top ikr_apb_registers gold/rtl/ikr_pkg.sv gold/rtl/common/ikr_reset_sync_edge.sv gold/rtl/ikr_reg_port.sv gold/rtl/ikr_apb_registers.sv
prep -top ikr_apb_registers
async2sync

[gate]
read_slang --top ikr_apb_registers rtl/ikr_pkg.sv rtl/common/ikr_reset_sync_edge.sv rtl/ikr_reg_port.sv rtl/ikr_apb_registers.sv
prep -top ikr_apb_registers
async2sync

[collect *]
join *

[strategy sat]
use sat
depth 5
