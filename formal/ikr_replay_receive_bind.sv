// Receive property checker, bound in simulation and in the proofs
bind ikr_replay_receive ikr_replay_receive_checker #(
    .Cfg(Cfg),
    .SequenceWidth(SequenceWidth)
) u_receive_checker (.*);
