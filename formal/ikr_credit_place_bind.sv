// Credit place checker, bound into every port
bind ikr_port ikr_credit_place_checker #(
    .Cfg(Cfg)
) u_credit_place_checker (
    .clk                     (clk),
    .rst_n                   (port_rst_n),
    .limit                   (u_credit_manager.rx_limit),
    .sent                    (u_credit_manager.rx_sent),
    .consumed                (u_credit_manager.rx_consumed),
    .consume_valid           (rx_consume_valid),
    .consume_class           (rx_consume_class),
    .drop_valid              (rx_drop_valid),
    .drop_class              (rx_drop_class),
    .checker_raw_valid       (u_rx_checker.raw_valid),
    .checker_raw_class       (u_rx_checker.raw_class),
    .checker_decoded_valid   (u_rx_checker.decoded_valid),
    .checker_decoded_class   (u_rx_checker.decoded.tlp_class),
    .checker_posted_held     (u_rx_checker.rx_p_hdr_valid),
    .checker_non_posted_held (u_rx_checker.rx_np_valid),
    .posted_length_count     (u_order_queues.u_rx_posted.length_count),
    .posted_release_count    (u_order_queues.u_rx_posted.release_count),
    .non_posted_count        (u_order_queues.np_count),
    .non_posted_release_count(u_order_queues.np_release_count)
);
