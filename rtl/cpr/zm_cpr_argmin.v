// Masked argmin over the test phases

module zm_cpr_argmin #(
    parameter NPHASES = 32,
    parameter WIDTH   = 20
) (
    input  wire                       clk,
    input  wire [  NPHASES*WIDTH-1:0] am_sum,
    input  wire [        NPHASES-1:0] am_mask,
    output wire [$clog2(NPHASES)-1:0] am_index
);

  localparam IDX_W = $clog2(NPHASES);
  localparam LEVELS = IDX_W;
  localparam NODE_W = 1 + IDX_W + WIDTH;

  // node: {valid, index, sum}
  wire [NPHASES*NODE_W-1:0] am_level[0:LEVELS];

  genvar phase;
  genvar level;
  genvar node;
  generate
    for (phase = 0; phase < NPHASES; phase = phase + 1) begin : g_leaf
      localparam [IDX_W-1:0] PHASE_INDEX = phase;
      assign am_level[0][phase*NODE_W+:NODE_W] = {
        am_mask[phase], PHASE_INDEX, am_sum[phase*WIDTH+:WIDTH]
      };
    end

    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam NODES = NPHASES >> (level + 1);
      wire [NPHASES*NODE_W-1:0] am_pick;

      // keep the lower index unless the upper one is strictly smaller
      for (node = 0; node < NODES; node = node + 1) begin : g_node
        wire [NODE_W-1:0] am_low = am_level[level][(2*node)*NODE_W+:NODE_W];
        wire [NODE_W-1:0] am_high = am_level[level][(2*node+1)*NODE_W+:NODE_W];
        wire am_take_high = am_high[NODE_W-1] &&
            (!am_low[NODE_W-1] || (am_high[WIDTH-1:0] < am_low[WIDTH-1:0]));
        assign am_pick[node*NODE_W+:NODE_W] = am_take_high ? am_high : am_low;
      end
      if (NODES < NPHASES) begin : g_pad
        assign am_pick[NPHASES*NODE_W-1:NODES*NODE_W] = {(NPHASES - NODES) * NODE_W{1'b0}};
      end

      // register after every second level and after the last
      if ((level % 2 == 1) || (level == LEVELS - 1)) begin : g_reg
        reg [NPHASES*NODE_W-1:0] am_pick_q;
        always @(posedge clk) begin
          am_pick_q <= am_pick;
        end
        assign am_level[level+1] = am_pick_q;
      end else begin : g_comb
        assign am_level[level+1] = am_pick;
      end
    end
  endgenerate

  assign am_index = am_level[LEVELS][WIDTH+:IDX_W];

endmodule
