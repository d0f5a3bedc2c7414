+incdir+../include
zm_foe_chk.sv
zm_foe_token_chk.sv
