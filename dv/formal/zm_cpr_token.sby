# Phase recovery token proof

[tasks]
pre
hold

[options]
mode prove

[engines]
abc pdr

[script]
pre: read_slang -D FORMAL -G P=4 -G NPHASES=16 -F common/common.f -F cpr/cpr.f common/zm_token_ref.sv zm_cpr_token_fv.sv --top zm_cpr_token_fv
hold: read_slang -D FORMAL -D CPR_HOLD -G P=4 -G NPHASES=16 -F common/common.f -F cpr/cpr.f common/zm_token_ref.sv zm_cpr_token_fv.sv --top zm_cpr_token_fv
hierarchy -top zm_cpr_token_fv
cutpoint w:u_cpr.cp_sym_s0 w:u_cpr.cp_dist_x w:u_cpr.cp_dist_y w:u_cpr.cp_win_index_x w:u_cpr.cp_win_index_y
opt_clean
prep -top zm_cpr_token_fv
memory_map
opt_clean

[files]
../../rtl/include
../../rtl/common
../../rtl/cpr
zm_cpr_token_fv.sv
