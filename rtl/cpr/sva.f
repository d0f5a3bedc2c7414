zm_cpr_chk.sv
