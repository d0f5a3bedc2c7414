# Frequency estimator token proof

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -G P=4 -F common/common.f -F foe/foe.f common/zm_token_ref.sv zm_foe_token_fv.sv --top zm_foe_token_fv
prep -top zm_foe_token_fv

[files]
../../rtl/include
../../rtl/common
../../rtl/foe
zm_foe_token_fv.sv
