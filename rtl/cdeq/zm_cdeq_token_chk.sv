// cdeq token checker

bind zm_cdeq zm_token_unit_chk #(
    .LAT    (8 * $clog2(4 * P) + 5),
    .FIELD_W(6)
) u_cdeq_token_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (ig_valid),
    .in_tok   (ig_sb[0]),
    .in_field (ig_sb[7:2]),
    .out_valid(cd_valid),
    .out_tok  (cd_sb[0]),
    .out_field(cd_sb[7:2])
);
