+incdir+dv/model
+incdir+dv/tb
dv/tb/ikr_pipe_if.sv
dv/tb/ikr_apb_if.sv
dv/tb/ikr_axi_if.sv
dv/tb/ikr_dma_if.sv
dv/model/ikr_model_pkg.sv
dv/tb/ikr_tb_pkg.sv
dv/tb/ikr_axi_checker.sv
dv/tb/ikr_tb.sv
