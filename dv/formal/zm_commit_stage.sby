# Commit stage proof

[tasks]
lat0 lat
lat3 lat

[options]
mode prove

[engines]
abc pdr

[script]
lat0: read_slang -D FORMAL -G LAT=0 -G WIDTH=1 -G RESET_VALUE=1 zm_commit_stage.v zm_commit_stage_fv.sv --top zm_commit_stage_fv
lat3: read_slang -D FORMAL -G LAT=3 -G WIDTH=3 -G RESET_VALUE=5 zm_commit_stage.v zm_commit_stage_fv.sv --top zm_commit_stage_fv
prep -top zm_commit_stage_fv

[files]
../../rtl/common/zm_commit_stage.v
zm_commit_stage_fv.sv
