// Frame sync token checker

bind zm_sync zm_token_unit_chk #(
    .LAT    (1),
    .FIELD_W(1)
) u_sync_token_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (mi_valid),
    .in_tok   (mi_tag[0]),
    .in_field (mi_tag[6]),
    .out_valid(sy_valid),
    .out_tok  (sy_tag[0]),
    .out_field(sy_tag[6])
);
