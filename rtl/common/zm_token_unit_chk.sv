// Unit token checker

module zm_token_unit_chk #(
    parameter int LAT = 1,
    parameter int HELD = 0,
    parameter int FIELD_W = 1,
    parameter bit CHECK_VALID = 1'b1,
    parameter bit CHECK_TOKEN = 1'b1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_tok,
    input logic [FIELD_W-1:0] in_field,
    input logic               out_valid,
    input logic               out_tok,
    input logic [FIELD_W-1:0] out_field
);

  logic               ref_valid;
  logic               ref_tok;
  logic [FIELD_W-1:0] ref_field;

  // expected output beat
  zm_token_ref #(
      .LAT   (LAT),
      .HELD  (HELD),
      .LANE_W(FIELD_W)
  ) u_ref (
      .clk         (clk),
      .rst_n       (rst_n),
      .rf_in_valid (in_valid),
      .rf_in_tok   (in_tok),
      .rf_in_lane  (in_field),
      .rf_out_valid(ref_valid),
      .rf_out_tok  (ref_tok),
      .rf_out_lane (ref_field)
  );

  if (CHECK_VALID) begin : g_valid
    a_beat_latency :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid == ref_valid);
  end

  // the token leaves on its own beat, with its fields
  if (CHECK_TOKEN) begin : g_token
    a_token_beat :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_tok == ref_tok);

    a_token_field :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid && out_tok |-> out_field == ref_field);
  end

endmodule
