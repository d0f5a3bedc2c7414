zm_ingress_chk.sv
