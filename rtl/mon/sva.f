zm_mon_chk.sv
