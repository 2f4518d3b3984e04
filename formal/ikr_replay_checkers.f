formal/ikr_replay_transmit_checker.sv
formal/ikr_replay_receive_checker.sv
formal/ikr_replay_progress_checker.sv
formal/ikr_replay_timer_checker.sv
formal/ikr_replay_transmit_bind.sv
formal/ikr_replay_receive_bind.sv
formal/ikr_replay_progress_bind.sv
formal/ikr_replay_timer_bind.sv
