+incdir+../include
zm_adapt_det.v
zm_adapt_matmul.v
zm_adapt_blind.v
zm_adapt_dd.v
zm_adapt_back.v
zm_adapt_hist.v
zm_adapt_grad_coef.v
zm_adapt_grad.v
zm_adapt_round.v
zm_adapt_norm.v
zm_adapt_trk.v
zm_adapt_rot.v
zm_adapt_cent.v
zm_adapt_store.v
zm_adapt_ops.v
zm_adapt.v
