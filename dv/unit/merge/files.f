rtl/ikr_pkg.sv
rtl/common/ikr_fifo.sv
rtl/common/ikr_round_robin_pick.sv
rtl/ikr_dma_merge.sv
dv/unit/merge/ikr_merge_tb.sv
