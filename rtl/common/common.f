+incdir+../include
+incdir+.
zm_rst_sync.v
zm_ram.v
zm_cmul.v
zm_lfsr.v
zm_sincos.v
zm_recip.v
zm_commit_stage.v
zm_refpow.v
zm_delay.v
zm_sum_tree.v
