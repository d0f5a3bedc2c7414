// Cubic Farrow interpolator

module zm_tr_farrow #(
    parameter P = 64,
    parameter RANGE = 8,
    parameter GROUP = 16
) (
    input  wire                               clk,
    input  wire [     (2*P+2*RANGE+3)*12-1:0] fa_win_s1,
    input  wire [((2*P+GROUP-1)/GROUP)*5-1:0] fa_sel_s1,
    input  wire [((2*P+GROUP-1)/GROUP)*8-1:0] fa_mu_s1,
    output wire [                 2*P*12-1:0] fa_y_s12
);

  `include "zm_params.vh"
  `include "zm_tr.vh"

  localparam MU_STAGES = 7;

  // per-group fraction, delayed beside the data
  reg [ZM_TR_GROUPS*ZM_TR_MU_W-1:0] fa_mu_q[0:MU_STAGES-1];
  integer stage;

  always @(posedge clk) begin
    fa_mu_q[0] <= fa_mu_s1;
    for (stage = 1; stage < MU_STAGES; stage = stage + 1) begin
      fa_mu_q[stage] <= fa_mu_q[stage-1];
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < ZM_NS; lane = lane + 1) begin : g_lane
      localparam LANE_GROUP = lane / ZM_TR_GROUP;

      zm_tr_farrow_lane #(
          .P    (P),
          .RANGE(RANGE)
      ) u_lane (
          .clk      (clk),
          .fl_win_s1(fa_win_s1[lane*12+:(2*RANGE+4)*12]),
          .fl_sel_s1(fa_sel_s1[LANE_GROUP*ZM_TR_SEL_W+:ZM_TR_SEL_W]),
          .fl_mu_s4 (fa_mu_q[2][LANE_GROUP*ZM_TR_MU_W+:ZM_TR_MU_W]),
          .fl_mu_s6 (fa_mu_q[4][LANE_GROUP*ZM_TR_MU_W+:ZM_TR_MU_W]),
          .fl_mu_s8 (fa_mu_q[6][LANE_GROUP*ZM_TR_MU_W+:ZM_TR_MU_W]),
          .fl_y_s12 (fa_y_s12[lane*12+:12])
      );
    end
  endgenerate

endmodule
