// Ack timer resend checker, bound in simulation and in its own proof
bind ikr_replay_transmit ikr_replay_timer_checker #(
    .Cfg(Cfg),
    .SequenceWidth(SequenceWidth)
) u_timer_checker (.*);
