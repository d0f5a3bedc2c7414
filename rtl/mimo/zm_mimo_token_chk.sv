// Equalizer token checker

module zm_mimo_token_chk #(
    parameter int P = 8,
    parameter int NTAPS = 15
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 tr_valid,
    input logic [                          7:0] tr_sb,
    input logic                                 mi_valid,
    input logic [                   36+4*P-1:0] mi_tag,
    input logic [((P > 1) ? $clog2(P) : 1)-1:0] mi_shift
);

  localparam int SHIFT_W = (P > 1) ? $clog2(P) : 1;
  localparam int LAT = 18;
  localparam int AHEAD = (4 * P - 4 + (NTAPS - 1) / 2) / (2 * P);
  localparam int TAG_TOK = 0;
  localparam int TAG_MOVED = 6;

  logic       ref_tok;
  logic [5:0] ref_lane;
  logic [5:0] shift_lane;
  logic       late_q;

  // beat that holds lane 0, at the stated latency
  zm_token_unit_chk #(
      .LAT        (LAT),
      .HELD       (AHEAD),
      .FIELD_W    (6),
      .CHECK_VALID(1'b1),
      .CHECK_TOKEN(1'b0)
  ) u_beat_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tr_valid),
      .in_tok   (tr_sb[0]),
      .in_field (tr_sb[7:2]),
      .out_valid(mi_valid),
      .out_tok  (1'b0),
      .out_field(6'd0)
  );

  assign ref_tok    = u_beat_chk.ref_tok;
  assign ref_lane   = u_beat_chk.ref_field;
  assign shift_lane = 6'(mi_shift);

  // a token whose lane 0 comes later waits for the next output beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) late_q <= 1'b0;
    else if (mi_valid) late_q <= ref_tok && (ref_lane > shift_lane);
  end

  // place the token by the shift of the output beat
  a_token_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      mi_valid && late_q |-> mi_tag[TAG_TOK] && mi_tag[TAG_MOVED]);

  a_token_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
      mi_valid && !late_q && ref_tok |->
      mi_tag[TAG_TOK] == (ref_lane <= shift_lane) && mi_tag[TAG_MOVED] == (ref_lane < shift_lane));

  a_no_stray_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      mi_valid && !late_q && !ref_tok |-> !mi_tag[TAG_TOK]);

  a_moved_with_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      mi_valid && !mi_tag[TAG_TOK] |-> !mi_tag[TAG_MOVED]);

endmodule

bind zm_mimo zm_mimo_token_chk #(
    .P    (P),
    .NTAPS(NTAPS)
) u_mimo_token_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .tr_valid(tr_valid),
    .tr_sb   (tr_sb),
    .mi_valid(mi_valid),
    .mi_tag  (mi_tag),
    .mi_shift(mi_shift)
);
