zm_cdeq_chk.sv
zm_cdeq_coef_chk.sv
zm_cdeq_token_chk.sv
