formal/ikr_credit_place_checker.sv
formal/ikr_credit_place_bind.sv
