# The extra pass of the loop writes only past the ends of its arrays, which has no effect
[gold]
read_slang --top ikr_host_payload gold/rtl/ikr_pkg.sv gold/rtl/ikr_host_pkg.sv gold/rtl/common/ikr_fifo.sv gold/rtl/common/ikr_ram_1r1w.sv gold/rtl/ikr_host_payload.sv
prep -top ikr_host_payload
async2sync

[gate]
read_slang --top ikr_host_payload rtl/ikr_pkg.sv rtl/ikr_host_pkg.sv rtl/common/ikr_fifo.sv rtl/common/ikr_ram_1r1w.sv rtl/ikr_host_payload.sv
prep -top ikr_host_payload
async2sync

[collect *]
join *

[strategy sat]
use sat
depth 5
