[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
cover: mode cover
cover: depth 2

[engines]
# The engine adds pdr's anytime schedule (-l), whose per-output time-outs make the run time
# depend on the machine's load; the second -l turns it off.
prove: abc pdr -l
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top ikr_lane_width_formal ikr_pkg.sv ikr_lane_width_checker.sv ikr_lane_width_formal.sv
prep -top ikr_lane_width_formal

[files]
../rtl/ikr_pkg.sv
ikr_lane_width_checker.sv
ikr_lane_width_formal.sv
