+incdir+../include
zm_ctl.v
