// Coefficient select checker

module zm_cdeq_coef_chk #(
    parameter int GROUPS = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic [GROUPS-1:0] cd_sel_rep_q
);

  // every copy of the select names the same bank
  a_one_bank_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n) cd_sel_rep_q == '0 || cd_sel_rep_q == '1);

endmodule

bind zm_cdeq_coef zm_cdeq_coef_chk #(
    .GROUPS(GROUPS)
) u_coef_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cd_sel_rep_q(cd_sel_rep_q)
);
