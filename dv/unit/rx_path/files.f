rtl/ikr_pkg.sv
rtl/ikr_order_pkg.sv
rtl/common/ikr_fifo.sv
rtl/common/ikr_ram_1r1w.sv
rtl/common/ikr_round_robin_pick.sv
rtl/ikr_order_ram_fifo.sv
rtl/ikr_tx_arbiter.sv
rtl/ikr_tx_streamer.sv
rtl/ikr_tx_queues.sv
rtl/ikr_rx_queue_posted.sv
rtl/ikr_order_queues.sv
rtl/ikr_dma_write.sv
rtl/ikr_dma_read.sv
rtl/ikr_dma_completion.sv
rtl/ikr_axi_master_bridge.sv
+incdir+dv/unit/common
dv/unit/rx_path/ikr_rx_path_tb.sv
