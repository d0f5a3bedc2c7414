+incdir+../include
zm_foe_chk.sv
