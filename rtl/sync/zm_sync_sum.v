// Pipelined 64-input adder tree

module zm_sync_sum #(
    parameter IN_W  = 11,
    parameter OUT_W = 17
) (
    input  wire                     clk,
    input  wire                     sum_enable,
    input  wire       [64*IN_W-1:0] sum_in,
    output reg signed [  OUT_W-1:0] sum_out
);

  localparam GROUP = 4;
  localparam LEVEL1 = 16;
  localparam LEVEL2 = 4;
  localparam S1_W = IN_W + 2;
  localparam S2_W = IN_W + 4;

  reg signed [S1_W-1:0] sum_leaf_s0[0:63];
  reg signed [S1_W-1:0] sum_s1[0:LEVEL1-1];
  reg signed [S2_W-1:0] sum_s1_ext[0:LEVEL1-1];
  reg signed [S2_W-1:0] sum_s2[0:LEVEL2-1];
  reg signed [OUT_W-1:0] sum_s2_ext[0:LEVEL2-1];
  integer leaf;
  integer node;

  // Size every level to its own growth of two bits, so no adder is wider
  // than the sum it can hold.
  always @(*) begin
    for (leaf = 0; leaf < 64; leaf = leaf + 1) begin
      sum_leaf_s0[leaf] = {{(S1_W - IN_W) {sum_in[leaf*IN_W+IN_W-1]}}, sum_in[leaf*IN_W+:IN_W]};
    end
    for (node = 0; node < LEVEL1; node = node + 1) begin
      sum_s1_ext[node] = {{(S2_W - S1_W) {sum_s1[node][S1_W-1]}}, sum_s1[node]};
    end
    for (node = 0; node < LEVEL2; node = node + 1) begin
      sum_s2_ext[node] = {{(OUT_W - S2_W) {sum_s2[node][S2_W-1]}}, sum_s2[node]};
    end
  end

  // add groups of four inputs
  always @(posedge clk) begin
    if (sum_enable) begin
      for (node = 0; node < LEVEL1; node = node + 1) begin
        sum_s1[node] <= sum_leaf_s0[node*GROUP] + sum_leaf_s0[node*GROUP+1] +
            sum_leaf_s0[node*GROUP+2] + sum_leaf_s0[node*GROUP+3];
      end
    end
  end

  // add groups of four partial sums
  always @(posedge clk) begin
    if (sum_enable) begin
      for (node = 0; node < LEVEL2; node = node + 1) begin
        sum_s2[node] <= sum_s1_ext[node*GROUP] + sum_s1_ext[node*GROUP+1] +
            sum_s1_ext[node*GROUP+2] + sum_s1_ext[node*GROUP+3];
      end
    end
  end

  // add the last four
  always @(posedge clk) begin
    if (sum_enable) begin
      sum_out <= sum_s2_ext[0] + sum_s2_ext[1] + sum_s2_ext[2] + sum_s2_ext[3];
    end
  end

endmodule
