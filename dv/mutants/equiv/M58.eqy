# At most one slot is freed a cycle, which the narrower cast still holds
[gold]
read_slang --top ikr_rx_queue_posted gold/rtl/ikr_pkg.sv gold/rtl/ikr_order_pkg.sv gold/rtl/common/ikr_fifo.sv gold/rtl/common/ikr_ram_1r1w.sv gold/rtl/ikr_order_ram_fifo.sv gold/rtl/ikr_rx_queue_posted.sv
prep -top ikr_rx_queue_posted
async2sync

[gate]
read_slang --top ikr_rx_queue_posted rtl/ikr_pkg.sv rtl/ikr_order_pkg.sv rtl/common/ikr_fifo.sv rtl/common/ikr_ram_1r1w.sv rtl/ikr_order_ram_fifo.sv rtl/ikr_rx_queue_posted.sv
prep -top ikr_rx_queue_posted
async2sync

[collect *]
join *

[strategy sat]
use sat
depth 5
