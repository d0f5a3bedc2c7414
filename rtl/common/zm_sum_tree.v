// Pipelined adder tree

module zm_sum_tree #(
    parameter N = 16,
    parameter IN_W = 16,
    parameter OUT_W = 20
) (
    input  wire                     clk,
    input  wire        [N*IN_W-1:0] tree_in,
    output wire signed [ OUT_W-1:0] tree_sum
);

  localparam LEVELS = (N > 1) ? $clog2(N) : 1;
  localparam WIDTH = 1 << LEVELS;

  // one flat vector per level, level 0 is the sign-extended input
  wire [WIDTH*OUT_W-1:0] tree_level[0:LEVELS];

  genvar lane;
  genvar level;

  generate
    for (lane = 0; lane < WIDTH; lane = lane + 1) begin : g_leaf
      if (lane < N) begin : g_used
        assign tree_level[0][lane*OUT_W+:OUT_W] = {
          {(OUT_W - IN_W) {tree_in[lane*IN_W+IN_W-1]}}, tree_in[lane*IN_W+:IN_W]
        };
      end else begin : g_pad
        assign tree_level[0][lane*OUT_W+:OUT_W] = {OUT_W{1'b0}};
      end
    end

    // add pairs, register after every second level
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam COUNT = WIDTH >> level;
      wire [COUNT*OUT_W-1:0] level_sum;
      for (lane = 0; lane < COUNT; lane = lane + 1) begin : g_add
        assign level_sum[lane*OUT_W+:OUT_W] =
            tree_level[level-1][(2*lane)*OUT_W+:OUT_W] + tree_level[level-1][(2*lane+1)*OUT_W+:OUT_W];
      end
      if ((level % 2 == 0) || (level == LEVELS)) begin : g_reg
        reg [COUNT*OUT_W-1:0] level_q;
        always @(posedge clk) begin
          level_q <= level_sum;
        end
        assign tree_level[level][COUNT*OUT_W-1:0] = level_q;
      end else begin : g_wire
        assign tree_level[level][COUNT*OUT_W-1:0] = level_sum;
      end
      if (COUNT < WIDTH) begin : g_fill
        assign tree_level[level][WIDTH*OUT_W-1:COUNT*OUT_W] = {((WIDTH - COUNT) * OUT_W) {1'b0}};
      end
    end
  endgenerate

  assign tree_sum = tree_level[LEVELS][OUT_W-1:0];

endmodule
