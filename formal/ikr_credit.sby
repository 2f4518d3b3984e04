[tasks]
prove places
cover places
delivery_prove delivery
delivery_cover delivery

[options]
timeout 900
prove: mode prove
prove: depth 3
delivery_prove: mode prove
cover: mode cover
cover: depth 24
delivery_cover: mode cover
delivery_cover: depth 16

[engines]
# The engine adds pdr's anytime schedule (-l), whose per-output time-outs make the run time
# depend on the machine's load; the second -l turns it off.
prove: smtbmc bitwuzla
delivery_prove: abc pdr -l
cover: smtbmc yices
delivery_cover: smtbmc yices

[script]
places: read_slang -D SYNTHESIS --top ikr_credit_formal -G Delivery=0 ikr_pkg.sv ikr_order_pkg.sv ikr_fifo.sv ikr_ram_1r1w.sv ikr_round_robin_pick.sv ikr_order_ram_fifo.sv ikr_tx_arbiter.sv ikr_tx_streamer.sv ikr_tx_queues.sv ikr_rx_queue_posted.sv ikr_order_queues.sv ikr_rx_checker.sv ikr_credit_manager.sv ikr_credit_place_checker.sv ikr_rx_delivery_checker.sv ikr_credit_formal.sv
delivery: read_slang -D SYNTHESIS --top ikr_credit_formal -G Delivery=1 ikr_pkg.sv ikr_order_pkg.sv ikr_fifo.sv ikr_ram_1r1w.sv ikr_round_robin_pick.sv ikr_order_ram_fifo.sv ikr_tx_arbiter.sv ikr_tx_streamer.sv ikr_tx_queues.sv ikr_rx_queue_posted.sv ikr_order_queues.sv ikr_rx_checker.sv ikr_credit_manager.sv ikr_credit_place_checker.sv ikr_rx_delivery_checker.sv ikr_credit_formal.sv
prep -top ikr_credit_formal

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
../rtl/ikr_rx_queue_posted.sv
../rtl/ikr_order_queues.sv
../rtl/ikr_rx_checker.sv
../rtl/ikr_credit_manager.sv
ikr_credit_place_checker.sv
ikr_rx_delivery_checker.sv
ikr_credit_formal.sv
