zm_demap_chk.sv
zm_demap_token_chk.sv
