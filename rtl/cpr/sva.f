zm_cpr_chk.sv
zm_cpr_token_chk.sv
