+incdir+../include
zm_cpr.v
