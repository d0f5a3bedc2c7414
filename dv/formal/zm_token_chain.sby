# Token order proof

[tasks]
small
main
mid
default

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
small: read_slang -D FORMAL -G P=4 -G NTAPS=25 -G NPHASES=16 zm_commit_stage.v zm_token_pipe_fv.sv zm_token_chain_fv.sv --top zm_token_chain_fv
main: read_slang -D FORMAL -G P=8 -G NTAPS=15 -G NPHASES=32 zm_commit_stage.v zm_token_pipe_fv.sv zm_token_chain_fv.sv --top zm_token_chain_fv
mid: read_slang -D FORMAL -G P=16 -G NTAPS=7 -G NPHASES=64 zm_commit_stage.v zm_token_pipe_fv.sv zm_token_chain_fv.sv --top zm_token_chain_fv
default: read_slang -D FORMAL -G P=64 -G NTAPS=15 -G NPHASES=32 zm_commit_stage.v zm_token_pipe_fv.sv zm_token_chain_fv.sv --top zm_token_chain_fv
prep -top zm_token_chain_fv

[files]
../../rtl/common/zm_commit_stage.v
zm_token_pipe_fv.sv
zm_token_chain_fv.sv
