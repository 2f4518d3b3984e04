// Gearbox checker, bound into the loop of a transmitter and a receiver
bind ikr_lane_gearbox_formal ikr_lane_gearbox_checker u_gearbox_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .choice          (choice),
    .lane_test_active(lane_test_active),
    .tx_beat         (tx_beat),
    .tx_beat_valid   (tx_beat_valid),
    .tx_beat_start   (tx_beat_start),
    .rx_beat         (rx_beat),
    .rx_beat_valid   (rx_beat_valid),
    .rx_beat_start   (rx_beat_start)
);
