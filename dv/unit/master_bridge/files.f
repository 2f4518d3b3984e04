rtl/ikr_pkg.sv
rtl/ikr_order_pkg.sv
rtl/common/ikr_fifo.sv
rtl/common/ikr_ram_1r1w.sv
rtl/ikr_order_ram_fifo.sv
rtl/ikr_dma_write.sv
rtl/ikr_dma_read.sv
rtl/ikr_dma_completion.sv
rtl/ikr_axi_master_bridge.sv
+incdir+dv/unit/common
dv/unit/master_bridge/ikr_master_bridge_tb.sv
