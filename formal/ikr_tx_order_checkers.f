formal/ikr_tx_order_checker.sv
formal/ikr_tx_order_bind.sv
