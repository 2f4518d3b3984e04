// Resend progress checker, bound in simulation and in the progress proofs
bind ikr_replay_transmit ikr_replay_progress_checker #(
    .Cfg(Cfg),
    .SequenceWidth(SequenceWidth)
) u_progress_checker (.*);
