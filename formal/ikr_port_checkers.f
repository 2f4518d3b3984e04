-f formal/ikr_tag_checkers.f
-f formal/ikr_tx_order_checkers.f
formal/ikr_credit_place_checker.sv
formal/ikr_credit_place_bind.sv
formal/ikr_rx_delivery_checker.sv
formal/ikr_rx_delivery_bind.sv
