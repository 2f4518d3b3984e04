rtl/ikr_pkg.sv
rtl/ikr_tag_pkg.sv
rtl/common/ikr_fifo.sv
rtl/common/ikr_ram_1r1w.sv
rtl/ikr_tag_state_pipeline.sv
rtl/ikr_cpl_writer.sv
rtl/ikr_cpl_return.sv
rtl/ikr_tag_tracker.sv
+incdir+dv/model
dv/tb/ikr_pipe_if.sv
dv/model/ikr_model_pkg.sv
dv/unit/tag_tracker/ikr_tag_tracker_tb.sv
