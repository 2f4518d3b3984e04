// Transmit property checker, bound in simulation and in the proofs
bind ikr_replay_transmit ikr_replay_transmit_checker #(
    .Cfg(Cfg),
    .SequenceWidth(SequenceWidth)
) u_transmit_checker (.*);
