zm_ingress_chk.sv
zm_ingress_token_chk.sv
