+incdir+../include
+incdir+.
zm_cdeq_dif_bfly.v
zm_cdeq_dit_bfly.v
zm_cdeq_fft_stage.v
zm_cdeq_fft.v
zm_cdeq_ifft_stage.v
zm_cdeq_ifft.v
zm_cdeq_coef_bin.v
zm_cdeq_coef.v
zm_cdeq_bank.v
zm_cdeq.v
