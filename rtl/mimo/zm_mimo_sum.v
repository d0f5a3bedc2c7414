// Three-stage adder tree

module zm_mimo_sum #(
    parameter N = 30,
    parameter IN_W = 28,
    parameter ROUND = 8192
) (
    input  wire                    clk,
    input  wire       [N*IN_W-1:0] sm_in,
    output reg signed [  IN_W+5:0] sm_out
);

  localparam FAN = 4;
  localparam SLOTS = FAN * FAN * FAN;
  localparam GROUPS_1 = FAN * FAN;
  localparam GROUPS_2 = FAN;
  localparam S1_W = IN_W + 2;
  localparam S2_W = IN_W + 4;
  localparam S3_W = IN_W + 6;
  localparam signed [S1_W-1:0] ROUND_TERM = ROUND[S1_W-1:0];

  wire signed [S1_W-1:0] sm_term[0:SLOTS-1];
  reg signed [S1_W-1:0] sm_sum_s1[0:GROUPS_1-1];
  wire signed [S2_W-1:0] sm_wide_s1[0:GROUPS_1-1];
  reg signed [S2_W-1:0] sm_sum_s2[0:GROUPS_2-1];
  wire signed [S3_W-1:0] sm_wide_s2[0:GROUPS_2-1];

  // pad the inputs to the full tree, rounding constant in the first free slot
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_term
      if (slot < N) begin : g_input
        assign sm_term[slot] = {{2{sm_in[slot*IN_W+IN_W-1]}}, sm_in[slot*IN_W+:IN_W]};
      end else if (slot == N) begin : g_round
        assign sm_term[slot] = ROUND_TERM;
      end else begin : g_zero
        assign sm_term[slot] = {S1_W{1'b0}};
      end
    end
    for (slot = 0; slot < GROUPS_1; slot = slot + 1) begin : g_wide_1
      assign sm_wide_s1[slot] = {{2{sm_sum_s1[slot][S1_W-1]}}, sm_sum_s1[slot]};
    end
    for (slot = 0; slot < GROUPS_2; slot = slot + 1) begin : g_wide_2
      assign sm_wide_s2[slot] = {{2{sm_sum_s2[slot][S2_W-1]}}, sm_sum_s2[slot]};
    end
  endgenerate

  integer group;

  // four-input adds, two levels per stage
  always @(posedge clk) begin
    for (group = 0; group < GROUPS_1; group = group + 1) begin
      sm_sum_s1[group] <= (sm_term[FAN*group] + sm_term[FAN*group+1]) +
          (sm_term[FAN*group+2] + sm_term[FAN*group+3]);
    end
    for (group = 0; group < GROUPS_2; group = group + 1) begin
      sm_sum_s2[group] <= (sm_wide_s1[FAN*group] + sm_wide_s1[FAN*group+1]) +
          (sm_wide_s1[FAN*group+2] + sm_wide_s1[FAN*group+3]);
    end
    sm_out <= (sm_wide_s2[0] + sm_wide_s2[1]) + (sm_wide_s2[2] + sm_wide_s2[3]);
  end

endmodule
