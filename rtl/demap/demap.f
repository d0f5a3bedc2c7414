+incdir+../include
zm_demap.v
