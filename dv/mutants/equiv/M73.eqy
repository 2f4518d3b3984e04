# The pop is one bit, which the narrower cast still holds
[gold]
read_slang --top ikr_tx_queues gold/rtl/ikr_pkg.sv gold/rtl/ikr_order_pkg.sv gold/rtl/common/ikr_fifo.sv gold/rtl/common/ikr_ram_1r1w.sv gold/rtl/common/ikr_round_robin_pick.sv gold/rtl/ikr_order_ram_fifo.sv gold/rtl/ikr_tx_arbiter.sv gold/rtl/ikr_tx_streamer.sv gold/rtl/ikr_tx_queues.sv
prep -top ikr_tx_queues
async2sync

[gate]
read_slang --top ikr_tx_queues rtl/ikr_pkg.sv rtl/ikr_order_pkg.sv rtl/common/ikr_fifo.sv rtl/common/ikr_ram_1r1w.sv rtl/common/ikr_round_robin_pick.sv rtl/ikr_order_ram_fifo.sv rtl/ikr_tx_arbiter.sv rtl/ikr_tx_streamer.sv rtl/ikr_tx_queues.sv
prep -top ikr_tx_queues
async2sync

[collect *]
join *

[strategy sat]
use sat
depth 5
