// FIR gradient, block sum and error power

module zm_adapt_grad #(
    parameter NADAPT = 8,
    parameter NTAPS  = 15
) (
    input wire clk,
    input wire rst_n,

    input wire                       gr_valid,
    input wire [                1:0] gr_mode,
    input wire [                3:0] gr_mu,
    input wire                       gr_floor,
    input wire [      NADAPT*12-1:0] gr_fx_re,
    input wire [      NADAPT*12-1:0] gr_fx_im,
    input wire [      NADAPT*12-1:0] gr_fy_re,
    input wire [      NADAPT*12-1:0] gr_fy_im,
    input wire [NADAPT*NTAPS*12-1:0] gr_rx_re,
    input wire [NADAPT*NTAPS*12-1:0] gr_rx_im,
    input wire [NADAPT*NTAPS*12-1:0] gr_ry_re,
    input wire [NADAPT*NTAPS*12-1:0] gr_ry_im,

    input wire        gr_clear,
    input wire [ 2:0] gr_block,
    input wire [15:0] gr_thr,
    input wire [15:0] gr_dd_thr,

    output reg                                                       gr_end,
    output reg  [                                               1:0] gr_end_mode,
    output wire [4*NTAPS*(25+((NADAPT>1)?$clog2(NADAPT) : 0)+4)-1:0] gr_delta_re,
    output wire [4*NTAPS*(25+((NADAPT>1)?$clog2(NADAPT) : 0)+4)-1:0] gr_delta_im,
    output reg  [                                              15:0] gr_power,
    output reg  [                                               7:0] gr_count
);

  localparam SW = 12;
  localparam FILTERS = 4;
  localparam PROD_W = 2 * SW;
  localparam COMB_W = PROD_W + 1;
  localparam LANE_BITS = (NADAPT > 1) ? $clog2(NADAPT) : 0;
  localparam LANE_W = COMB_W + LANE_BITS;
  // Below eight lanes the step shrinks with the lanes, so every P takes the per-symbol step of P = 8.
  localparam STEP_BITS = (LANE_BITS < 3) ? 3 : LANE_BITS;
  // Above eight lanes the RDE step doubles, so the FIR is settled when DD is entered at P = 64.
  localparam [4:0] RDE_BOOST = (NADAPT > 8) ? 5'd1 : 5'd0;
  localparam [1:0] MODE_RDE = 2'd2;
  localparam BLK_W = LANE_W + 4;
  localparam TERMS = 4 * NADAPT;
  localparam SQ_W = PROD_W;
  localparam PW_LANE_W = SQ_W + $clog2(TERMS);
  localparam PW_W = PW_LANE_W + 4;
  localparam PW_LAT = ($clog2(TERMS) + 1) / 2;
  localparam PW_PAD = 3 - PW_LAT;
  localparam STAGES = 4;
  localparam MAX_BLOCK = 4;

  // CMA error power of noiseless 16QAM at its radius, 1.0 = 4096
  localparam [16:0] CMA_FLOOR = 17'd891;

  reg [STAGES-1:0] gr_valid_q;
  reg [2*STAGES-1:0] gr_mode_q;
  reg [4*STAGES-1:0] gr_mu_q;
  reg [STAGES-1:0] gr_floor_q;

  reg [4:0] gr_fill_q;
  reg [1:0] gr_blk_mode_q;
  reg [PW_W-1:0] gr_pw_acc_q;
  reg [TERMS*SQ_W-1:0] gr_sq_s1;

  wire [1:0] gr_mode_s4;
  wire [3:0] gr_mu_s4;
  wire gr_floor_s4;
  wire [PW_LANE_W-1:0] gr_pw_lane;

  wire [2:0] gr_b;
  wire gr_take;
  wire gr_first;
  wire [4:0] gr_fill_next;
  wire gr_last;
  wire [4:0] gr_shift;
  wire [PW_W-1:0] gr_pw_sum;
  wire [PW_W-1:0] gr_pw_scaled;
  wire [15:0] gr_pw_clipped;
  wire [16:0] gr_threshold;
  wire gr_below;

  // beat sideband follows the products
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gr_valid_q <= {STAGES{1'b0}};
    end else begin
      gr_valid_q <= {gr_valid_q[STAGES-2:0], gr_valid};
    end
  end

  always @(posedge clk) begin
    gr_mode_q  <= {gr_mode_q[2*STAGES-3:0], gr_mode};
    gr_mu_q    <= {gr_mu_q[4*STAGES-5:0], gr_mu};
    gr_floor_q <= {gr_floor_q[STAGES-2:0], gr_floor};
  end

  assign gr_mode_s4  = gr_mode_q[2*STAGES-1-:2];
  assign gr_mu_s4    = gr_mu_q[4*STAGES-1-:4];
  assign gr_floor_s4 = gr_floor_q[STAGES-1];

  // one block sum per filter and tap
  genvar filter;
  genvar tap;
  genvar lane;
  generate
    for (filter = 0; filter < FILTERS; filter = filter + 1) begin : g_filter
      for (tap = 0; tap < NTAPS; tap = tap + 1) begin : g_tap
        localparam integer COEF = filter * NTAPS + tap;
        wire [NADAPT*SW-1:0] gr_reg_re;
        wire [NADAPT*SW-1:0] gr_reg_im;

        for (lane = 0; lane < NADAPT; lane = lane + 1) begin : g_lane
          localparam integer SLOT = (lane * NTAPS + tap) * SW;
          assign gr_reg_re[lane*SW+:SW] = (filter % 2 == 0) ? gr_rx_re[SLOT+:SW] : gr_ry_re[SLOT+:SW];
          assign gr_reg_im[lane*SW+:SW] = (filter % 2 == 0) ? gr_rx_im[SLOT+:SW] : gr_ry_im[SLOT+:SW];
        end

        zm_adapt_grad_coef #(
            .NADAPT(NADAPT)
        ) u_coef (
            .clk        (clk),
            .gc_take    (gr_take),
            .gc_first   (gr_first),
            .gc_shift   (gr_shift),
            .gc_err_re  ((filter < 2) ? gr_fx_re : gr_fy_re),
            .gc_err_im  ((filter < 2) ? gr_fx_im : gr_fy_im),
            .gc_reg_re  (gr_reg_re),
            .gc_reg_im  (gr_reg_im),
            .gc_delta_re(gr_delta_re[COEF*BLK_W+:BLK_W]),
            .gc_delta_im(gr_delta_im[COEF*BLK_W+:BLK_W])
        );
      end
    end

    // error power of the beat
    for (lane = 0; lane < NADAPT; lane = lane + 1) begin : g_power
      always @(posedge clk) begin
        gr_sq_s1[(4*lane+0)*SQ_W+:SQ_W] <= square(gr_fx_re[lane*SW+:SW]);
        gr_sq_s1[(4*lane+1)*SQ_W+:SQ_W] <= square(gr_fx_im[lane*SW+:SW]);
        gr_sq_s1[(4*lane+2)*SQ_W+:SQ_W] <= square(gr_fy_re[lane*SW+:SW]);
        gr_sq_s1[(4*lane+3)*SQ_W+:SQ_W] <= square(gr_fy_im[lane*SW+:SW]);
      end
    end
  endgenerate

  // squares are below 2^22, so the signed tree never overflows
  wire signed [PW_LANE_W-1:0] gr_pw_tree;
  zm_sum_tree #(
      .N    (TERMS),
      .IN_W (SQ_W),
      .OUT_W(PW_LANE_W)
  ) u_power_tree (
      .clk     (clk),
      .tree_in (gr_sq_s1),
      .tree_sum(gr_pw_tree)
  );
  zm_delay #(
      .WIDTH(PW_LANE_W),
      .DEPTH(PW_PAD)
  ) u_power_pad (
      .clk   (clk),
      .dl_in (gr_pw_tree),
      .dl_out(gr_pw_lane)
  );

  // block bookkeeping
  assign gr_b = (gr_block > MAX_BLOCK) ? MAX_BLOCK[2:0] : gr_block;
  assign gr_take = gr_valid_q[STAGES-1] && !gr_clear;
  assign gr_first = (gr_fill_q == 5'd0) || (gr_mode_s4 != gr_blk_mode_q);
  assign gr_fill_next = (gr_first ? 5'd0 : gr_fill_q) + 5'd1;
  assign gr_last = gr_fill_next >= (5'd1 << gr_b);
  assign gr_shift = {1'b0, gr_mu_s4} + STEP_BITS[4:0] + {2'b00, gr_b} - 5'd2 -
      ((gr_mode_s4 == MODE_RDE) ? RDE_BOOST : 5'd0);
  assign gr_pw_sum = (gr_first ? {PW_W{1'b0}} : gr_pw_acc_q) + {{(PW_W - PW_LANE_W) {1'b0}}, gr_pw_lane};
  assign gr_pw_scaled = gr_pw_sum >> (LANE_BITS[4:0] + {2'b00, gr_b} + 5'd9);
  assign gr_pw_clipped = (gr_pw_scaled > 65535) ? 16'hFFFF : gr_pw_scaled[15:0];
  // Raise the threshold of a 16QAM CMA error by its noiseless floor, because that floor alone is
  // close to the reset THR and the blocks would rarely stay below it under noise.
  assign gr_threshold = (gr_mode_s4 == 2'd3) ? {1'b0, gr_dd_thr} :
      {1'b0, gr_thr} + (gr_floor_s4 ? CMA_FLOOR : 17'd0);
  assign gr_below = {1'b0, gr_pw_clipped} < gr_threshold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gr_fill_q <= 5'd0;
      gr_blk_mode_q <= 2'd0;
      gr_end <= 1'b0;
      gr_end_mode <= 2'd0;
      gr_power <= 16'd0;
      gr_count <= 8'd0;
      gr_pw_acc_q <= {PW_W{1'b0}};
    end else begin
      gr_end <= gr_take && gr_last;
      if (gr_clear) begin
        gr_fill_q <= 5'd0;
        gr_count  <= 8'd0;
      end else if (gr_take) begin
        gr_blk_mode_q <= gr_mode_s4;
        gr_pw_acc_q <= gr_pw_sum;
        gr_fill_q <= gr_last ? 5'd0 : gr_fill_next;
        if (gr_last) begin
          gr_end_mode <= gr_mode_s4;
          gr_power <= gr_pw_clipped;
          if (!gr_below) begin
            gr_count <= 8'd0;
          end else if (gr_mode_s4 != gr_end_mode) begin
            gr_count <= 8'd1;
          end else if (gr_count != 8'hFF) begin
            gr_count <= gr_count + 8'd1;
          end
        end
      end
    end
  end

  function [SQ_W-1:0] square;
    input signed [SW-1:0] value;
    reg signed [2*SW-1:0] product;
    begin
      product = value * value;
      square  = product[SQ_W-1:0];
    end
  endfunction

endmodule
