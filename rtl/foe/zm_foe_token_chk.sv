// Frequency estimator token checker

bind zm_foe zm_token_unit_chk #(
    .LAT    (7),
    .FIELD_W(1)
) u_foe_token_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (sy_valid),
    .in_tok   (sy_tag[0]),
    .in_field (sy_tag[6]),
    .out_valid(fo_valid),
    .out_tok  (fo_tag[0]),
    .out_field(fo_tag[6])
);
