+incdir+../include
// zm_demap_refpow comes from demap/demap.f
zm_mon.v
