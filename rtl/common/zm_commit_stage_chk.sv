// Commit stage checker

module zm_commit_stage_chk #(
    parameter int WIDTH = 1,
    parameter int LAT   = 0
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     cs_valid,
    input logic                     cs_tok,
    input logic [        WIDTH-1:0] cs_pend,
    input logic [WIDTH*(LAT+1)-1:0] cs_value
);

  // change only on a token beat
  a_switch_on_token :
  assert property (@(posedge clk) disable iff (!rst_n) (cs_value[WIDTH-1:0] != $past(
      cs_value[WIDTH-1:0]
  )) |-> (cs_valid && cs_tok) || $past(
      cs_valid && cs_tok
  ));

  // load the pending value
  a_load_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cs_valid && cs_tok) |-> cs_value[WIDTH-1:0] == cs_pend);

  // count clocks since reset release
  logic [LAT:0] live_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= '0;
    else live_q <= (LAT + 1)'({live_q, 1'b1});
  end

  // hold between tokens
  a_hold_between_tokens :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_q[0] && !(cs_valid && cs_tok) |-> cs_value[WIDTH-1:0] == $past(
      cs_value[WIDTH-1:0]
  ));

  // follow the beat down the pipeline
  for (genvar stage = 1; stage <= LAT; stage++) begin : g_stage
    a_follow :
    assert property (@(posedge clk) disable iff (!rst_n)
        live_q[stage-1] |-> cs_value[stage*WIDTH+:WIDTH] == $past(
        cs_value[WIDTH-1:0], stage
    ));
  end

endmodule

bind zm_commit_stage zm_commit_stage_chk #(
    .WIDTH(WIDTH),
    .LAT  (LAT)
) u_commit_stage_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .cs_valid(cs_valid),
    .cs_tok  (cs_tok),
    .cs_pend (cs_pend),
    .cs_value(cs_value)
);
