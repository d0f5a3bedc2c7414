+incdir+../include
zm_adapt_det.v
zm_adapt.v
