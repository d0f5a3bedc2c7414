// Max-log demapper

module zm_demap #(
    parameter P = 64
) (
    input wire clk,
    input wire rst_n,

    input wire cp_valid,
    input wire [P*12-1:0] cp_xi,
    input wire [P*12-1:0] cp_xq,
    input wire [P*12-1:0] cp_yi,
    input wire [P*12-1:0] cp_yq,
    input wire [36+4*P-1:0] cp_tag,

    input wire [ 0:0] cm_pend_format,
    input wire [31:0] cfg_demap_ctrl,
    input wire [ 3:0] seq_state,

    output reg llr_valid,
    output reg llr_sof,
    output reg llr_format,
    output reg [2*P*4*6-1:0] llr_data,
    output reg dm_tok,
    output wire [31:0] dm_sigma_x,
    output wire [31:0] dm_sigma_y
);

  `include "zm_params.vh"
  `include "zm_regs.vh"

  localparam U_W = 14;
  localparam SCALE_W = 16;
  localparam PROD_W = U_W + SCALE_W;
  localparam CORR_W = SCALE_W + 10;
  localparam LLR_SHIFT = 18;
  localparam POW_W = 23;
  localparam SIGMA_W = 24;
  localparam RECIP_W = 16;
  localparam RECIP_FRAC = 28;
  localparam SUM_W = POW_W + 11;
  localparam COUNT_W = 11;
  localparam GAIN_W = ZM_DEMAP_GAIN_W;
  // clocks from an input beat to its reference term, as zm_refpow is built
  localparam TERM_LAT = 5 + (ZM_LANE_W + 1) / 2;
  localparam SHIFT_MIN = 5;
  localparam SHIFT_MAX = 10;
  localparam SCALE_SHIFT = 14;
  localparam GROUP_LANES = 8;
  localparam GROUPS = (P + GROUP_LANES - 1) / GROUP_LANES;
  localparam [SIGMA_W-1:0] SIGMA_INIT = 24'd16384;
  localparam [RECIP_W-1:0] RECIP_INIT = 16'd16384;
  localparam [GAIN_W-1:0] GAIN_INIT = 5'd8;
  localparam [GAIN_W+RECIP_W-1:0] GAIN_RECIP_INIT = GAIN_INIT * RECIP_INIT;
  localparam signed [11:0] QAM_SPLIT = 648;
  localparam [11:0] QAM_FACTOR = 12'd1296;
  localparam [11:0] QPSK_FACTOR = 12'd2896;
  localparam signed [PROD_W-1:0] LLR_ROUND = 1 <<< (LLR_SHIFT - 1);
  localparam signed [PROD_W-1:0] LLR_ROUND_NEG = LLR_ROUND + 1;
  localparam signed [PROD_W-1:0] LLR_HIGH = ZM_LLR_MAX;
  localparam signed [PROD_W-1:0] LLR_LOW = -ZM_LLR_MAX;

  wire [ZM_FMT_W-1:0] dm_format_s0;
  reg dm_valid_s1;
  reg dm_locked_s1;
  reg dm_sof_s1;
  reg dm_tok_s1;
  reg [ZM_FMT_W-1:0] dm_format_s1;
  reg [4*ZM_SYM_BUS-1:0] dm_sym_s1;
  reg [ZM_TAG_W-1:0] dm_tag_s1;
  reg [1:0] dm_valid_q;
  reg [1:0] dm_locked_q;
  reg [1:0] dm_sof_q;
  reg [1:0] dm_tok_q;
  reg [1:0] dm_format_q;
  reg [SCALE_W-1:0] dm_scale_s2[0:1][0:GROUPS-1];
  reg [CORR_W-1:0] dm_corr_s2[0:1][0:GROUPS-1];
  reg [GROUPS-1:0] dm_qam_s2;
  reg signed [PROD_W-1:0] dm_bias_high_s3[0:1][0:GROUPS-1];
  reg signed [PROD_W-1:0] dm_bias_low_s3[0:1][0:GROUPS-1];
  reg signed [PROD_W-1:0] dm_bias_neg_s3[0:1][0:GROUPS-1];
  reg [GROUPS-1:0] dm_qam_s3;

  // noise variance state
  wire dm_term_valid;
  wire [POW_W-1:0] dm_term_x;
  wire [POW_W-1:0] dm_term_y;
  wire dm_counting;
  reg [TERM_LAT-1:0] dm_counting_q;
  wire dm_acquiring;
  reg [3:0] dm_shift_q;
  reg [GAIN_W-1:0] dm_gain_q;
  reg [COUNT_W-1:0] dm_count_q;
  reg [SUM_W-1:0] dm_sum_x_q;
  reg [SUM_W-1:0] dm_sum_y_q;
  reg [SIGMA_W-1:0] dm_sigma_x_q;
  reg [SIGMA_W-1:0] dm_sigma_y_q;
  reg dm_rc_start_q;
  wire [SUM_W-1:0] dm_sum_x_next;
  wire [SUM_W-1:0] dm_sum_y_next;
  wire [COUNT_W-1:0] dm_count_next;
  wire [COUNT_W-1:0] dm_block_len;
  wire dm_block_stale;
  wire dm_block_end;
  wire dm_rc_busy_x;
  wire dm_rc_busy_y;
  wire dm_rc_done_x;
  wire dm_rc_done_y;
  wire [RECIP_W-1:0] dm_rc_dout_x;
  wire [RECIP_W-1:0] dm_rc_dout_y;
  reg [RECIP_W-1:0] dm_recip_x_q;
  reg [RECIP_W-1:0] dm_recip_y_q;
  reg [SCALE_W-1:0] dm_scale_q[0:1][0:1];
  integer pol;
  integer group;

  // committed format
  zm_commit_stage #(
      .WIDTH(ZM_FMT_W),
      .LAT(0),
      .RESET_VALUE(ZM_RST_FORMAT)
  ) u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .cs_valid(cp_valid),
      .cs_tok(cp_tag[ZM_TAG_TOK]),
      .cs_pend(cm_pend_format),
      .cs_value(dm_format_s0)
  );

  // register the input beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_valid_s1 <= 1'b0;
      dm_locked_s1 <= 1'b0;
      dm_sof_s1 <= 1'b0;
      dm_tok_s1 <= 1'b0;
      dm_format_s1 <= ZM_RST_FORMAT;
    end else begin
      dm_valid_s1 <= cp_valid;
      dm_locked_s1 <= (seq_state == ZM_SEQ_LOCKED);
      dm_sof_s1 <= cp_tag[ZM_TAG_SOF];
      dm_tok_s1 <= cp_tag[ZM_TAG_TOK];
      dm_format_s1 <= dm_format_s0;
    end
  end

  always @(posedge clk) begin
    dm_sym_s1 <= {cp_yq, cp_yi, cp_xq, cp_xi};
    dm_tag_s1 <= cp_tag;
  end

  // carry the beat flags to the output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_valid_q <= 2'd0;
      dm_locked_q <= 2'd0;
      dm_sof_q <= 2'd0;
      dm_tok_q <= 2'd0;
      dm_format_q <= 2'd0;
    end else begin
      dm_valid_q <= {dm_valid_q[0], dm_valid_s1};
      dm_locked_q <= {dm_locked_q[0], dm_locked_s1};
      dm_sof_q <= {dm_sof_q[0], dm_sof_s1};
      dm_tok_q <= {dm_tok_q[0], dm_tok_s1};
      dm_format_q <= {dm_format_q[0], dm_format_s1[0]};
    end
  end

  // output flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid <= 1'b0;
      llr_sof <= 1'b0;
      llr_format <= ZM_RST_FORMAT;
      dm_tok <= 1'b0;
    end else begin
      llr_valid <= dm_valid_q[1] && dm_locked_q[1];
      llr_sof <= dm_valid_q[1] && dm_locked_q[1] && dm_sof_q[1];
      llr_format <= dm_format_q[1];
      dm_tok <= dm_valid_q[1] && dm_tok_q[1];
    end
  end

  // pick the scale per lane group for the beat's format
  always @(posedge clk) begin
    for (pol = 0; pol < 2; pol = pol + 1) begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        dm_scale_s2[pol][group] <= dm_scale_q[pol][dm_format_s1[0]];
        dm_corr_s2[pol][group]  <= level_scale(dm_scale_q[pol][dm_format_s1[0]]);
      end
    end
    dm_qam_s2 <= {GROUPS{dm_format_s1[0] == ZM_FMT_16QAM}};
  end

  // Fold the rounding constant and the 16QAM level offset into one addend
  // per case, so that each LLR takes a single add after its product.
  always @(posedge clk) begin
    for (pol = 0; pol < 2; pol = pol + 1) begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        dm_bias_high_s3[pol][group] <= LLR_ROUND - $signed(
            {{(PROD_W - CORR_W) {1'b0}}, dm_corr_s2[pol][group]}
        );
        dm_bias_low_s3[pol][group] <= LLR_ROUND + $signed(
            {{(PROD_W - CORR_W) {1'b0}}, dm_corr_s2[pol][group]}
        );
        dm_bias_neg_s3[pol][group] <= LLR_ROUND_NEG - $signed(
            {{(PROD_W - CORR_W) {1'b0}}, dm_corr_s2[pol][group]}
        );
      end
    end
    dm_qam_s3 <= dm_qam_s2;
  end

  genvar gpol;
  genvar lane;
  genvar dim;
  generate
    for (gpol = 0; gpol < 2; gpol = gpol + 1) begin : g_pol
      for (lane = 0; lane < P; lane = lane + 1) begin : g_lane
        localparam GROUP = lane / GROUP_LANES;
        wire [ZM_LLR_W-1:0] dm_sign_llr [0:1];
        wire [ZM_LLR_W-1:0] dm_level_llr[0:1];

        for (dim = 0; dim < 2; dim = dim + 1) begin : g_dim
          wire signed [11:0] dm_in = dm_sym_s1[(2*gpol+dim)*ZM_SYM_BUS+lane*12+:12];
          reg signed [11:0] dm_y_s2;
          reg dm_high_s2;
          reg dm_low_s2;
          reg dm_neg_s2;
          reg signed [PROD_W-1:0] dm_prod_s3;
          reg dm_high_s3;
          reg dm_low_s3;
          reg dm_neg_s3;
          wire signed [PROD_W-1:0] dm_sign_sum;
          wire signed [PROD_W-1:0] dm_level_sum;

          // classify the dimension against the 16QAM decision levels
          always @(posedge clk) begin
            dm_y_s2 <= dm_in;
            dm_high_s2 <= (dm_format_s1[0] == ZM_FMT_16QAM) && (dm_in > QAM_SPLIT);
            dm_low_s2 <= (dm_format_s1[0] == ZM_FMT_16QAM) && (dm_in < -QAM_SPLIT);
            dm_neg_s2 <= dm_in[11];
          end

          // scale the dimension
          always @(posedge clk) begin
            dm_prod_s3 <= dm_y_s2 * $signed({1'b0, dm_scale_s2[gpol][GROUP]});
            dm_high_s3 <= dm_high_s2;
            dm_low_s3  <= dm_low_s2;
            dm_neg_s3  <= dm_neg_s2;
          end

          // The sign bit takes y, 2y - 648 or 2y + 648 and the level bit
          // |y| - 648. A negative y uses ~(y*W), and its missing one is in the bias.
          assign dm_sign_sum = ((dm_high_s3 || dm_low_s3) ? (dm_prod_s3 <<< 1) : dm_prod_s3) +
              (dm_high_s3 ? dm_bias_high_s3[gpol][GROUP] :
               dm_low_s3 ? dm_bias_low_s3[gpol][GROUP] : LLR_ROUND);
          assign dm_level_sum = (dm_neg_s3 ? ~dm_prod_s3 : dm_prod_s3) +
              (dm_neg_s3 ? dm_bias_neg_s3[gpol][GROUP] : dm_bias_high_s3[gpol][GROUP]);

          assign dm_sign_llr[dim] = saturate_llr(dm_sign_sum >>> LLR_SHIFT);
          assign dm_level_llr[dim] = saturate_llr(dm_level_sum >>> LLR_SHIFT);
        end

        // place the bits of the beat's format
        always @(posedge clk) begin
          if (dm_qam_s3[GROUP]) begin
            llr_data[(gpol*P+lane)*4*ZM_LLR_W+:4*ZM_LLR_W] <= {
              dm_level_llr[1], dm_sign_llr[1], dm_level_llr[0], dm_sign_llr[0]
            };
          end else begin
            llr_data[(gpol*P+lane)*4*ZM_LLR_W+:4*ZM_LLR_W] <= {
              {2 * ZM_LLR_W{1'b0}}, dm_sign_llr[1], dm_sign_llr[0]
            };
          end
        end
      end
    end
  endgenerate

  // Feed the pilots alone. A training is judged only after its beats
  // have entered demap, so a corrupted one must not scale the LLRs.
  zm_refpow #(
      .P(P)
  ) u_refpow (
      .clk(clk),
      .rst_n(rst_n),
      .rp_xi(dm_sym_s1[0*ZM_SYM_BUS+:ZM_SYM_BUS]),
      .rp_xq(dm_sym_s1[1*ZM_SYM_BUS+:ZM_SYM_BUS]),
      .rp_yi(dm_sym_s1[2*ZM_SYM_BUS+:ZM_SYM_BUS]),
      .rp_yq(dm_sym_s1[3*ZM_SYM_BUS+:ZM_SYM_BUS]),
      .rp_valid(dm_valid_s1),
      .rp_trn(1'b0),
      .rp_plt(dm_tag_s1[ZM_TAG_PLT]),
      .rp_ref_x({{(2 * P - 2) {1'b0}}, dm_tag_s1[ZM_TAG_REFX+:2]}),
      .rp_ref_y({{(2 * P - 2) {1'b0}}, dm_tag_s1[ZM_TAG_REFY+:2]}),
      .rp_format(dm_format_s1[0]),
      .rp_term_valid(dm_term_valid),
      .rp_term_x(dm_term_x),
      .rp_term_y(dm_term_y)
  );

  // Delay the counting state to the term of the beat, so a reference beat
  // counts by the state in the clock it entered.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_counting_q <= {TERM_LAT{1'b0}};
    end else begin
      dm_counting_q <= {
        dm_counting_q[TERM_LAT-2:0], (seq_state == ZM_SEQ_DD) || (seq_state == ZM_SEQ_LOCKED)
      };
    end
  end

  assign dm_counting  = dm_counting_q[TERM_LAT-1];

  // Drop the estimate in every state outside DD and LOCKED, so a relock
  // never scales its LLRs by pilots that were garbled before the restart.
  assign dm_acquiring = (seq_state != ZM_SEQ_DD) && (seq_state != ZM_SEQ_LOCKED);

  // hold the block length and gain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_shift_q <= 4'd6;
      dm_gain_q  <= GAIN_INIT;
    end else begin
      dm_shift_q <= clamp_shift(cfg_demap_ctrl[ZM_DEMAP_SIGMA_SHIFT+:ZM_DEMAP_SIGMA_SHIFT_W]);
      dm_gain_q  <= cfg_demap_ctrl[ZM_DEMAP_GAIN+:ZM_DEMAP_GAIN_W];
    end
  end

  // A block that already holds the length, because the length was lowered,
  // is dropped without an estimate, and the next reference beat starts a
  // new one.
  assign dm_block_len = {{(COUNT_W - 1) {1'b0}}, 1'b1} << dm_shift_q;
  assign dm_block_stale = (dm_count_q >= dm_block_len);
  assign dm_sum_x_next = (dm_block_stale ? {SUM_W{1'b0}} : dm_sum_x_q) +
      {{(SUM_W - POW_W) {1'b0}}, dm_term_x};
  assign dm_sum_y_next = (dm_block_stale ? {SUM_W{1'b0}} : dm_sum_y_q) +
      {{(SUM_W - POW_W) {1'b0}}, dm_term_y};
  assign dm_count_next = (dm_block_stale ? {COUNT_W{1'b0}} : dm_count_q) + 1'b1;
  assign dm_block_end = dm_term_valid && dm_counting && (dm_count_next == dm_block_len);

  // average the error power over a block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_count_q <= {COUNT_W{1'b0}};
      dm_sum_x_q <= {SUM_W{1'b0}};
      dm_sum_y_q <= {SUM_W{1'b0}};
      dm_sigma_x_q <= SIGMA_INIT;
      dm_sigma_y_q <= SIGMA_INIT;
      dm_rc_start_q <= 1'b0;
    end else begin
      dm_rc_start_q <= dm_block_end && !dm_acquiring;
      if (!dm_counting) begin
        dm_count_q <= {COUNT_W{1'b0}};
        dm_sum_x_q <= {SUM_W{1'b0}};
        dm_sum_y_q <= {SUM_W{1'b0}};
      end else if (dm_block_end) begin
        dm_count_q <= {COUNT_W{1'b0}};
        dm_sum_x_q <= {SUM_W{1'b0}};
        dm_sum_y_q <= {SUM_W{1'b0}};
      end else if (dm_term_valid) begin
        dm_count_q <= dm_count_next;
        dm_sum_x_q <= dm_sum_x_next;
        dm_sum_y_q <= dm_sum_y_next;
      end
      if (dm_acquiring) begin
        dm_sigma_x_q <= SIGMA_INIT;
        dm_sigma_y_q <= SIGMA_INIT;
      end else if (dm_block_end) begin
        dm_sigma_x_q <= block_mean(dm_sum_x_next, dm_shift_q);
        dm_sigma_y_q <= block_mean(dm_sum_y_next, dm_shift_q);
      end
    end
  end

  assign dm_sigma_x = {{(32 - SIGMA_W) {1'b0}}, dm_sigma_x_q};
  assign dm_sigma_y = {{(32 - SIGMA_W) {1'b0}}, dm_sigma_y_q};

  // reciprocal of each variance
  zm_recip #(
      .IN_W (SIGMA_W),
      .OUT_W(RECIP_W),
      .FRAC (RECIP_FRAC)
  ) u_recip_x (
      .clk(clk),
      .rst_n(rst_n),
      .rc_start(dm_rc_start_q),
      .rc_din(dm_sigma_x_q),
      .rc_busy(dm_rc_busy_x),
      .rc_done(dm_rc_done_x),
      .rc_dout(dm_rc_dout_x)
  );

  zm_recip #(
      .IN_W (SIGMA_W),
      .OUT_W(RECIP_W),
      .FRAC (RECIP_FRAC)
  ) u_recip_y (
      .clk(clk),
      .rst_n(rst_n),
      .rc_start(dm_rc_start_q),
      .rc_din(dm_sigma_y_q),
      .rc_busy(dm_rc_busy_y),
      .rc_done(dm_rc_done_y),
      .rc_dout(dm_rc_dout_y)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dm_recip_x_q <= RECIP_INIT;
      dm_recip_y_q <= RECIP_INIT;
    end else if (dm_acquiring) begin
      dm_recip_x_q <= RECIP_INIT;
      dm_recip_y_q <= RECIP_INIT;
    end else begin
      if (dm_rc_done_x) begin
        dm_recip_x_q <= dm_rc_dout_x;
      end
      if (dm_rc_done_y) begin
        dm_recip_y_q <= dm_rc_dout_y;
      end
    end
  end

  // scales of both formats, three stages from the reciprocal
  reg [GAIN_W+RECIP_W-1:0] dm_gain_recip_q[0:1];
  reg [GAIN_W+RECIP_W+12-1:0] dm_product_q[0:1][0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (pol = 0; pol < 2; pol = pol + 1) begin
        dm_gain_recip_q[pol] <= GAIN_RECIP_INIT;
        dm_product_q[pol][ZM_FMT_QPSK] <= GAIN_RECIP_INIT * QPSK_FACTOR;
        dm_product_q[pol][ZM_FMT_16QAM] <= GAIN_RECIP_INIT * QAM_FACTOR;
        dm_scale_q[pol][ZM_FMT_QPSK] <= round_scale(GAIN_RECIP_INIT * QPSK_FACTOR);
        dm_scale_q[pol][ZM_FMT_16QAM] <= round_scale(GAIN_RECIP_INIT * QAM_FACTOR);
      end
    end else begin
      dm_gain_recip_q[0] <= dm_gain_q * dm_recip_x_q;
      dm_gain_recip_q[1] <= dm_gain_q * dm_recip_y_q;
      for (pol = 0; pol < 2; pol = pol + 1) begin
        dm_product_q[pol][ZM_FMT_QPSK] <= dm_gain_recip_q[pol] * QPSK_FACTOR;
        dm_product_q[pol][ZM_FMT_16QAM] <= dm_gain_recip_q[pol] * QAM_FACTOR;
        dm_scale_q[pol][ZM_FMT_QPSK] <= round_scale(dm_product_q[pol][ZM_FMT_QPSK]);
        dm_scale_q[pol][ZM_FMT_16QAM] <= round_scale(dm_product_q[pol][ZM_FMT_16QAM]);
      end
    end
  end

  function automatic [CORR_W-1:0] level_scale;
    input [SCALE_W-1:0] scale;
    begin
      level_scale = ({1'b0, scale, 9'd0} + {3'd0, scale, 7'd0}) + {7'd0, scale, 3'd0};
    end
  endfunction

  function automatic [ZM_LLR_W-1:0] saturate_llr;
    input signed [PROD_W-1:0] value;
    begin
      if (value > LLR_HIGH) begin
        saturate_llr = LLR_HIGH[ZM_LLR_W-1:0];
      end else if (value < LLR_LOW) begin
        saturate_llr = LLR_LOW[ZM_LLR_W-1:0];
      end else begin
        saturate_llr = value[ZM_LLR_W-1:0];
      end
    end
  endfunction

  function automatic [3:0] clamp_shift;
    input [3:0] value;
    begin
      if (value < SHIFT_MIN) begin
        clamp_shift = SHIFT_MIN;
      end else if (value > SHIFT_MAX) begin
        clamp_shift = SHIFT_MAX;
      end else begin
        clamp_shift = value;
      end
    end
  endfunction

  function automatic [SIGMA_W-1:0] block_mean;
    input [SUM_W-1:0] sum;
    input [3:0] shift;
    reg [SUM_W-1:0] mean;
    begin
      mean = sum >> shift;
      block_mean = (|mean[SUM_W-1:SIGMA_W]) ? {SIGMA_W{1'b1}} : mean[SIGMA_W-1:0];
    end
  endfunction

  function automatic [SCALE_W-1:0] round_scale;
    input [GAIN_W+RECIP_W+12-1:0] product;
    reg [GAIN_W+RECIP_W+12-1:0] rounded;
    begin
      rounded = (product + (1 << (SCALE_SHIFT - 1))) >> SCALE_SHIFT;
      round_scale = (|rounded[GAIN_W+RECIP_W+12-1:SCALE_W]) ? {SCALE_W{1'b1}} : rounded[SCALE_W-1:0];
    end
  endfunction

endmodule
