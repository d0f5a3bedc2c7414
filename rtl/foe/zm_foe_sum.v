// Pipelined 64-input adder tree

module zm_foe_sum #(
    parameter IN_W  = 11,
    parameter OUT_W = 17
) (
    input  wire                     clk,
    input  wire       [64*IN_W-1:0] sum_in,
    output reg signed [  OUT_W-1:0] sum_out
);

  localparam GROUP = 4;
  localparam LEVEL1 = 16;
  localparam LEVEL2 = 4;

  reg signed [OUT_W-1:0] sum_leaf_s0[0:63];
  reg signed [OUT_W-1:0] sum_s1[0:LEVEL1-1];
  reg signed [OUT_W-1:0] sum_s2[0:LEVEL2-1];
  integer leaf;
  integer node;

  // sign extend the inputs
  always @(*) begin
    for (leaf = 0; leaf < 64; leaf = leaf + 1) begin
      sum_leaf_s0[leaf] = {{(OUT_W - IN_W) {sum_in[leaf*IN_W+IN_W-1]}}, sum_in[leaf*IN_W+:IN_W]};
    end
  end

  // add groups of four inputs
  always @(posedge clk) begin
    for (node = 0; node < LEVEL1; node = node + 1) begin
      sum_s1[node] <= sum_leaf_s0[node*GROUP] + sum_leaf_s0[node*GROUP+1] +
          sum_leaf_s0[node*GROUP+2] + sum_leaf_s0[node*GROUP+3];
    end
  end

  // add groups of four partial sums
  always @(posedge clk) begin
    for (node = 0; node < LEVEL2; node = node + 1) begin
      sum_s2[node] <= sum_s1[node*GROUP] + sum_s1[node*GROUP+1] + sum_s1[node*GROUP+2] +
          sum_s1[node*GROUP+3];
    end
  end

  // add the last four
  always @(posedge clk) begin
    sum_out <= sum_s2[0] + sum_s2[1] + sum_s2[2] + sum_s2[3];
  end

endmodule
