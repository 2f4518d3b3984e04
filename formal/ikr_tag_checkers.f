formal/ikr_tag_ownership_checker.sv
formal/ikr_tag_ownership_bind.sv
