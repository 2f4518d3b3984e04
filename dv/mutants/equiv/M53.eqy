# A size code equal to the maximum is returned as the maximum either way
[gold]
read_slang --top ikr_reg_port gold/rtl/ikr_pkg.sv gold/rtl/ikr_reg_port.sv
prep -top ikr_reg_port
async2sync

[gate]
read_slang --top ikr_reg_port rtl/ikr_pkg.sv rtl/ikr_reg_port.sv
prep -top ikr_reg_port
async2sync

[collect *]
join *

[strategy sat]
use sat
depth 5
