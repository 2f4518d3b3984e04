[tasks]
bmc
induction

[options]
timeout 900
bmc: mode bmc
induction: mode prove
bmc: depth 11
induction: depth 8

[engines]
bmc: abc bmc3
induction: smtbmc yices

[script]
read_slang -D SYNTHESIS --top ikr_tx_order_formal ikr_pkg.sv ikr_order_pkg.sv ikr_fifo.sv ikr_ram_1r1w.sv ikr_round_robin_pick.sv ikr_order_ram_fifo.sv ikr_tx_arbiter.sv ikr_tx_streamer.sv ikr_tx_queues.sv ikr_tx_order_checker.sv ikr_tx_order_formal.sv ikr_tx_order_bind.sv
prep -top ikr_tx_order_formal

[files]
../rtl/ikr_pkg.sv
../rtl/ikr_order_pkg.sv
../rtl/common/ikr_fifo.sv
../rtl/common/ikr_ram_1r1w.sv
../rtl/common/ikr_round_robin_pick.sv
../rtl/ikr_order_ram_fifo.sv
../rtl/ikr_tx_arbiter.sv
../rtl/ikr_tx_streamer.sv
../rtl/ikr_tx_queues.sv
ikr_tx_order_checker.sv
ikr_tx_order_formal.sv
ikr_tx_order_bind.sv
