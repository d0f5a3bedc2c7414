// Carrier phase recovery

module zm_cpr #(
    parameter P = 64,
    parameter NPHASES = 32
) (
    input wire clk,
    input wire rst_n,

    input wire fo_valid,
    input wire [P*12-1:0] fo_xi,
    input wire [P*12-1:0] fo_xq,
    input wire [P*12-1:0] fo_yi,
    input wire [P*12-1:0] fo_yq,
    input wire [36+4*P-1:0] fo_tag,

    input wire [0:0] cm_pend_format,
    input wire [6:0] cm_pend_nphase,
    input wire [1:0] sy_quad_x,
    input wire [1:0] sy_quad_y,
    input wire sy_quad_valid,
    input wire [31:0] cfg_cpr_ctrl,
    input wire [3:0] seq_state,
    input wire seq_clear,

    output reg cp_valid,
    output reg [P*12-1:0] cp_xi,
    output reg [P*12-1:0] cp_xq,
    output reg [P*12-1:0] cp_yi,
    output reg [P*12-1:0] cp_yq,
    output reg [36+4*P-1:0] cp_tag,
    output reg cp_lock,
    output reg cp_uncorrectable,
    output wire [31:0] cp_status,

    output reg cp_pre_valid,
    output reg [P*12-1:0] cp_pre_xi,
    output reg [P*12-1:0] cp_pre_xq,
    output reg [P*12-1:0] cp_pre_yi,
    output reg [P*12-1:0] cp_pre_yq,
    output reg [P*10-1:0] cp_pre_phase_x,
    output reg [P*10-1:0] cp_pre_phase_y,
    output reg [36+4*P-1:0] cp_pre_tag
);

  `include "zm_params.vh"
  `include "zm_regs.vh"

  localparam IDX_W = $clog2(NPHASES);
  localparam SYM_W = 4 * ZM_SYM_BUS;
  localparam SIDE_W = ZM_TAG_W + SYM_W;
  localparam COMMIT_W = ZM_FMT_W + ZM_NPH_W;
  localparam [ZM_NPH_W-1:0] RST_NPHASE = NPHASES[ZM_NPH_W-1:0];
  localparam DIST_LAT = ZM_CMUL_LAT + 3;
  localparam PREFIX_LAT = (ZM_LANE_W + 1) / 2;
  localparam FINE_LAT = ZM_SINCOS_LAT + ZM_CMUL_LAT;
  localparam UNWRAP_PAD = FINE_LAT - 2 - PREFIX_LAT;
  localparam PHASE_SHIFT = 8 - IDX_W;
  localparam COUNT_W = 8;

  wire [COMMIT_W-1:0] cp_commit;
  reg cp_valid_s0;
  reg [SYM_W-1:0] cp_sym_s0;
  reg [ZM_TAG_W-1:0] cp_tag_s0;
  reg [ZM_FMT_W-1:0] cp_format_s0;
  reg [ZM_NPH_W-1:0] cp_nphase_s0;
  wire [P*NPHASES*15-1:0] cp_dist_x;
  wire [P*NPHASES*15-1:0] cp_dist_y;
  reg [DIST_LAT-1:0] cp_dist_valid_q;
  wire [SIDE_W+ZM_NPH_W-1:0] cp_dist_beat;
  wire cp_win_valid;
  wire [P*IDX_W-1:0] cp_win_index_x;
  wire [P*IDX_W-1:0] cp_win_index_y;
  wire [SIDE_W-1:0] cp_win_side;
  wire [SYM_W-1:0] cp_fine_sym;
  wire [P*2-1:0] uw_quarter_x;
  wire [P*2-1:0] uw_quarter_y;
  wire [P*IDX_W-1:0] uw_index_x;
  wire [P*IDX_W-1:0] uw_index_y;
  reg [FINE_LAT-1:0] cp_fine_valid_q;
  wire [ZM_TAG_W-1:0] cp_tag_next;
  wire [P*2-1:0] cp_quarter_x_next;
  wire [P*2-1:0] cp_quarter_y_next;
  wire [P*IDX_W-1:0] cp_index_x_next;
  wire [P*IDX_W-1:0] cp_index_y_next;
  wire [P*(IDX_W+2)-1:0] cp_phase_x_next;
  wire [P*(IDX_W+2)-1:0] cp_phase_y_next;
  wire cp_valid_e;
  wire [ZM_TAG_W-1:0] cp_tag_e;
  wire [P*12-1:0] cp_xi_e;
  wire [P*12-1:0] cp_xq_e;
  wire [P*12-1:0] cp_yi_e;
  wire [P*12-1:0] cp_yq_e;
  wire [P*2-1:0] cp_quarter_x_e;
  wire [P*2-1:0] cp_quarter_y_e;
  wire [P*IDX_W-1:0] cp_index_x_e;
  wire [P*IDX_W-1:0] cp_index_y_e;
  wire [P*(IDX_W+2)-1:0] cp_phase_x_e;
  wire [P*(IDX_W+2)-1:0] cp_phase_y_e;

  // lock and quadrant state
  reg cp_resolved_q;
  reg [3:0] cp_agree_q;
  reg [3:0] cp_agree_next;
  reg cp_quad_pend_q;
  reg [1:0] cp_quad_x_q;
  reg [1:0] cp_quad_y_q;
  reg [1:0] cp_off_x_q;
  reg [1:0] cp_off_y_q;
  reg [COUNT_W-1:0] cp_slips_q;
  reg [COUNT_W-1:0] cp_uncorr_q;
  wire cp_ref_state;
  wire cp_ref_e;
  wire cp_usable_x;
  wire cp_usable_y;
  wire cp_ref_x;
  wire cp_ref_y;
  wire cp_apply_quad;
  wire [1:0] cp_quad_add_x;
  wire [1:0] cp_quad_add_y;
  wire [1:0] cp_qref_x;
  wire [1:0] cp_qref_y;
  wire [1:0] cp_err_x;
  wire [1:0] cp_err_y;
  wire cp_found_x;
  wire cp_found_y;
  wire cp_corr_x;
  wire cp_corr_y;
  wire cp_uncorr;
  wire cp_trn_e;
  wire cp_train_e;
  reg [1:0] cp_found_q;
  wire cp_agree;
  wire [P*2-1:0] cp_entry_t_x;
  wire [P*2-1:0] cp_entry_t_y;
  wire [3:0] cp_lock_refs;
  wire [ZM_CPR_LOCK_SCORE_W-1:0] cp_lock_score;
  wire cp_no_corr;
  wire cp_score_clear;
  wire cp_calm_x;
  wire cp_calm_y;

  // hold output
  wire ho_valid;
  wire [P*12-1:0] ho_xi;
  wire [P*12-1:0] ho_xq;
  wire [P*12-1:0] ho_yi;
  wire [P*12-1:0] ho_yq;
  wire [P*2-1:0] ho_t_x;
  wire [P*2-1:0] ho_t_y;
  wire [ZM_TAG_W-1:0] ho_tag;

  // committed format and test-phase count
  zm_commit_stage #(
      .WIDTH(COMMIT_W),
      .LAT(0),
      .RESET_VALUE({ZM_RST_FORMAT, RST_NPHASE})
  ) u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .cs_valid(fo_valid),
      .cs_tok(fo_tag[ZM_TAG_TOK]),
      .cs_pend({cm_pend_format, cm_pend_nphase}),
      .cs_value(cp_commit)
  );

  // register the input beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_valid_s0 <= 1'b0;
    end else begin
      cp_valid_s0 <= fo_valid;
    end
  end

  always @(posedge clk) begin
    cp_sym_s0 <= {fo_yq, fo_yi, fo_xq, fo_xi};
    cp_tag_s0 <= fo_tag;
    {cp_format_s0, cp_nphase_s0} <= cp_commit;
  end

  // distances of every test phase
  zm_cpr_dist #(
      .P(P),
      .NPHASES(NPHASES)
  ) u_dist_x (
      .clk(clk),
      .ds_i(cp_sym_s0[0*ZM_SYM_BUS+:ZM_SYM_BUS]),
      .ds_q(cp_sym_s0[1*ZM_SYM_BUS+:ZM_SYM_BUS]),
      .ds_format(cp_format_s0[0]),
      .ds_dist(cp_dist_x)
  );

  zm_cpr_dist #(
      .P(P),
      .NPHASES(NPHASES)
  ) u_dist_y (
      .clk(clk),
      .ds_i(cp_sym_s0[2*ZM_SYM_BUS+:ZM_SYM_BUS]),
      .ds_q(cp_sym_s0[3*ZM_SYM_BUS+:ZM_SYM_BUS]),
      .ds_format(cp_format_s0[0]),
      .ds_dist(cp_dist_y)
  );

  // carry the beat beside the distances
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_dist_valid_q <= {DIST_LAT{1'b0}};
    end else begin
      cp_dist_valid_q <= {cp_dist_valid_q[DIST_LAT-2:0], cp_valid_s0};
    end
  end

  zm_delay #(
      .WIDTH(SIDE_W + ZM_NPH_W),
      .DEPTH(DIST_LAT)
  ) u_dist_beat (
      .clk(clk),
      .dl_in({cp_nphase_s0, cp_tag_s0, cp_sym_s0}),
      .dl_out(cp_dist_beat)
  );

  // window sums and phase decisions
  zm_cpr_window #(
      .P(P),
      .NPHASES(NPHASES),
      .SIDE_W(SIDE_W)
  ) u_window (
      .clk(clk),
      .rst_n(rst_n),
      .wn_clear(seq_clear),
      .wn_half(cfg_cpr_ctrl[ZM_CPR_HALF+:ZM_CPR_HALF_W]),
      .wn_valid(cp_dist_valid_q[DIST_LAT-1]),
      .wn_dist_x(cp_dist_x),
      .wn_dist_y(cp_dist_y),
      .wn_nphase(cp_dist_beat[SIDE_W+:ZM_NPH_W]),
      .wn_side(cp_dist_beat[SIDE_W-1:0]),
      .wn_out_valid(cp_win_valid),
      .wn_index_x(cp_win_index_x),
      .wn_index_y(cp_win_index_y),
      .wn_out_side(cp_win_side)
  );

  // unwrap each polarization
  zm_cpr_unwrap #(
      .P(P),
      .NPHASES(NPHASES)
  ) u_unwrap_x (
      .clk(clk),
      .rst_n(rst_n),
      .uw_clear(seq_clear),
      .uw_valid(cp_win_valid),
      .uw_index(cp_win_index_x),
      .uw_quarter(uw_quarter_x),
      .uw_out_index(uw_index_x)
  );

  zm_cpr_unwrap #(
      .P(P),
      .NPHASES(NPHASES)
  ) u_unwrap_y (
      .clk(clk),
      .rst_n(rst_n),
      .uw_clear(seq_clear),
      .uw_valid(cp_win_valid),
      .uw_index(cp_win_index_y),
      .uw_quarter(uw_quarter_y),
      .uw_out_index(uw_index_y)
  );

  // line the unwrap up with the fine rotation
  zm_delay #(
      .WIDTH(2 * (2 * P + P * IDX_W)),
      .DEPTH(UNWRAP_PAD)
  ) u_unwrap_pad (
      .clk(clk),
      .dl_in({uw_quarter_y, uw_quarter_x, uw_index_y, uw_index_x}),
      .dl_out({cp_quarter_y_next, cp_quarter_x_next, cp_index_y_next, cp_index_x_next})
  );

  zm_delay #(
      .WIDTH(2 * (2 * P + P * IDX_W)),
      .DEPTH(1)
  ) u_unwrap_entry (
      .clk(clk),
      .dl_in({cp_quarter_y_next, cp_quarter_x_next, cp_index_y_next, cp_index_x_next}),
      .dl_out({cp_quarter_y_e, cp_quarter_x_e, cp_index_y_e, cp_index_x_e})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_fine_valid_q <= {FINE_LAT{1'b0}};
    end else begin
      cp_fine_valid_q <= {cp_fine_valid_q[FINE_LAT-2:0], cp_win_valid};
    end
  end

  assign cp_valid_e = cp_fine_valid_q[FINE_LAT-1];

  zm_delay #(
      .WIDTH(ZM_TAG_W),
      .DEPTH(FINE_LAT - 1)
  ) u_tag_pad (
      .clk(clk),
      .dl_in(cp_win_side[SYM_W+:ZM_TAG_W]),
      .dl_out(cp_tag_next)
  );

  zm_delay #(
      .WIDTH(ZM_TAG_W),
      .DEPTH(1)
  ) u_tag_entry (
      .clk(clk),
      .dl_in(cp_tag_next),
      .dl_out(cp_tag_e)
  );

  zm_delay #(
      .WIDTH(SYM_W),
      .DEPTH(ZM_SINCOS_LAT)
  ) u_sym_pad (
      .clk(clk),
      .dl_in(cp_win_side[SYM_W-1:0]),
      .dl_out(cp_fine_sym)
  );

  genvar pol;
  genvar lane;
  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_fine
      wire [P*IDX_W-1:0] cp_index = (pol == 0) ? cp_win_index_x : cp_win_index_y;
      wire [P*12-1:0] cp_in_i = cp_fine_sym[(2*pol)*ZM_SYM_BUS+:ZM_SYM_BUS];
      wire [P*12-1:0] cp_in_q = cp_fine_sym[(2*pol+1)*ZM_SYM_BUS+:ZM_SYM_BUS];
      wire [P*12-1:0] cp_rot_i;
      wire [P*12-1:0] cp_rot_q;

      for (lane = 0; lane < P; lane = lane + 1) begin : g_lane
        wire [ZM_PHASE_W-1:0] cp_fine_phase;
        wire [ZM_SC_W-1:0] cp_cos;
        wire [ZM_SC_W-1:0] cp_sin;

        assign cp_fine_phase = {2'b00, cp_index[lane*IDX_W+:IDX_W], {PHASE_SHIFT{1'b0}}};

        // table entry of the decided phase
        zm_sincos u_sincos (
            .clk(clk),
            .sc_phase(cp_fine_phase),
            .sc_cos(cp_cos),
            .sc_sin(cp_sin)
        );

        // remove the fine phase
        zm_cmul #(
            .A_W  (ZM_SW),
            .B_W  (ZM_SC_W),
            .OUT_W(ZM_SW),
            .SHIFT(11)
        ) u_rot (
            .clk (clk),
            .a_re(cp_in_i[lane*ZM_SW+:ZM_SW]),
            .a_im(cp_in_q[lane*ZM_SW+:ZM_SW]),
            .b_re(cp_cos),
            .b_im(~cp_sin + 1'b1),
            .p_re(cp_rot_i[lane*ZM_SW+:ZM_SW]),
            .p_im(cp_rot_q[lane*ZM_SW+:ZM_SW])
        );
      end
    end
  endgenerate

  assign cp_xi_e = g_fine[0].cp_rot_i;
  assign cp_xq_e = g_fine[0].cp_rot_q;
  assign cp_yi_e = g_fine[1].cp_rot_i;
  assign cp_yq_e = g_fine[1].cp_rot_q;

  // reference lane and quadrant of the entering beat
  assign cp_lock_refs = cfg_cpr_ctrl[ZM_CPR_LOCK_REFS+:ZM_CPR_LOCK_REFS_W];
  assign cp_lock_score = cfg_cpr_ctrl[ZM_CPR_LOCK_SCORE+:ZM_CPR_LOCK_SCORE_W];
  assign cp_no_corr = cfg_cpr_ctrl[ZM_CPR_NO_CORR];
  assign cp_ref_state = (seq_state >= ZM_SEQ_CPR) && (seq_state <= ZM_SEQ_LOCKED);
  assign cp_ref_e = cp_valid_e && cp_ref_state && (cp_tag_e[ZM_TAG_TRN] || cp_tag_e[ZM_TAG_PLT]);
  assign cp_qref_x = ref_quadrant(
      cp_tag_e[ZM_TAG_TRN] ? cp_tag_e[ZM_TAG_REFX+2*(P-1)+:2] : cp_tag_e[ZM_TAG_REFX+:2]
  );
  assign cp_qref_y = ref_quadrant(
      cp_tag_e[ZM_TAG_TRN] ? cp_tag_e[ZM_TAG_REFY+2*(P-1)+:2] : cp_tag_e[ZM_TAG_REFY+:2]
  );

  // apply a recorded quadrant on the next entering beat
  assign cp_apply_quad = cp_valid_e && cp_quad_pend_q && cp_ref_state && !cp_lock;
  assign cp_quad_add_x = cp_apply_quad ? cp_quad_x_q : 2'd0;
  assign cp_quad_add_y = cp_apply_quad ? cp_quad_y_q : 2'd0;

  // A training is checked only at the output, long after it has left the
  // hold entry, so while locked its references are not used. The first
  // pilot after it closes the interval from the last pilot before it.
  assign cp_trn_e = cp_tag_e[ZM_TAG_TRN];
  assign cp_train_e = cp_lock && cp_trn_e;
  assign cp_ref_x = cp_ref_e && cp_usable_x && !cp_train_e;
  assign cp_ref_y = cp_ref_e && cp_usable_y && !cp_train_e;

  // classify the reference errors
  assign cp_found_x = cp_lock && cp_ref_x && cp_err_x[0];
  assign cp_found_y = cp_lock && cp_ref_y && cp_err_y[0];
  assign cp_corr_x = cp_found_x && !cp_no_corr;
  assign cp_corr_y = cp_found_y && !cp_no_corr;
  assign cp_uncorr = cp_lock && ((cp_ref_x && (cp_err_x == 2'd2)) ||
      (cp_ref_y && (cp_err_y == 2'd2)));
  assign cp_agree = (cp_err_x == 2'd0) && (cp_err_y == 2'd0);

  // slip scores of the lock rule
  assign cp_score_clear = seq_clear || !cp_ref_state;

  zm_cpr_score #(
      .SCORE_W(ZM_CPR_LOCK_SCORE_W),
      .STEP(ZM_CPR_SCORE_STEP)
  ) u_score_x (
      .clk(clk),
      .rst_n(rst_n),
      .sc_clear(cp_score_clear),
      .sc_forget(cp_apply_quad),
      .sc_ref(cp_ref_x),
      .sc_err(cp_err_x),
      .sc_limit(cp_lock_score),
      .sc_calm(cp_calm_x)
  );

  zm_cpr_score #(
      .SCORE_W(ZM_CPR_LOCK_SCORE_W),
      .STEP(ZM_CPR_SCORE_STEP)
  ) u_score_y (
      .clk(clk),
      .rst_n(rst_n),
      .sc_clear(cp_score_clear),
      .sc_forget(cp_apply_quad),
      .sc_ref(cp_ref_y),
      .sc_err(cp_err_y),
      .sc_limit(cp_lock_score),
      .sc_calm(cp_calm_y)
  );

  always @(*) begin
    cp_agree_next = 4'd0;
    if (cp_agree) begin
      cp_agree_next = (cp_agree_q == 4'hF) ? cp_agree_q : cp_agree_q + 4'd1;
    end
  end

  // track the quadrant offsets and the lock
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_lock <= 1'b0;
      cp_resolved_q <= 1'b0;
      cp_agree_q <= 4'd0;
      cp_quad_pend_q <= 1'b0;
      cp_quad_x_q <= 2'd0;
      cp_quad_y_q <= 2'd0;
      cp_off_x_q <= 2'd0;
      cp_off_y_q <= 2'd0;
      cp_uncorrectable <= 1'b0;
    end else if (seq_clear) begin
      cp_lock <= 1'b0;
      cp_resolved_q <= 1'b0;
      cp_agree_q <= 4'd0;
      cp_quad_pend_q <= 1'b0;
      cp_off_x_q <= 2'd0;
      cp_off_y_q <= 2'd0;
      cp_uncorrectable <= 1'b0;
    end else if (!cp_ref_state) begin
      cp_lock <= 1'b0;
      cp_resolved_q <= 1'b0;
      cp_agree_q <= 4'd0;
      cp_quad_pend_q <= 1'b0;
      cp_uncorrectable <= 1'b0;
    end else begin
      cp_uncorrectable <= cp_uncorr;
      if (sy_quad_valid && !cp_lock) begin
        cp_quad_pend_q <= 1'b1;
        cp_quad_x_q <= sy_quad_x;
        cp_quad_y_q <= sy_quad_y;
      end else if (cp_apply_quad) begin
        cp_quad_pend_q <= 1'b0;
      end
      cp_off_x_q <= cp_off_x_q + cp_quad_add_x + (cp_corr_x ? cp_err_x : 2'd0);
      cp_off_y_q <= cp_off_y_q + cp_quad_add_y + (cp_corr_y ? cp_err_y : 2'd0);
      if (cp_apply_quad) begin
        cp_resolved_q <= 1'b1;
        cp_agree_q <= 4'd0;
        cp_lock <= (cp_lock_refs == 4'd0);
      end else if (cp_lock) begin
        if (cp_uncorr) begin
          cp_lock <= 1'b0;
          cp_resolved_q <= 1'b0;
        end
      end else if (cp_resolved_q && cp_ref_x && cp_ref_y) begin
        cp_agree_q <= cp_agree_next;
        cp_lock <= (cp_agree_next >= cp_lock_refs) && cp_calm_x && cp_calm_y;
      end
    end
  end

  // Register the slips of a clock before they are counted, so the counter
  // stays off the reference path.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_found_q <= 2'b00;
    end else begin
      cp_found_q <= {cp_found_y, cp_found_x};
    end
  end

  // count slips and uncorrectable errors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_slips_q  <= {COUNT_W{1'b0}};
      cp_uncorr_q <= {COUNT_W{1'b0}};
    end else begin
      cp_slips_q <= sat_add(
          cp_slips_q, {{COUNT_W{1'b0}}, cp_found_q[0]} + {{COUNT_W{1'b0}}, cp_found_q[1]}
      );
      cp_uncorr_q <= sat_add(cp_uncorr_q, {{COUNT_W{1'b0}}, cp_uncorr});
    end
  end

  assign cp_status = {
    8'd0, cp_uncorr_q, cp_slips_q, 2'd0, cp_off_y_q, cp_off_x_q, cp_resolved_q, cp_lock
  };

  // unwrapped phases of the entering beat and of the next one
  generate
    for (lane = 0; lane < P; lane = lane + 1) begin : g_phase
      assign cp_phase_x_e[lane*(IDX_W+2)+:IDX_W+2] = {
        cp_quarter_x_e[lane*2+:2], cp_index_x_e[lane*IDX_W+:IDX_W]
      };
      assign cp_phase_y_e[lane*(IDX_W+2)+:IDX_W+2] = {
        cp_quarter_y_e[lane*2+:2], cp_index_y_e[lane*IDX_W+:IDX_W]
      };
      assign cp_phase_x_next[lane*(IDX_W+2)+:IDX_W+2] = {
        cp_quarter_x_next[lane*2+:2], cp_index_x_next[lane*IDX_W+:IDX_W]
      };
      assign cp_phase_y_next[lane*(IDX_W+2)+:IDX_W+2] = {
        cp_quarter_y_next[lane*2+:2], cp_index_y_next[lane*IDX_W+:IDX_W]
      };
    end
  endgenerate

  // hold one block and correct slips
  zm_cpr_hold #(
      .P(P),
      .NPHASES(NPHASES),
      .SIDE_W(ZM_TAG_W)
  ) u_hold (
      .clk(clk),
      .rst_n(rst_n),
      .ho_clear(seq_clear),
      .ho_valid(cp_valid_e),
      .ho_next_valid(cp_fine_valid_q[FINE_LAT-2]),
      .ho_xi(cp_xi_e),
      .ho_xq(cp_xq_e),
      .ho_yi(cp_yi_e),
      .ho_yq(cp_yq_e),
      .ho_quarter_x(cp_quarter_x_e),
      .ho_quarter_y(cp_quarter_y_e),
      .ho_phase_x(cp_phase_x_e),
      .ho_phase_y(cp_phase_y_e),
      .ho_next_phase_x(cp_phase_x_next),
      .ho_next_phase_y(cp_phase_y_next),
      .ho_ref_x(cp_ref_x),
      .ho_ref_y(cp_ref_y),
      .ho_ref_last(cp_tag_e[ZM_TAG_TRN]),
      .ho_next_ref_last(cp_tag_next[ZM_TAG_TRN]),
      .ho_qref_x(cp_qref_x),
      .ho_qref_y(cp_qref_y),
      .ho_off_x(cp_off_x_q),
      .ho_off_y(cp_off_y_q),
      .ho_quad_x(cp_quad_add_x),
      .ho_quad_y(cp_quad_add_y),
      .ho_corr_x(cp_corr_x),
      .ho_corr_y(cp_corr_y),
      .ho_side(cp_tag_e),
      .ho_err_x(cp_err_x),
      .ho_err_y(cp_err_y),
      .ho_usable_x(cp_usable_x),
      .ho_usable_y(cp_usable_y),
      .ho_entry_t_x(cp_entry_t_x),
      .ho_entry_t_y(cp_entry_t_y),
      .ho_out_valid(ho_valid),
      .ho_out_xi(ho_xi),
      .ho_out_xq(ho_xq),
      .ho_out_yi(ho_yi),
      .ho_out_yq(ho_yq),
      .ho_out_t_x(ho_t_x),
      .ho_out_t_y(ho_t_y),
      .ho_out_side(ho_tag)
  );

  generate
    for (lane = 0; lane < P; lane = lane + 1) begin : g_out
      wire [11:0] cp_pre_xi_lane;
      wire [11:0] cp_pre_xq_lane;
      wire [11:0] cp_pre_yi_lane;
      wire [11:0] cp_pre_yq_lane;
      wire [11:0] cp_out_xi_lane;
      wire [11:0] cp_out_xq_lane;
      wire [11:0] cp_out_yi_lane;
      wire [11:0] cp_out_yq_lane;

      // entering beat turned by its own quarter count
      zm_cpr_quarter u_pre_x (
          .qr_in_i (cp_xi_e[lane*12+:12]),
          .qr_in_q (cp_xq_e[lane*12+:12]),
          .qr_turns(cp_entry_t_x[lane*2+:2]),
          .qr_out_i(cp_pre_xi_lane),
          .qr_out_q(cp_pre_xq_lane)
      );

      zm_cpr_quarter u_pre_y (
          .qr_in_i (cp_yi_e[lane*12+:12]),
          .qr_in_q (cp_yq_e[lane*12+:12]),
          .qr_turns(cp_entry_t_y[lane*2+:2]),
          .qr_out_i(cp_pre_yi_lane),
          .qr_out_q(cp_pre_yq_lane)
      );

      // leaving beat turned by its corrected quarter count
      zm_cpr_quarter u_out_x (
          .qr_in_i (ho_xi[lane*12+:12]),
          .qr_in_q (ho_xq[lane*12+:12]),
          .qr_turns(ho_t_x[lane*2+:2]),
          .qr_out_i(cp_out_xi_lane),
          .qr_out_q(cp_out_xq_lane)
      );

      zm_cpr_quarter u_out_y (
          .qr_in_i (ho_yi[lane*12+:12]),
          .qr_in_q (ho_yq[lane*12+:12]),
          .qr_turns(ho_t_y[lane*2+:2]),
          .qr_out_i(cp_out_yi_lane),
          .qr_out_q(cp_out_yq_lane)
      );

      always @(posedge clk) begin
        cp_pre_xi[lane*12+:12] <= cp_pre_xi_lane;
        cp_pre_xq[lane*12+:12] <= cp_pre_xq_lane;
        cp_pre_yi[lane*12+:12] <= cp_pre_yi_lane;
        cp_pre_yq[lane*12+:12] <= cp_pre_yq_lane;
        cp_pre_phase_x[lane*10+:10] <= {
          cp_entry_t_x[lane*2+:2], cp_index_x_e[lane*IDX_W+:IDX_W], {PHASE_SHIFT{1'b0}}
        };
        cp_pre_phase_y[lane*10+:10] <= {
          cp_entry_t_y[lane*2+:2], cp_index_y_e[lane*IDX_W+:IDX_W], {PHASE_SHIFT{1'b0}}
        };
        cp_xi[lane*12+:12] <= cp_out_xi_lane;
        cp_xq[lane*12+:12] <= cp_out_xq_lane;
        cp_yi[lane*12+:12] <= cp_out_yi_lane;
        cp_yq[lane*12+:12] <= cp_out_yq_lane;
      end
    end
  endgenerate

  // output beat valid and tags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_valid <= 1'b0;
      cp_pre_valid <= 1'b0;
    end else begin
      cp_valid <= ho_valid;
      cp_pre_valid <= cp_valid_e;
    end
  end

  always @(posedge clk) begin
    cp_tag <= ho_tag;
    cp_pre_tag <= cp_tag_e;
  end

  function automatic [1:0] ref_quadrant;
    input [1:0] signs;
    begin
      ref_quadrant = {signs[1], signs[0] ^ signs[1]};
    end
  endfunction

  function automatic [COUNT_W-1:0] sat_add;
    input [COUNT_W-1:0] count;
    input [COUNT_W:0] step;
    reg [COUNT_W+1:0] total;
    begin
      total   = {2'b00, count} + {1'b0, step};
      sat_add = (total[COUNT_W+1:COUNT_W] != 2'b00) ? {COUNT_W{1'b1}} : total[COUNT_W-1:0];
    end
  endfunction

endmodule
