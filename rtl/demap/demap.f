+incdir+../include
zm_demap_delay.v
zm_demap.v
