// Ingress token checker

// The token and lane of a beat arrive one clock after the beat, so the
// reference starts from the input register.
bind zm_ingress zm_token_unit_chk #(
    .LAT    (6),
    .FIELD_W(6)
) u_ingress_token_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (ig_valid_q[0]),
    .in_tok   (cm_tok),
    .in_field (cm_tok_lane),
    .out_valid(ig_valid),
    .out_tok  (ig_sb[0]),
    .out_field(ig_sb[7:2])
);
