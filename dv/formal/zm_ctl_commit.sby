# Commit engine proof

[tasks]
prove_p4 prove p4
prove_p64 prove
cover_p4 cover p4

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
p4: read_slang -D FORMAL -I . -G P=4 zm_ctl_commit.v zm_ctl_commit_fv.sv --top zm_ctl_commit_fv
prove_p64: read_slang -D FORMAL -I . -G P=64 zm_ctl_commit.v zm_ctl_commit_fv.sv --top zm_ctl_commit_fv
prep -top zm_ctl_commit_fv

[files]
../../rtl/include/zm_params.vh
../../rtl/ctl/zm_ctl_commit.v
zm_ctl_commit_fv.sv
