zm_tr_chk.sv
zm_tr_token_chk.sv
