// Demapper token checker

bind zm_demap zm_token_unit_chk #(
    .LAT        (4),
    .FIELD_W    (1),
    .CHECK_VALID(1'b0)
) u_demap_token_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (cp_valid),
    .in_tok   (cp_tag[0]),
    .in_field (1'b0),
    .out_valid(1'b1),
    .out_tok  (dm_tok),
    .out_field(1'b0)
);
