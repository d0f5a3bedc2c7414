# Timing recovery token proof

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -G P=4 -F common/common.f -F tr/tr.f common/zm_token_ref.sv zm_tr_token_fv.sv --top zm_tr_token_fv
prep -top zm_tr_token_fv
cutpoint w:u_tr.tr_slip_in
opt_clean

[files]
../../rtl/include
../../rtl/common
../../rtl/tr
zm_tr_token_fv.sv
