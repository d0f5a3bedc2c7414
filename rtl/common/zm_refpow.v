// Reference symbol error power

module zm_refpow #(
    parameter P = 8
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            rp_valid,
    input  wire [P*12-1:0] rp_xi,
    input  wire [P*12-1:0] rp_xq,
    input  wire [P*12-1:0] rp_yi,
    input  wire [P*12-1:0] rp_yq,
    input  wire            rp_trn,
    input  wire            rp_plt,
    input  wire [ P*2-1:0] rp_ref_x,
    input  wire [ P*2-1:0] rp_ref_y,
    input  wire            rp_format,
    output reg             rp_term_valid,
    output reg  [    22:0] rp_term_x,
    output reg  [    22:0] rp_term_y
);

  `include "zm_params.vh"
  `include "zm_regs.vh"

  localparam POW_W = 23;
  localparam SQ_W = 22;
  localparam LEVELS = ZM_LANE_W;
  localparam TREE_LAT = (LEVELS + 1) / 2;
  localparam LAT = 3 + TREE_LAT;
  localparam TOTAL_W = POW_W + LEVELS;
  localparam signed [13:0] QAM_CORNER = 972;
  localparam signed [13:0] QPSK_CORNER = 724;
  localparam signed [13:0] ERR_MAX = 2047;
  localparam signed [13:0] ERR_MIN = -2047;

  reg [LAT-1:0] rp_trn_q;
  reg [LAT-1:0] rp_ref_q;
  wire [TOTAL_W-1:0] rp_total[0:1];
  wire [POW_W-1:0] rp_first[0:1];
  integer stage;

  // follow the beat kind through the pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_trn_q <= {LAT{1'b0}};
      rp_ref_q <= {LAT{1'b0}};
    end else begin
      rp_trn_q[0] <= rp_trn;
      rp_ref_q[0] <= rp_valid && (rp_trn || rp_plt);
      for (stage = 1; stage < LAT; stage = stage + 1) begin
        rp_trn_q[stage] <= rp_trn_q[stage-1];
        rp_ref_q[stage] <= rp_ref_q[stage-1];
      end
    end
  end

  genvar pol;
  genvar lane;
  genvar level;
  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
      wire [P*12-1:0] rp_in_i = (pol == 0) ? rp_xi : rp_yi;
      wire [P*12-1:0] rp_in_q = (pol == 0) ? rp_xq : rp_yq;
      wire [P*2-1:0] rp_signs = (pol == 0) ? rp_ref_x : rp_ref_y;
      wire [POW_W-1:0] rp_lane0_s3;
      wire [P*TOTAL_W-1:0] rp_tree[0:LEVELS];

      for (lane = 0; lane < P; lane = lane + 1) begin : g_lane
        reg [10:0] rp_err_i_s1;
        reg [10:0] rp_err_q_s1;
        reg [SQ_W-1:0] rp_sq_i_s2;
        reg [SQ_W-1:0] rp_sq_q_s2;
        reg [POW_W-1:0] rp_pow_s3;

        // error magnitude against the corner reference
        always @(posedge clk) begin
          rp_err_i_s1 <= ref_error(rp_in_i[lane*12+:12], rp_signs[2*lane], rp_format);
          rp_err_q_s1 <= ref_error(rp_in_q[lane*12+:12], rp_signs[2*lane+1], rp_format);
        end

        // square each dimension
        always @(posedge clk) begin
          rp_sq_i_s2 <= rp_err_i_s1 * rp_err_i_s1;
          rp_sq_q_s2 <= rp_err_q_s1 * rp_err_q_s1;
        end

        // error power of the symbol
        always @(posedge clk) begin
          rp_pow_s3 <= {1'b0, rp_sq_i_s2} + {1'b0, rp_sq_q_s2};
        end

        if (lane == 0) begin : g_first
          assign rp_lane0_s3 = rp_pow_s3;
        end
        assign rp_tree[0][lane*TOTAL_W+:TOTAL_W] = {{LEVELS{1'b0}}, rp_pow_s3};
      end

      // add the lanes, two levels per stage
      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        localparam NODES = P >> (level + 1);
        wire [P*TOTAL_W-1:0] rp_sum;

        for (lane = 0; lane < NODES; lane = lane + 1) begin : g_node
          assign rp_sum[lane*TOTAL_W+:TOTAL_W] =
              rp_tree[level][(2*lane)*TOTAL_W+:TOTAL_W] +
              rp_tree[level][(2*lane+1)*TOTAL_W+:TOTAL_W];
        end
        assign rp_sum[P*TOTAL_W-1:NODES*TOTAL_W] = {(P - NODES) * TOTAL_W{1'b0}};

        if ((level % 2 == 1) || (level == LEVELS - 1)) begin : g_reg
          reg [P*TOTAL_W-1:0] rp_sum_q;
          always @(posedge clk) begin
            rp_sum_q <= rp_sum;
          end
          assign rp_tree[level+1] = rp_sum_q;
        end else begin : g_comb
          assign rp_tree[level+1] = rp_sum;
        end
      end

      // carry lane 0 beside the tree
      zm_delay #(
          .WIDTH(POW_W),
          .DEPTH(TREE_LAT)
      ) u_first (
          .clk(clk),
          .dl_in(rp_lane0_s3),
          .dl_out(rp_first[pol])
      );

      assign rp_total[pol] = rp_tree[LEVELS][TOTAL_W-1:0];
    end
  endgenerate

  // pick the term of the beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_term_valid <= 1'b0;
    end else begin
      rp_term_valid <= rp_ref_q[LAT-1];
    end
  end

  always @(posedge clk) begin
    rp_term_x <= rp_trn_q[LAT-1] ? rp_total[0][LEVELS+:POW_W] : rp_first[0];
    rp_term_y <= rp_trn_q[LAT-1] ? rp_total[1][LEVELS+:POW_W] : rp_first[1];
  end

  function automatic [10:0] ref_error;
    input [11:0] value;
    input negative;
    input format;
    reg signed [13:0] corner;
    reg signed [13:0] diff;
    begin
      corner = (format == ZM_FMT_16QAM) ? QAM_CORNER : QPSK_CORNER;
      if (negative) begin
        corner = -corner;
      end
      diff = {{2{value[11]}}, value} - corner;
      if (diff > ERR_MAX) begin
        ref_error = 11'd2047;
      end else if (diff < ERR_MIN) begin
        ref_error = 11'd2047;
      end else if (diff[13]) begin
        ref_error = 11'd0 - diff[10:0];
      end else begin
        ref_error = diff[10:0];
      end
    end
  endfunction

endmodule
