// Timing recovery token checker

bind zm_tr zm_token_unit_chk #(
    .LAT    (12),
    .FIELD_W(6)
) u_tr_token_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (cd_valid),
    .in_tok   (cd_sb[0]),
    .in_field (cd_sb[7:2]),
    .out_valid(tr_valid),
    .out_tok  (tr_sb[0]),
    .out_field(tr_sb[7:2])
);
