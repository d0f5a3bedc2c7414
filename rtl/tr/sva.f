zm_tr_chk.sv
