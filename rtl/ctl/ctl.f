+incdir+../include
zm_ctl_apb.v
zm_ctl_regs.v
zm_ctl_commit.v
zm_ctl_seq.v
zm_ctl.v
