+incdir+../include
zm_tr.v
