// Slip score of one polarization

module zm_cpr_score #(
    parameter SCORE_W = 6,
    parameter STEP = 8
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               sc_clear,
    input  wire               sc_forget,
    input  wire               sc_ref,
    input  wire [        1:0] sc_err,
    input  wire [SCORE_W-1:0] sc_limit,
    output wire               sc_calm
);

  localparam [SCORE_W-1:0] SCORE_MAX = {SCORE_W{1'b1}};
  localparam [SCORE_W-1:0] SCORE_STEP = STEP[SCORE_W-1:0];

  reg  [SCORE_W-1:0] sc_score_q;
  reg  [        1:0] sc_last_q;
  reg                sc_last_valid_q;
  wire               sc_changed;
  wire [  SCORE_W:0] sc_raised;

  // a quarter-turn change against the last used reference
  assign sc_changed = sc_last_valid_q && !sc_forget && (sc_err != sc_last_q);
  assign sc_raised  = {1'b0, sc_score_q} + {1'b0, SCORE_STEP};

  // raise on a change, decay on a steady reference
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_score_q <= {SCORE_W{1'b0}};
      sc_last_q <= 2'd0;
      sc_last_valid_q <= 1'b0;
    end else if (sc_clear) begin
      sc_score_q <= {SCORE_W{1'b0}};
      sc_last_q <= 2'd0;
      sc_last_valid_q <= 1'b0;
    end else if (sc_ref) begin
      if (sc_changed) begin
        sc_score_q <= sc_raised[SCORE_W] ? SCORE_MAX : sc_raised[SCORE_W-1:0];
      end else if (sc_score_q != {SCORE_W{1'b0}}) begin
        sc_score_q <= sc_score_q - {{(SCORE_W - 1) {1'b0}}, 1'b1};
      end
      sc_last_q <= sc_err;
      sc_last_valid_q <= 1'b1;
    end else if (sc_forget) begin
      sc_last_valid_q <= 1'b0;
    end
  end

  assign sc_calm = sc_score_q <= sc_limit;

endmodule
