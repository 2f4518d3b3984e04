[tasks]
prove_selective prove selective
prove_lite prove lite
cover_selective cover selective

[options]
timeout 1800
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
# The engine adds pdr's anytime schedule (-l), whose per-output time-outs make the run time
# depend on the machine's load; the second -l turns it off.
prove: abc pdr -l
cover: smtbmc yices

[script]
selective: read_slang -D SYNTHESIS --top ikr_replay_transmit_formal -G Lite=0 -G WriteContract=1 -G TimeoutLimit=15 ikr_pkg.sv ikr_ram_1r1w.sv ikr_replay_transmit.sv ikr_replay_progress_checker.sv ikr_replay_transmit_formal.sv ikr_replay_progress_bind.sv
lite: read_slang -D SYNTHESIS --top ikr_replay_transmit_formal -G Lite=1 -G WriteContract=1 -G TimeoutLimit=15 ikr_pkg.sv ikr_ram_1r1w.sv ikr_replay_transmit.sv ikr_replay_progress_checker.sv ikr_replay_transmit_formal.sv ikr_replay_progress_bind.sv
prep -top ikr_replay_transmit_formal

[files]
../rtl/ikr_pkg.sv
../rtl/common/ikr_ram_1r1w.sv
../rtl/ikr_replay_transmit.sv
ikr_replay_progress_checker.sv
ikr_replay_transmit_formal.sv
ikr_replay_progress_bind.sv
