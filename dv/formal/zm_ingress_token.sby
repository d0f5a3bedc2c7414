# Ingress token proof

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -G P=4 -F common/common.f -F ingress/ingress.f common/zm_token_ref.sv zm_ingress_token_fv.sv --top zm_ingress_token_fv
prep -top zm_ingress_token_fv

[files]
../../rtl/include
../../rtl/common
../../rtl/ingress
zm_ingress_token_fv.sv
