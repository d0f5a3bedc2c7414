// Lane prefix sum

module zm_cpr_prefix #(
    parameter P = 8,
    parameter WIDTH = 20
) (
    input  wire               clk,
    input  wire [P*WIDTH-1:0] pf_in,
    output wire [P*WIDTH-1:0] pf_out
);

  localparam LEVELS = (P > 1) ? $clog2(P) : 1;

  wire [P*WIDTH-1:0] pf_level[0:LEVELS];

  assign pf_level[0] = pf_in;

  genvar level;
  genvar lane;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      wire [P*WIDTH-1:0] pf_sum;

      // add the lane 2^level below, modulo 2^WIDTH
      for (lane = 0; lane < P; lane = lane + 1) begin : g_lane
        if (lane >= (1 << level)) begin : g_add
          assign pf_sum[lane*WIDTH+:WIDTH] =
              pf_level[level][lane*WIDTH+:WIDTH] +
              pf_level[level][(lane-(1<<level))*WIDTH+:WIDTH];
        end else begin : g_pass
          assign pf_sum[lane*WIDTH+:WIDTH] = pf_level[level][lane*WIDTH+:WIDTH];
        end
      end

      // register after every second level and after the last
      if ((level % 2 == 1) || (level == LEVELS - 1)) begin : g_reg
        reg [P*WIDTH-1:0] pf_sum_q;
        always @(posedge clk) begin
          pf_sum_q <= pf_sum;
        end
        assign pf_level[level+1] = pf_sum_q;
      end else begin : g_comb
        assign pf_level[level+1] = pf_sum;
      end
    end
  endgenerate

  assign pf_out = pf_level[LEVELS];

endmodule
