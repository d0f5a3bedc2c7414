+incdir+../include
zm_mon.v
