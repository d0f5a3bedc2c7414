+incdir+../include
zm_demap_delay.v
zm_demap_refpow.v
zm_demap.v
