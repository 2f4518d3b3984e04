// Transmit ordering checker, bound into every set of transmit queues
bind ikr_tx_queues ikr_tx_order_checker #(
    .Cfg(Cfg)
) u_tx_order_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .contained          (contained),
    .posted_push        (p_hdr_push),
    .posted_requester_id(host_p_hdr.requester_id),
    .non_posted_push    (host_np_valid && host_np_ready),
    .non_posted_hdr     (host_np_hdr),
    .completion_push    ((ur_valid && ur_ready) || (cpl_hdr_valid && cpl_hdr_ready)),
    .completion_hdr     (cpl_entry.hdr),
    .posted_pop         (p_pop),
    .non_posted_pop     (np_pop),
    .completion_pop     (cpl_pop),
    .eligible           (u_arbiter.eligible),
    .posted_count       (p_header_count),
    .non_posted_count   (np_header_count),
    .completion_count   (cpl_header_count)
);
