[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top ikr_dma_merge_formal ikr_pkg.sv ikr_fifo.sv ikr_round_robin_pick.sv ikr_dma_merge.sv ikr_dma_merge_queue.sv ikr_dma_merge_formal.sv
prep -top ikr_dma_merge_formal

[files]
../rtl/ikr_pkg.sv
../rtl/common/ikr_fifo.sv
../rtl/common/ikr_round_robin_pick.sv
../rtl/ikr_dma_merge.sv
ikr_dma_merge_queue.sv
ikr_dma_merge_formal.sv
