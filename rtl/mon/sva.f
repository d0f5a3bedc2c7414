zm_mon_chk.sv
zm_mon_cap_chk.sv
zm_mon_snr_chk.sv
