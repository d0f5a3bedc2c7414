+incdir+../include
zm_mimo_sva.sv
zm_mimo_token_chk.sv
