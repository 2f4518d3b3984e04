+incdir+dv/unit/replay
rtl/ikr_pkg.sv
rtl/common/ikr_ram_1r1w.sv
rtl/ikr_replay_transmit.sv
rtl/ikr_replay_receive.sv
rtl/ikr_replay_engine.sv
dv/unit/replay/ikr_replay_tb.sv
