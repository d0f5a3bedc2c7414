+incdir+../include
zm_sync_chk.sv
zm_sync_token_chk.sv
