+incdir+../include
zm_adapt.v
