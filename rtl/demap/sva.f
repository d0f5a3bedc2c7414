zm_demap_chk.sv
