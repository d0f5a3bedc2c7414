# Demapper token proof

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -G P=4 -F common/common.f -F demap/demap.f common/zm_token_ref.sv zm_demap_token_fv.sv --top zm_demap_token_fv
prep -top zm_demap_token_fv

[files]
../../rtl/include
../../rtl/common
../../rtl/demap
zm_demap_token_fv.sv
