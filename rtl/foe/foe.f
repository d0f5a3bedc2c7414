+incdir+../include
zm_foe.v
