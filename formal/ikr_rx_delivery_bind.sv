// Delivery checker, bound into every receive checker
bind ikr_rx_checker ikr_rx_delivery_checker #(
    .Cfg(Cfg)
) u_rx_delivery_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .tlp_hdr_valid  (tlp_hdr_valid),
    .tlp_hdr_ready  (tlp_hdr_ready),
    .tlp_hdr        (tlp_hdr),
    .tlp_beat_valid (tlp_beat_valid),
    .tlp_beat_ready (tlp_beat_ready),
    .tlp_beat       (tlp_beat),
    .raw_valid      (raw_valid),
    .decoded_valid  (decoded_valid),
    .decoded_advance(decoded_advance),
    .decoded_payload(decoded.payload),
    .target         (target),
    .beat_pop       (beat_pop),
    .beat_last      (beat.last),
    .rx_p_hdr_valid (rx_p_hdr_valid),
    .rx_p_hdr_ready (rx_p_hdr_ready),
    .rx_p_beat_valid(rx_p_beat_valid),
    .rx_p_beat_ready(rx_p_beat_ready),
    .rx_p_beat      (rx_p_beat),
    .rx_np_valid    (rx_np_valid),
    .rx_np_ready    (rx_np_ready),
    .cpl_hdr_valid  (cpl_hdr_valid),
    .cpl_hdr_ready  (cpl_hdr_ready),
    .cpl_beat_valid (cpl_beat_valid),
    .cpl_beat_ready (cpl_beat_ready),
    .cpl_beat       (cpl_beat),
    .ur_valid       (ur_valid),
    .ur_ready       (ur_ready)
);
