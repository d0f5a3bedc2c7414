zm_ctl_apb_chk.sv
zm_ctl_regs_chk.sv
zm_ctl_commit_chk.sv
zm_ctl_seq_chk.sv
zm_ctl_chk.sv
