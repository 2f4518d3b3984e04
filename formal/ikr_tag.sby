[tasks]
bmc
induction

[options]
timeout 900
bmc: mode bmc
induction: mode prove
bmc: depth 22
induction: depth 12

[engines]
bmc: abc bmc3
induction: smtbmc yices

[script]
read_slang -D SYNTHESIS --top ikr_tag_formal ikr_pkg.sv ikr_tag_pkg.sv ikr_fifo.sv ikr_ram_1r1w.sv ikr_tag_state_pipeline.sv ikr_cpl_writer.sv ikr_cpl_return.sv ikr_tag_tracker.sv ikr_tag_ownership_checker.sv ikr_tag_formal.sv ikr_tag_ownership_bind.sv
prep -top ikr_tag_formal

[files]
../rtl/ikr_pkg.sv
../rtl/ikr_tag_pkg.sv
../rtl/common/ikr_fifo.sv
../rtl/common/ikr_ram_1r1w.sv
../rtl/ikr_tag_state_pipeline.sv
../rtl/ikr_cpl_writer.sv
../rtl/ikr_cpl_return.sv
../rtl/ikr_tag_tracker.sv
ikr_tag_ownership_checker.sv
ikr_tag_formal.sv
ikr_tag_ownership_bind.sv
