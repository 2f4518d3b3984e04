[tasks]
bmc
cover

[options]
timeout 900
bmc: mode bmc
bmc: depth 22
cover: mode cover
cover: depth 22

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -D SYNTHESIS --top ikr_lane_gearbox_formal -G TaggedData=1 ikr_pkg.sv ikr_lane_pkg.sv ikr_lane_tx.sv ikr_lane_rx.sv ikr_lane_block_check.sv ikr_lane_gearbox_checker.sv ikr_lane_gearbox_formal.sv ikr_lane_gearbox_bind.sv
cover: read_slang -D SYNTHESIS --top ikr_lane_gearbox_formal -G TaggedData=1 -G ChangeCover=1 ikr_pkg.sv ikr_lane_pkg.sv ikr_lane_tx.sv ikr_lane_rx.sv ikr_lane_block_check.sv ikr_lane_gearbox_checker.sv ikr_lane_gearbox_formal.sv ikr_lane_gearbox_bind.sv
prep -top ikr_lane_gearbox_formal

[files]
../rtl/ikr_pkg.sv
../rtl/ikr_lane_pkg.sv
../rtl/ikr_lane_tx.sv
../rtl/ikr_lane_rx.sv
../rtl/ikr_lane_block_check.sv
ikr_lane_gearbox_checker.sv
ikr_lane_gearbox_formal.sv
ikr_lane_gearbox_bind.sv
