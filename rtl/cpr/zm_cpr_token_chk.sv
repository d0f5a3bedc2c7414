// Phase recovery token checker

bind zm_cpr zm_token_unit_chk #(
    .LAT    (17 + ($clog2(P) + 1) / 2 + ($clog2(NPHASES) + 1) / 2),
    .HELD   ((16 + P - 1) / P + 128 / P),
    .FIELD_W(1)
) u_cpr_token_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (fo_valid),
    .in_tok   (fo_tag[0]),
    .in_field (fo_tag[6]),
    .out_valid(cp_valid),
    .out_tok  (cp_tag[0]),
    .out_field(cp_tag[6])
);

bind zm_cpr zm_token_unit_chk #(
    .LAT    (16 + ($clog2(P) + 1) / 2 + ($clog2(NPHASES) + 1) / 2),
    .HELD   ((16 + P - 1) / P),
    .FIELD_W(1)
) u_cpr_pre_token_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (fo_valid),
    .in_tok   (fo_tag[0]),
    .in_field (fo_tag[6]),
    .out_valid(cp_pre_valid),
    .out_tok  (cp_pre_tag[0]),
    .out_field(cp_pre_tag[6])
);
