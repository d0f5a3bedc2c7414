// Frame synchronization

module zm_sync #(
    parameter P = 64
) (
    clk,
    rst_n,
    mi_valid,
    mi_xi,
    mi_xq,
    mi_yi,
    mi_yq,
    mi_tag,
    mi_shift,
    cp_valid,
    cp_xi,
    cp_xq,
    cp_yi,
    cp_yq,
    cp_tag,
    cfg_sync_ctrl,
    cfg_sync_seed_x,
    cfg_sync_seed_y,
    seq_state,
    seq_clear,
    sy_valid,
    sy_xi,
    sy_xq,
    sy_yi,
    sy_yq,
    sy_tag,
    sy_shift,
    sy_shift_req,
    sy_swap_req,
    sy_yshift,
    sy_yshift_req,
    sy_corr_valid,
    sy_corr_re,
    sy_corr_im,
    sy_quad_x,
    sy_quad_y,
    sy_quad_valid,
    sy_found,
    sy_frame_ok,
    sy_frame_miss,
    sy_rebase,
    sy_status,
    sy_misses
);

  `include "zm_params.vh"
  `include "zm_regs.vh"
  `include "zm_sync_defs.vh"

  localparam BEAT_W = $clog2(ZM_BEATS_SF);
  localparam BLK_BEATS = ZM_BLK_LEN / P;
  localparam BLK_SHIFT = $clog2(BLK_BEATS);
  localparam BLK_W = BEAT_W - BLK_SHIFT;
  localparam HOLD_BEATS = (68 + P - 1) / P;
  localparam LANE_IDX_W = 6;
  localparam [ZM_SYNC_WAIT_W-1:0] HOLD_WAIT = HOLD_BEATS[ZM_SYNC_WAIT_W-1:0];
  localparam [ZM_SYNC_POS_W-1:0] LAST_TERM = ZM_SYNC_TERMS;

  input wire clk;
  input wire rst_n;
  input wire mi_valid;
  input wire [ZM_SYM_BUS-1:0] mi_xi;
  input wire [ZM_SYM_BUS-1:0] mi_xq;
  input wire [ZM_SYM_BUS-1:0] mi_yi;
  input wire [ZM_SYM_BUS-1:0] mi_yq;
  input wire [ZM_TAG_W-1:0] mi_tag;
  input wire [ZM_LANE_W-1:0] mi_shift;
  input wire cp_valid;
  input wire [ZM_SYM_BUS-1:0] cp_xi;
  input wire [ZM_SYM_BUS-1:0] cp_xq;
  input wire [ZM_SYM_BUS-1:0] cp_yi;
  input wire [ZM_SYM_BUS-1:0] cp_yq;
  input wire [ZM_TAG_W-1:0] cp_tag;
  input wire [31:0] cfg_sync_ctrl;
  input wire [31:0] cfg_sync_seed_x;
  input wire [31:0] cfg_sync_seed_y;
  input wire [ZM_SEQ_W-1:0] seq_state;
  input wire seq_clear;
  output reg sy_valid;
  output reg [ZM_SYM_BUS-1:0] sy_xi;
  output reg [ZM_SYM_BUS-1:0] sy_xq;
  output reg [ZM_SYM_BUS-1:0] sy_yi;
  output reg [ZM_SYM_BUS-1:0] sy_yq;
  output reg [ZM_TAG_W-1:0] sy_tag;
  output reg [ZM_LANE_W-1:0] sy_shift;
  output reg sy_shift_req;
  output reg sy_swap_req;
  output reg [ZM_SYNC_YSHIFT_W-1:0] sy_yshift;
  output reg sy_yshift_req;
  output reg sy_corr_valid;
  output wire [31:0] sy_corr_re;
  output wire [31:0] sy_corr_im;
  output wire [1:0] sy_quad_x;
  output wire [1:0] sy_quad_y;
  output wire sy_quad_valid;
  output wire sy_found;
  output wire sy_frame_ok;
  output wire sy_frame_miss;
  output reg sy_rebase;
  output wire [31:0] sy_status;
  output reg [31:0] sy_misses;

  // configuration
  wire [ZM_SYNC_TH_W-1:0] sy_thresh;
  wire sy_yalign_en;
  wire sy_swap_en;
  wire [ZM_SYNC_AGREE_W-1:0] sy_agree;

  // reference bits of one superframe
  wire [ZM_SYNC_REF_BITS-1:0] sy_ref_x_bits;
  wire [ZM_SYNC_REF_BITS-1:0] sy_ref_y_bits;
  reg [ZM_SYNC_REF_BITS-1:0] sy_ref_x_q;
  reg [ZM_SYNC_REF_BITS-1:0] sy_ref_y_q;

  // flywheel counter
  reg [ZM_SF_W-1:0] sy_cnt_sf_q;
  reg [BEAT_W-1:0] sy_cnt_beat_q;
  wire [BEAT_W-1:0] sy_beat_next;
  wire [BEAT_W-1:0] sy_beat_now;
  wire [ZM_SF_W-1:0] sy_sf_now;
  wire sy_rebase_now;
  wire [BLK_W-1:0] sy_blk_now;
  wire sy_trn_now;
  wire sy_plt_now;
  wire sy_sof_now;
  reg [2*P-1:0] sy_refx_now;
  reg [2*P-1:0] sy_refy_now;

  // search
  reg [ZM_SYNC_STATE_W-1:0] sy_state;
  reg sy_found_q;
  reg [ZM_SEQ_W-1:0] sy_seq_prev;
  wire sy_frame_entry;
  reg [ZM_SYNC_WAIT_W-1:0] sy_wait;
  reg [ZM_SYNC_PAIRS-1:0] sy_kept;
  reg [ZM_SYNC_MAG_W-1:0] sy_kept_mag[0:ZM_SYNC_PAIRS-1];
  reg [ZM_SYNC_POS_W-1:0] sy_kept_pos[0:ZM_SYNC_PAIRS-1];
  reg [ZM_SYNC_C_W-1:0] sy_kept_re[0:ZM_SYNC_PAIRS-1];
  reg [ZM_SYNC_C_W-1:0] sy_kept_im[0:ZM_SYNC_PAIRS-1];
  reg [ZM_SYNC_PAIRS-1:0] sy_kept_sum;
  wire [ZM_SYNC_POS_W-1:0] sy_cand_pos[0:ZM_SYNC_PAIRS-1];
  wire [ZM_SYNC_PAIRS-1:0] sy_better;
  reg [1:0] sy_win;
  wire [1:0] sy_win_low;
  wire [1:0] sy_win_high;
  wire [1:0] sy_win_pick;
  wire [ZM_SYNC_POS_W-1:0] sy_pos_x;
  wire [ZM_SYNC_POS_W-1:0] sy_pos_y;
  wire [ZM_SYNC_POS_W-1:0] sy_yshift_full;
  wire sy_yshift_small;
  wire sy_order_yshift;
  wire [ZM_SYNC_POS_W-1:0] sy_win_pos;
  wire [ZM_LANE_W:0] sy_shift_sum;
  reg [BEAT_W-1:0] sy_base;
  reg sy_swapped;
  reg sy_shift_pending;
  reg [ZM_SYNC_C_W-1:0] sy_corr_re_q;
  reg [ZM_SYNC_C_W-1:0] sy_corr_im_q;
  wire sy_quad_done;
  wire sy_searching;
  reg sy_searching_q;

  // correlator outputs
  wire sy_cr_valid;
  wire [BEAT_W-1:0] sy_cr_beat;
  wire [ZM_SYNC_PAIRS-1:0] sy_cr_found;
  wire [ZM_SYNC_PAIRS*ZM_SYNC_MAG_W-1:0] sy_cr_mag;
  wire [ZM_SYNC_PAIRS*LANE_IDX_W-1:0] sy_cr_lane;
  wire [1:0] sy_cr_sum_pair;
  wire [ZM_SYNC_C_W-1:0] sy_cr_re;
  wire [ZM_SYNC_C_W-1:0] sy_cr_im;

  integer pair;

  assign sy_thresh = cfg_sync_ctrl[ZM_SYNC_CTRL_THRESH+:ZM_SYNC_TH_W];
  assign sy_yalign_en = cfg_sync_ctrl[ZM_SYNC_CTRL_YALIGN];
  assign sy_swap_en = cfg_sync_ctrl[ZM_SYNC_CTRL_SWAP];
  assign sy_agree = cfg_sync_ctrl[ZM_SYNC_CTRL_AGREE+:ZM_SYNC_AGREE_W];

  // expand both seeds into training and pilot bits
  zm_lfsr #(
      .NBITS(ZM_SYNC_REF_BITS)
  ) u_lfsr_x (
      .lfsr_state(cfg_sync_seed_x[ZM_LFSR_W-1:0]),
      .lfsr_bits (sy_ref_x_bits),
      .lfsr_next ()
  );

  zm_lfsr #(
      .NBITS(ZM_SYNC_REF_BITS)
  ) u_lfsr_y (
      .lfsr_state(cfg_sync_seed_y[ZM_LFSR_W-1:0]),
      .lfsr_bits (sy_ref_y_bits),
      .lfsr_next ()
  );

  // The reference register has no reset and loads in every clock, also
  // during reset, so the first tagged beat after reset carries the seed's
  // references rather than zeros.
  always @(posedge clk) begin
    sy_ref_x_q <= sy_ref_x_bits;
    sy_ref_y_q <= sy_ref_y_bits;
  end

  // Number the beat at the tag stage. Only the mark of the requested shift
  // rebases, because a row exchange or a re-seed marks beats as well.
  assign sy_beat_next = sy_cnt_beat_q + 1'b1;
  assign sy_rebase_now = (sy_state == ZM_SYNC_ALIGN) && mi_valid && mi_tag[ZM_TAG_MARK] &&
      (mi_shift == sy_shift) && !sy_shift_pending && !seq_clear;
  assign sy_beat_now = sy_rebase_now ? (sy_beat_next - sy_base) : sy_beat_next;
  assign sy_sf_now = sy_cnt_sf_q + {{(ZM_SF_W - 1) {1'b0}}, sy_beat_now == {BEAT_W{1'b0}}};
  assign sy_blk_now = sy_beat_now[BEAT_W-1:BLK_SHIFT];
  assign sy_trn_now = sy_blk_now == {BLK_W{1'b0}};
  assign sy_sof_now = sy_beat_now == {BEAT_W{1'b0}};

  generate
    if (BLK_SHIFT > 0) begin : g_blk
      assign sy_plt_now = !sy_trn_now && sy_beat_now[BLK_SHIFT-1:0] == {BLK_SHIFT{1'b0}};
      always @(*) begin
        sy_refx_now = {2 * P{1'b0}};
        sy_refy_now = {2 * P{1'b0}};
        if (sy_trn_now) begin
          sy_refx_now = sy_ref_x_q[sy_beat_now[BLK_SHIFT-1:0]*2*P+:2*P];
          sy_refy_now = sy_ref_y_q[sy_beat_now[BLK_SHIFT-1:0]*2*P+:2*P];
        end else if (sy_plt_now) begin
          sy_refx_now[1:0] = sy_ref_x_q[ZM_SYNC_TRN_BITS+2*(sy_blk_now-1'b1)+:2];
          sy_refy_now[1:0] = sy_ref_y_q[ZM_SYNC_TRN_BITS+2*(sy_blk_now-1'b1)+:2];
        end
      end
    end else begin : g_beat
      assign sy_plt_now = !sy_trn_now;
      always @(*) begin
        sy_refx_now = {2 * P{1'b0}};
        sy_refy_now = {2 * P{1'b0}};
        if (sy_trn_now) begin
          sy_refx_now = sy_ref_x_q[2*P-1:0];
          sy_refy_now = sy_ref_y_q[2*P-1:0];
        end else begin
          sy_refx_now[1:0] = sy_ref_x_q[ZM_SYNC_TRN_BITS+2*(sy_blk_now-1'b1)+:2];
          sy_refy_now[1:0] = sy_ref_y_q[ZM_SYNC_TRN_BITS+2*(sy_blk_now-1'b1)+:2];
        end
      end
    end
  endgenerate

  // advance the flywheel on every valid beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sy_cnt_sf_q   <= {ZM_SF_W{1'b1}};
      sy_cnt_beat_q <= {BEAT_W{1'b1}};
    end else if (mi_valid) begin
      sy_cnt_sf_q   <= sy_sf_now;
      sy_cnt_beat_q <= sy_beat_now;
    end
  end

  // tag stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sy_valid <= 1'b0;
    end else begin
      sy_valid <= mi_valid;
    end
  end

  always @(posedge clk) begin
    sy_xi <= mi_xi;
    sy_xq <= mi_xq;
    sy_yi <= mi_yi;
    sy_yq <= mi_yq;
    sy_tag <= {ZM_TAG_W{1'b0}};
    sy_tag[ZM_TAG_TOK] <= mi_tag[ZM_TAG_TOK];
    sy_tag[ZM_TAG_SLIP] <= mi_tag[ZM_TAG_SLIP];
    sy_tag[ZM_TAG_MARK] <= mi_tag[ZM_TAG_MARK];
    sy_tag[ZM_TAG_MOVED] <= mi_tag[ZM_TAG_MOVED];
    sy_tag[ZM_TAG_TRN] <= sy_trn_now;
    sy_tag[ZM_TAG_PLT] <= sy_plt_now;
    sy_tag[ZM_TAG_SOF] <= sy_sof_now;
    sy_tag[ZM_TAG_SF+:ZM_SF_W] <= sy_sf_now;
    sy_tag[ZM_TAG_BEAT+:BEAT_W] <= sy_beat_now;
    sy_tag[ZM_TAG_REFX+:2*P] <= sy_refx_now;
    sy_tag[ZM_TAG_REFY+:2*P] <= sy_refy_now;
  end

  // correlate the side copy while searching
  assign sy_searching = (sy_state == ZM_SYNC_SEARCH) || (sy_state == ZM_SYNC_HOLD);

  zm_sync_corr #(
      .P(P)
  ) u_corr (
      .clk(clk),
      .rst_n(rst_n),
      .cr_clear(seq_clear),
      .cr_enable(sy_searching),
      .cr_valid(mi_valid),
      .cr_xi(mi_xi),
      .cr_xq(mi_xq),
      .cr_yi(mi_yi),
      .cr_yq(mi_yq),
      .cr_beat(sy_beat_now),
      .cr_ref_x(sy_ref_x_q[ZM_SYNC_TRN_BITS-1:0]),
      .cr_ref_y(sy_ref_y_q[ZM_SYNC_TRN_BITS-1:0]),
      .cr_thresh(sy_thresh),
      .cr_out_valid(sy_cr_valid),
      .cr_out_beat(sy_cr_beat),
      .cr_found(sy_cr_found),
      .cr_mag(sy_cr_mag),
      .cr_lane(sy_cr_lane),
      .cr_sum_pair(sy_cr_sum_pair),
      .cr_c_re(sy_cr_re),
      .cr_c_im(sy_cr_im)
  );

  // position of training symbol 0 for each pair
  genvar gp;
  generate
    for (gp = 0; gp < ZM_SYNC_PAIRS; gp = gp + 1) begin : g_cand
      assign sy_cand_pos[gp] = {sy_cr_beat, sy_cr_lane[gp*LANE_IDX_W+:ZM_LANE_W]} - LAST_TERM;
      assign sy_better[gp] = sy_cr_found[gp] &&
          (!sy_kept[gp] || sy_cr_mag[gp*ZM_SYNC_MAG_W+:ZM_SYNC_MAG_W] > sy_kept_mag[gp]);
    end
  endgenerate

  // choose the winner, the earlier pair on a tie
  assign sy_win_low = (sy_kept[1] && (!sy_kept[0] || sy_kept_mag[1] > sy_kept_mag[0])) ? 2'd1 : 2'd0;
  assign sy_win_high = (sy_kept[3] && (!sy_kept[2] || sy_kept_mag[3] > sy_kept_mag[2])) ? 2'd3 : 2'd2;
  assign sy_win_pick = (sy_kept[sy_win_high] &&
                        (!sy_kept[sy_win_low] || sy_kept_mag[sy_win_high] > sy_kept_mag[sy_win_low])) ?
      sy_win_high : sy_win_low;

  // compare the X and Y outputs of the winning pair group
  assign sy_pos_x = sy_kept_pos[{sy_win[1], 1'b0}];
  assign sy_pos_y = sy_kept_pos[{sy_win[1], 1'b1}];
  assign sy_yshift_full = sy_pos_y - sy_pos_x;
  assign sy_yshift_small = (sy_yshift_full == 1) || (sy_yshift_full == 2) ||
      (sy_yshift_full == {ZM_SYNC_POS_W{1'b1}}) || (sy_yshift_full == {{(ZM_SYNC_POS_W - 1) {1'b1}}, 1'b0});
  assign sy_order_yshift = sy_yalign_en && sy_kept[sy_win^2'd1] && sy_yshift_small;

  // alignment of the winner
  assign sy_win_pos = sy_kept_pos[sy_win];
  assign sy_shift_sum = {1'b0, mi_shift} + {1'b0, sy_win_pos[ZM_LANE_W-1:0]};

  // enter the search on each new frame search
  assign sy_frame_entry = (seq_state == ZM_SEQ_FRAME) && (sy_seq_prev != ZM_SEQ_FRAME);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sy_seq_prev <= ZM_SEQ_IDLE;
    end else begin
      sy_seq_prev <= seq_state;
    end
  end

  // Search, alignment and swap control. The row exchange is ordered only
  // after the rebase, so the two marks can never be confused.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sy_state <= ZM_SYNC_IDLE;
      sy_found_q <= 1'b0;
      sy_wait <= {ZM_SYNC_WAIT_W{1'b0}};
      sy_kept <= {ZM_SYNC_PAIRS{1'b0}};
      sy_kept_sum <= {ZM_SYNC_PAIRS{1'b0}};
      for (pair = 0; pair < ZM_SYNC_PAIRS; pair = pair + 1) begin
        sy_kept_mag[pair] <= {ZM_SYNC_MAG_W{1'b0}};
        sy_kept_pos[pair] <= {ZM_SYNC_POS_W{1'b0}};
        sy_kept_re[pair]  <= {ZM_SYNC_C_W{1'b0}};
        sy_kept_im[pair]  <= {ZM_SYNC_C_W{1'b0}};
      end
      sy_win <= 2'd0;
      sy_base <= {BEAT_W{1'b0}};
      sy_swapped <= 1'b0;
      sy_shift <= {ZM_LANE_W{1'b0}};
      sy_shift_pending <= 1'b0;
      sy_shift_req <= 1'b0;
      sy_swap_req <= 1'b0;
      sy_yshift <= {ZM_SYNC_YSHIFT_W{1'b0}};
      sy_yshift_req <= 1'b0;
      sy_corr_valid <= 1'b0;
      sy_corr_re_q <= {ZM_SYNC_C_W{1'b0}};
      sy_corr_im_q <= {ZM_SYNC_C_W{1'b0}};
      sy_rebase <= 1'b0;
    end else begin
      sy_shift_req <= 1'b0;
      sy_swap_req <= 1'b0;
      sy_yshift_req <= 1'b0;
      sy_corr_valid <= 1'b0;
      sy_rebase <= 1'b0;
      if (seq_clear) begin
        sy_state <= ZM_SYNC_IDLE;
        sy_found_q <= 1'b0;
        sy_shift_pending <= 1'b0;
      end else if (sy_frame_entry) begin
        sy_state <= ZM_SYNC_SEARCH;
        sy_found_q <= 1'b0;
        sy_shift_pending <= 1'b0;
        sy_kept <= {ZM_SYNC_PAIRS{1'b0}};
      end else begin
        case (sy_state)
          ZM_SYNC_IDLE: begin
            if (seq_state == ZM_SEQ_FRAME && !sy_found_q) begin
              sy_state <= ZM_SYNC_SEARCH;
              sy_kept  <= {ZM_SYNC_PAIRS{1'b0}};
            end
          end
          ZM_SYNC_SEARCH, ZM_SYNC_HOLD: begin
            if (seq_state != ZM_SEQ_FRAME) begin
              sy_state <= ZM_SYNC_IDLE;
            end else if (sy_cr_valid && (sy_state == ZM_SYNC_HOLD || |sy_cr_found)) begin
              for (pair = 0; pair < ZM_SYNC_PAIRS; pair = pair + 1) begin
                if (sy_better[pair]) begin
                  sy_kept[pair] <= 1'b1;
                  sy_kept_mag[pair] <= sy_cr_mag[pair*ZM_SYNC_MAG_W+:ZM_SYNC_MAG_W];
                  sy_kept_pos[pair] <= sy_cand_pos[pair];
                  sy_kept_sum[pair] <= sy_cr_sum_pair == pair[1:0];
                  if (sy_cr_sum_pair == pair[1:0]) begin
                    sy_kept_re[pair] <= sy_cr_re;
                    sy_kept_im[pair] <= sy_cr_im;
                  end
                end
              end
              if (sy_state == ZM_SYNC_SEARCH) begin
                sy_state <= ZM_SYNC_HOLD;
                sy_wait  <= HOLD_WAIT;
              end else if (sy_wait == 1) begin
                sy_state <= ZM_SYNC_DECIDE;
              end else begin
                sy_wait <= sy_wait - 1'b1;
              end
            end
          end
          ZM_SYNC_DECIDE: begin
            sy_win   <= sy_win_pick;
            sy_state <= ZM_SYNC_ORDER;
          end
          ZM_SYNC_ORDER: begin
            sy_kept <= {ZM_SYNC_PAIRS{1'b0}};
            if (sy_order_yshift) begin
              sy_yshift <= sy_yshift_full[ZM_SYNC_YSHIFT_W-1:0];
              sy_yshift_req <= 1'b1;
              sy_wait <= ZM_SYNC_SETTLE_BEATS;
              sy_state <= ZM_SYNC_SETTLE;
            end else begin
              sy_corr_valid <= 1'b1;
              sy_corr_re_q <= sy_kept_re[sy_win];
              sy_corr_im_q <= sy_kept_im[sy_win];
              sy_swapped <= sy_win[1];
              sy_shift <= sy_shift_sum[ZM_LANE_W-1:0];
              sy_base <= sy_win_pos[ZM_SYNC_POS_W-1:ZM_LANE_W] + sy_shift_sum[ZM_LANE_W];
              sy_shift_pending <= 1'b1;
              sy_wait <= ZM_SYNC_MARK_BEATS - 1;
              sy_state <= ZM_SYNC_ALIGN;
            end
          end
          ZM_SYNC_SETTLE: begin
            if (seq_state != ZM_SEQ_FRAME) begin
              sy_state <= ZM_SYNC_IDLE;
            end else if (mi_valid) begin
              if (sy_wait == 1) begin
                sy_state <= ZM_SYNC_SEARCH;
              end else begin
                sy_wait <= sy_wait - 1'b1;
              end
            end
          end
          ZM_SYNC_ALIGN: begin
            if (sy_shift_pending) begin
              sy_shift_req <= 1'b1;
              sy_shift_pending <= 1'b0;
            end else if (sy_rebase_now) begin
              sy_rebase <= 1'b1;
              if (sy_swapped && sy_swap_en) begin
                sy_swap_req <= 1'b1;
                sy_wait <= ZM_SYNC_MARK_BEATS - 1;
                sy_state <= ZM_SYNC_SWAP;
              end else begin
                sy_found_q <= 1'b1;
                sy_state   <= ZM_SYNC_FOUND;
              end
            end else if (mi_valid) begin
              if (sy_wait == 0) begin
                sy_state <= ZM_SYNC_SEARCH;
              end else begin
                sy_wait <= sy_wait - 1'b1;
              end
            end
          end
          ZM_SYNC_SWAP: begin
            if (mi_valid && mi_tag[ZM_TAG_MARK]) begin
              sy_found_q <= 1'b1;
              sy_state   <= ZM_SYNC_FOUND;
            end else if (mi_valid) begin
              if (sy_wait == 0) begin
                sy_state <= ZM_SYNC_SEARCH;
              end else begin
                sy_wait <= sy_wait - 1'b1;
              end
            end
          end
          ZM_SYNC_FOUND: begin
            sy_state <= ZM_SYNC_FOUND;
          end
          default: begin
            sy_state <= ZM_SYNC_IDLE;
          end
        endcase
      end
    end
  end

  assign sy_found   = sy_found_q;
  assign sy_corr_re = {{(32 - ZM_SYNC_C_W) {sy_corr_re_q[ZM_SYNC_C_W-1]}}, sy_corr_re_q};
  assign sy_corr_im = {{(32 - ZM_SYNC_C_W) {sy_corr_im_q[ZM_SYNC_C_W-1]}}, sy_corr_im_q};

  // check the training at the phase recovery output
  zm_sync_check #(
      .P(P)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .ck_clear(seq_clear),
      .ck_valid(cp_valid),
      .ck_xi(cp_xi),
      .ck_xq(cp_xq),
      .ck_yi(cp_yi),
      .ck_yq(cp_yq),
      .ck_tag(cp_tag),
      .ck_agree(sy_agree),
      .ck_found(sy_found_q),
      .ck_rebase(sy_rebase),
      .ck_ok(sy_frame_ok),
      .ck_miss(sy_frame_miss),
      .ck_quad_valid(sy_quad_valid),
      .ck_quad_x(sy_quad_x),
      .ck_quad_y(sy_quad_y),
      .ck_quad_done(sy_quad_done)
  );

  // count frame misses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sy_misses <= 32'd0;
    end else if (sy_frame_miss && sy_misses != 32'hFFFF_FFFF) begin
      sy_misses <= sy_misses + 1'b1;
    end
  end

  // Report the search one clock late, so the status leaves a flop.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sy_searching_q <= 1'b0;
    end else begin
      sy_searching_q <= sy_searching;
    end
  end

  assign sy_status = {
    5'd0,
    sy_yshift,
    {(8 - ZM_LANE_W) {1'b0}},
    sy_shift,
    4'd0,
    sy_state,
    sy_quad_y,
    sy_quad_x,
    sy_quad_done,
    sy_swapped,
    sy_searching_q,
    sy_found_q
  };

endmodule
