zm_commit_stage_chk.sv
zm_recip_chk.sv
zm_token_ref.sv
zm_token_unit_chk.sv
