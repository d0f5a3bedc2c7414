+incdir+../include
+incdir+.
zm_rst_sync.v
zm_ram.v
zm_ram_tile.v
macros/fakeram7_64x256.v
macros/fakeram7_128x64.v
macros/fakeram7_256x32.v
macros/fakeram7_256x256.v
macros/fakeram7_2048x39.v
zm_cmul.v
zm_lfsr.v
zm_sincos.v
zm_recip.v
zm_commit_stage.v
zm_refpow.v
zm_delay.v
zm_sum_tree.v
