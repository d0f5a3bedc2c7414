# Equalizer token proof

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -G P=4 -G NTAPS=25 -F common/common.f -F mimo/mimo.f common/zm_token_ref.sv zm_mimo_token_fv.sv --top zm_mimo_token_fv
hierarchy -top zm_mimo_token_fv
cutpoint w:u_mimo.mi_rot_beat_s5
opt_clean
prep -top zm_mimo_token_fv

[files]
../../rtl/include
../../rtl/common
../../rtl/mimo
zm_mimo_token_fv.sv
