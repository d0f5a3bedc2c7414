# Frame sync token proof

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -G P=4 -F common/common.f -F sync/sync.f common/zm_token_ref.sv zm_sync_token_fv.sv --top zm_sync_token_fv
hierarchy -top zm_sync_token_fv
cutpoint w:u_sync.sy_beat_now w:u_sync.sy_sf_now w:u_sync.sy_refx_now w:u_sync.sy_refy_now
opt_clean
prep -top zm_sync_token_fv

[files]
../../rtl/include
../../rtl/common
../../rtl/sync
zm_sync_token_fv.sv
