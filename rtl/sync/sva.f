+incdir+../include
zm_sync_chk.sv
