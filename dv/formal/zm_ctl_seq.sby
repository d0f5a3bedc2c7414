# Sequencer progress proof

[tasks]
prove
prove_vary prove vary
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 104

[engines]
smtbmc yices

[script]
~vary: read_slang -D FORMAL -I . zm_ctl_seq.v zm_ctl_seq_fv.sv --top zm_ctl_seq_fv
vary: read_slang -D FORMAL -I . -G VARY=1 zm_ctl_seq.v zm_ctl_seq_fv.sv --top zm_ctl_seq_fv
prep -top zm_ctl_seq_fv
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/include/zm_params.vh
../../rtl/include/zm_regs.vh
../../rtl/ctl/zm_ctl_seq.v
zm_ctl_seq_fv.sv
