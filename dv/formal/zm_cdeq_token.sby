# Overlap-save token proof

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -G P=4 -F common/common.f -F cdeq/cdeq.f common/zm_token_ref.sv zm_cdeq_token_fv.sv --top zm_cdeq_token_fv
prep -top zm_cdeq_token_fv

[files]
../../rtl/include
../../rtl/common
../../rtl/cdeq
zm_cdeq_token_fv.sv
