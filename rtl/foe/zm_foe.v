// Frequency offset estimation and NCO

module zm_foe #(
    parameter P = 64
) (
    clk,
    rst_n,
    sy_valid,
    sy_xi,
    sy_xq,
    sy_yi,
    sy_yq,
    sy_tag,
    sy_corr_valid,
    sy_corr_re,
    sy_corr_im,
    cm_pend_foe_gain,
    cfg_foe_ctrl,
    seq_state,
    seq_clear,
    fo_valid,
    fo_xi,
    fo_xq,
    fo_yi,
    fo_yq,
    fo_tag,
    fo_coarse_done,
    fo_lock,
    fo_freq,
    fo_phase
);

  `include "zm_params.vh"
  `include "zm_regs.vh"
  `include "zm_foe_defs.vh"

  localparam LANE_BITS = $clog2(P);
  localparam PHASE_LAT = 2;
  localparam DATA_LAT = PHASE_LAT + ZM_SINCOS_LAT;
  localparam OUT_LAT = DATA_LAT + ZM_CMUL_LAT;
  localparam GAIN_LAT = OUT_LAT + 1 + ZM_FOE_AT_LAT;
  localparam AID_SHIFT = LANE_BITS + ZM_FOE_KI_EXTRA;
  localparam TRN_LAST = ZM_TRN_LEN / P - 1;
  localparam [ZM_BEAT_W-1:0] LAST_TRN_BEAT = TRN_LAST[ZM_BEAT_W-1:0];
  localparam TRN_SMALL_BIT = ZM_FOE_PH_W - 8;
  localparam [ZM_FOE_PH_W-1:0] ROUND_HALF = 24'h00_2000;
  localparam GROUP_LANES = (P < 8) ? P : 8;
  localparam GROUPS = P / GROUP_LANES;

  input wire clk;
  input wire rst_n;
  input wire sy_valid;
  input wire [ZM_SYM_BUS-1:0] sy_xi;
  input wire [ZM_SYM_BUS-1:0] sy_xq;
  input wire [ZM_SYM_BUS-1:0] sy_yi;
  input wire [ZM_SYM_BUS-1:0] sy_yq;
  input wire [ZM_TAG_W-1:0] sy_tag;
  input wire sy_corr_valid;
  input wire [31:0] sy_corr_re;
  input wire [31:0] sy_corr_im;
  input wire [ZM_GAIN_W-1:0] cm_pend_foe_gain;
  input wire [31:0] cfg_foe_ctrl;
  input wire [ZM_SEQ_W-1:0] seq_state;
  input wire seq_clear;
  output wire fo_valid;
  output wire [ZM_SYM_BUS-1:0] fo_xi;
  output wire [ZM_SYM_BUS-1:0] fo_xq;
  output wire [ZM_SYM_BUS-1:0] fo_yi;
  output wire [ZM_SYM_BUS-1:0] fo_yq;
  output wire [ZM_TAG_W-1:0] fo_tag;
  output reg fo_coarse_done;
  output reg fo_lock;
  output wire [31:0] fo_freq;
  output wire [ZM_NADAPT*ZM_PHASE_W-1:0] fo_phase;

  // NCO state
  reg [ZM_FOE_PH_W-1:0] fo_base;
  reg [ZM_FOE_PH_W-1:0] fo_freq_q;
  reg [ZM_FOE_SLOT_W-1:0] fo_seq;
  wire [ZM_FOE_SLOT_W-1:0] fo_due;
  wire [ZM_FOE_SLOT_W-1:0] fo_due_ahead;
  reg fo_due_valid;
  reg [ZM_FOE_PH_W-1:0] fo_due_jump;
  reg [ZM_FOE_PH_W-1:0] fo_due_step;

  // loop updates in flight
  reg [ZM_FOE_SLOTS-1:0] fo_slot_valid;
  reg [ZM_FOE_PH_W-1:0] fo_slot_jump[0:ZM_FOE_SLOTS-1];
  reg [ZM_FOE_PH_W-1:0] fo_slot_step[0:ZM_FOE_SLOTS-1];

  // lane phases
  reg [ZM_FOE_PH_W-1:0] fo_base_f1[0:GROUPS-1];
  reg [ZM_FOE_PH_W-1:0] fo_freq_copy[0:GROUPS-1];
  reg [ZM_FOE_PH_W-1:0] fo_base_next;
  reg [ZM_FOE_PH_W-1:0] fo_freq_next;
  reg [ZM_FOE_PH_W-1:0] fo_offset_f1[0:P-1];
  wire [ZM_PHASE_W-1:0] fo_index_f2[0:P-1];

  // data and sideband delay
  reg [ZM_SYM_BUS-1:0] fo_sym_pipe[0:3][0:DATA_LAT-1];
  reg [OUT_LAT-1:0] fo_valid_pipe;
  reg [ZM_TAG_W-1:0] fo_tag_pipe[0:OUT_LAT-1];
  reg [ZM_FOE_SLOT_W-1:0] fo_seq_pipe[0:OUT_LAT-1];

  // configuration and state
  wire fo_trn_en;
  wire fo_hold;
  wire [7:0] fo_lock_err;
  wire [ZM_FOE_LOCK_W-1:0] fo_lock_pilots;
  wire fo_run;
  wire fo_locked_next;
  wire [ZM_GAIN_W*(GAIN_LAT+1)-1:0] fo_gain_slices;
  wire [ZM_GAIN_W-1:0] fo_gain_e9;
  wire [ZM_GAIN_SHIFT_W-1:0] fo_kp;
  wire [ZM_GAIN_SHIFT_W:0] fo_ki;

  // pilot error
  wire [ZM_SW-1:0] fo_pilot_i[0:1];
  wire [ZM_SW-1:0] fo_pilot_q[0:1];
  reg [ZM_FOE_AT_IN_W-1:0] fo_pz_re_e1;
  reg [ZM_FOE_AT_IN_W-1:0] fo_pz_im_e1;
  wire [ZM_FOE_ANG_W-1:0] fo_pilot_angle;
  reg [ZM_FOE_AT_LAT:0] fo_pilot_pipe;
  reg [ZM_FOE_SLOT_W-1:0] fo_pilot_slot[0:ZM_FOE_AT_LAT];
  wire signed [ZM_FOE_PH_W-1:0] fo_error_ph;
  wire [ZM_FOE_ANG_W-1:0] fo_error_change;
  wire [ZM_FOE_ANG_W-1:0] fo_change_abs;
  reg [ZM_FOE_ANG_W-1:0] fo_prev_error;
  reg fo_prev_seen;
  reg fo_pilot_done;
  reg [ZM_FOE_SLOT_W-1:0] fo_pilot_done_slot;
  reg [ZM_FOE_PH_W-1:0] fo_pilot_jump;
  reg [ZM_FOE_PH_W-1:0] fo_pilot_step;
  reg fo_pilot_small;
  wire signed [ZM_FOE_PH_W-1:0] fo_change_ph;
  wire signed [ZM_FOE_PH_W-1:0] fo_change_step;
  wire fo_count_full;
  reg [ZM_FOE_PH_W-1:0] fo_pilot_aid;
  reg fo_update_done;
  reg [ZM_FOE_SLOT_W-1:0] fo_update_slot;
  reg [ZM_FOE_PH_W-1:0] fo_update_jump;
  reg [ZM_FOE_PH_W-1:0] fo_update_step;
  reg [ZM_FOE_LOCK_W-1:0] fo_lock_count;
  reg fo_locked;

  // Y pilot alignment
  localparam ALIGN_PROD_W = 2 * ZM_SW;
  localparam ALIGN_W = ALIGN_PROD_W + 1;
  reg [1:0] fo_align_turns;
  wire [1:0] fo_pilot_turns_y;
  reg [2:0] fo_align_pipe;
  reg [1:0] fo_align_turns_e1;
  reg [1:0] fo_align_turns_e2;
  reg signed [ALIGN_PROD_W-1:0] fo_align_ii_e1;
  reg signed [ALIGN_PROD_W-1:0] fo_align_qq_e1;
  reg signed [ALIGN_PROD_W-1:0] fo_align_qi_e1;
  reg signed [ALIGN_PROD_W-1:0] fo_align_iq_e1;
  reg signed [ALIGN_W-1:0] fo_align_re_e2;
  reg signed [ALIGN_W-1:0] fo_align_im_e2;
  wire [ALIGN_W-1:0] fo_align_re_abs;
  wire [ALIGN_W-1:0] fo_align_im_abs;
  reg fo_align_apart_e3;
  reg [1:0] fo_align_turns_e3;
  reg [1:0] fo_align_quarter_e3;

  // training residual
  wire fo_trn_done;
  wire [ZM_FOE_PH_W-1:0] fo_trn_step;
  wire [ZM_FOE_SLOT_W-1:0] fo_trn_slot;
  reg fo_trn_locked;
  wire fo_trn_small;
  wire fo_trn_apply;

  // coarse estimate
  wire [ZM_FOE_ANG_W-1:0] fo_coarse_angle;
  reg [ZM_FOE_AT_LAT-1:0] fo_coarse_pipe;
  wire fo_coarse_load;

  integer lane;
  integer part;
  integer stage;
  integer slot;
  integer group;

  // quadrant of a reference symbol from its sign bits
  function [1:0] quadrant;
    input [1:0] signs;
    begin
      quadrant = {signs[1], signs[1] ^ signs[0]};
    end
  endfunction

  assign fo_trn_en = cfg_foe_ctrl[ZM_FOE_CTRL_TRN_EN];
  assign fo_hold = cfg_foe_ctrl[ZM_FOE_CTRL_HOLD];
  assign fo_lock_err = cfg_foe_ctrl[ZM_FOE_CTRL_LOCK_ERR+:8];
  assign fo_lock_pilots = cfg_foe_ctrl[ZM_FOE_CTRL_LOCK_PILOTS+:ZM_FOE_LOCK_W];
  assign fo_run = fo_coarse_done && !fo_hold && (seq_state >= ZM_SEQ_FOE) &&
      (seq_state <= ZM_SEQ_LOCKED);

  // committed loop gains, taken at the pilot update stage
  zm_commit_stage #(
      .WIDTH(ZM_GAIN_W),
      .LAT(GAIN_LAT),
      .RESET_VALUE(ZM_RST_FOE_GAIN)
  ) u_gain (
      .clk(clk),
      .rst_n(rst_n),
      .cs_valid(sy_valid),
      .cs_tok(sy_tag[ZM_TAG_TOK]),
      .cs_pend(cm_pend_foe_gain),
      .cs_value(fo_gain_slices)
  );

  assign fo_gain_e9 = fo_gain_slices[GAIN_LAT*ZM_GAIN_W+:ZM_GAIN_W];
  assign fo_kp = fo_gain_e9[ZM_GAIN_KP+:ZM_GAIN_SHIFT_W];
  assign fo_ki = {1'b0, fo_gain_e9[ZM_GAIN_KI+:ZM_GAIN_SHIFT_W]} + ZM_FOE_KI_EXTRA;

  // coarse angle of the correlation sum
  zm_foe_atan u_coarse_atan (
      .clk(clk),
      .at_x(sy_corr_re[ZM_FOE_AT_IN_W-1:0]),
      .at_y(sy_corr_im[ZM_FOE_AT_IN_W-1:0]),
      .at_angle(fo_coarse_angle)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fo_coarse_pipe <= {ZM_FOE_AT_LAT{1'b0}};
    end else if (seq_clear) begin
      fo_coarse_pipe <= {ZM_FOE_AT_LAT{1'b0}};
    end else begin
      fo_coarse_pipe <= {fo_coarse_pipe[ZM_FOE_AT_LAT-2:0], sy_corr_valid};
    end
  end

  assign fo_coarse_load = fo_coarse_pipe[ZM_FOE_AT_LAT-1];

  // number the input beats
  assign fo_due = fo_seq + 1'b1;
  assign fo_due_ahead = sy_valid ? fo_seq + 5'd2 : fo_due;

  // Fetch the update due on the next beat one clock early to keep the slot
  // mux out of the NCO loop. Every update is written at least six clocks
  // before its fetch, so the early read never misses one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fo_due_valid <= 1'b0;
      fo_due_jump  <= {ZM_FOE_PH_W{1'b0}};
      fo_due_step  <= {ZM_FOE_PH_W{1'b0}};
    end else if (seq_clear || fo_coarse_load) begin
      fo_due_valid <= 1'b0;
    end else begin
      fo_due_valid <= fo_slot_valid[fo_due_ahead];
      fo_due_jump  <= fo_slot_jump[fo_due_ahead];
      fo_due_step  <= fo_slot_step[fo_due_ahead];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fo_seq <= {ZM_FOE_SLOT_W{1'b0}};
    end else if (sy_valid) begin
      fo_seq <= fo_seq + 1'b1;
    end
  end

  // advance the NCO after each beat
  always @(*) begin
    fo_base_next = fo_base;
    fo_freq_next = fo_freq_q;
    if (seq_clear) begin
      fo_base_next = {ZM_FOE_PH_W{1'b0}};
      fo_freq_next = {ZM_FOE_PH_W{1'b0}};
    end else if (fo_coarse_load) begin
      fo_freq_next = {fo_coarse_angle, {ZM_FOE_ANG_TO_PH{1'b0}}};
      if (sy_valid) begin
        fo_base_next = fo_base + (fo_freq_q << LANE_BITS);
      end
    end else if (sy_valid) begin
      if (fo_due_valid) begin
        fo_base_next = fo_base + (fo_freq_q << LANE_BITS) + fo_due_jump;
        fo_freq_next = fo_freq_q + fo_due_step;
      end else begin
        fo_base_next = fo_base + (fo_freq_q << LANE_BITS);
      end
    end
  end

  // Keep one copy of the word per group of eight lanes to split its fanout.
  // Every copy loads the same next value as the word itself.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fo_base <= {ZM_FOE_PH_W{1'b0}};
      fo_freq_q <= {ZM_FOE_PH_W{1'b0}};
      fo_coarse_done <= 1'b0;
      for (group = 0; group < GROUPS; group = group + 1) begin
        fo_freq_copy[group] <= {ZM_FOE_PH_W{1'b0}};
      end
    end else begin
      fo_base   <= fo_base_next;
      fo_freq_q <= fo_freq_next;
      for (group = 0; group < GROUPS; group = group + 1) begin
        fo_freq_copy[group] <= fo_freq_next;
      end
      if (seq_clear) begin
        fo_coarse_done <= 1'b0;
      end else if (fo_coarse_load) begin
        fo_coarse_done <= 1'b1;
      end
    end
  end

  assign fo_freq = {{(32 - ZM_FOE_PH_W) {fo_freq_q[ZM_FOE_PH_W-1]}}, fo_freq_q};

  // hold updates until their beat comes up
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fo_slot_valid <= {ZM_FOE_SLOTS{1'b0}};
      for (slot = 0; slot < ZM_FOE_SLOTS; slot = slot + 1) begin
        fo_slot_jump[slot] <= {ZM_FOE_PH_W{1'b0}};
        fo_slot_step[slot] <= {ZM_FOE_PH_W{1'b0}};
      end
    end else if (seq_clear || fo_coarse_load) begin
      fo_slot_valid <= {ZM_FOE_SLOTS{1'b0}};
    end else begin
      if (sy_valid) begin
        fo_slot_valid[fo_due] <= 1'b0;
      end
      if (fo_update_done) begin
        fo_slot_valid[fo_update_slot] <= 1'b1;
        fo_slot_jump[fo_update_slot]  <= fo_update_jump;
        fo_slot_step[fo_update_slot]  <= fo_update_step;
      end
      if (fo_trn_apply) begin
        fo_slot_valid[fo_trn_slot] <= 1'b1;
        fo_slot_jump[fo_trn_slot]  <= {ZM_FOE_PH_W{1'b0}};
        fo_slot_step[fo_trn_slot]  <= fo_trn_step;
      end
    end
  end

  // lane offsets from the replicated word and base
  always @(posedge clk) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      fo_base_f1[group] <= fo_base + ROUND_HALF;
    end
    for (lane = 0; lane < P; lane = lane + 1) begin
      fo_offset_f1[lane] <= fo_freq_copy[lane/GROUP_LANES] * lane[ZM_FOE_PH_W-1:0];
    end
  end

  // rotate each lane by its phase
  genvar gl;
  generate
    for (gl = 0; gl < P; gl = gl + 1) begin : g_lane
      zm_foe_lane #(
          .P(P)
      ) u_lane (
          .clk         (clk),
          .fl_base_f1  (fo_base_f1[gl/GROUP_LANES]),
          .fl_offset_f1(fo_offset_f1[gl]),
          .fl_index_f2 (fo_index_f2[gl]),
          .fl_xi       (fo_sym_pipe[0][DATA_LAT-1][gl*ZM_SW+:ZM_SW]),
          .fl_xq       (fo_sym_pipe[1][DATA_LAT-1][gl*ZM_SW+:ZM_SW]),
          .fl_yi       (fo_sym_pipe[2][DATA_LAT-1][gl*ZM_SW+:ZM_SW]),
          .fl_yq       (fo_sym_pipe[3][DATA_LAT-1][gl*ZM_SW+:ZM_SW]),
          .fl_out_xi   (fo_xi[gl*ZM_SW+:ZM_SW]),
          .fl_out_xq   (fo_xq[gl*ZM_SW+:ZM_SW]),
          .fl_out_yi   (fo_yi[gl*ZM_SW+:ZM_SW]),
          .fl_out_yq   (fo_yq[gl*ZM_SW+:ZM_SW])
      );
    end
  endgenerate

  // delay symbols to meet their sine and cosine
  always @(posedge clk) begin
    fo_sym_pipe[0][0] <= sy_xi;
    fo_sym_pipe[1][0] <= sy_xq;
    fo_sym_pipe[2][0] <= sy_yi;
    fo_sym_pipe[3][0] <= sy_yq;
    for (part = 0; part < 4; part = part + 1) begin
      for (stage = 1; stage < DATA_LAT; stage = stage + 1) begin
        fo_sym_pipe[part][stage] <= fo_sym_pipe[part][stage-1];
      end
    end
  end

  // carry valid, tags and beat number to the output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fo_valid_pipe <= {OUT_LAT{1'b0}};
    end else begin
      fo_valid_pipe <= {fo_valid_pipe[OUT_LAT-2:0], sy_valid};
    end
  end

  always @(posedge clk) begin
    fo_tag_pipe[0] <= sy_tag;
    fo_seq_pipe[0] <= fo_seq;
    for (stage = 1; stage < OUT_LAT; stage = stage + 1) begin
      fo_tag_pipe[stage] <= fo_tag_pipe[stage-1];
      fo_seq_pipe[stage] <= fo_seq_pipe[stage-1];
    end
  end

  assign fo_valid = fo_valid_pipe[OUT_LAT-1];

  // table phases of the adaptation lanes, aligned with the output beat
  wire [ZM_NADAPT*ZM_PHASE_W-1:0] fo_index_adapt_f2;
  genvar adapt_lane;
  generate
    for (adapt_lane = 0; adapt_lane < ZM_NADAPT; adapt_lane = adapt_lane + 1) begin : g_phase_out
      assign fo_index_adapt_f2[adapt_lane*ZM_PHASE_W+:ZM_PHASE_W] = fo_index_f2[adapt_lane];
    end
  endgenerate

  zm_delay #(
      .WIDTH(ZM_NADAPT * ZM_PHASE_W),
      .DEPTH(OUT_LAT - PHASE_LAT)
  ) u_phase_out (
      .clk   (clk),
      .dl_in (fo_index_adapt_f2),
      .dl_out(fo_phase)
  );
  assign fo_tag = fo_tag_pipe[OUT_LAT-1];

  // turn the pilots by their references and add them
  zm_foe_quarter u_pilot_x (
      .qt_in_i (fo_xi[ZM_SW-1:0]),
      .qt_in_q (fo_xq[ZM_SW-1:0]),
      .qt_turns(quadrant(fo_tag[ZM_TAG_REFX+:2])),
      .qt_out_i(fo_pilot_i[0]),
      .qt_out_q(fo_pilot_q[0])
  );

  assign fo_pilot_turns_y = quadrant(fo_tag[ZM_TAG_REFY+:2]) + fo_align_turns;

  zm_foe_quarter u_pilot_y (
      .qt_in_i (fo_yi[ZM_SW-1:0]),
      .qt_in_q (fo_yq[ZM_SW-1:0]),
      .qt_turns(fo_pilot_turns_y),
      .qt_out_i(fo_pilot_i[1]),
      .qt_out_q(fo_pilot_q[1])
  );

  always @(posedge clk) begin
    fo_pz_re_e1 <= {{(ZM_FOE_AT_IN_W - ZM_SW) {fo_pilot_i[0][ZM_SW-1]}}, fo_pilot_i[0]} +
        {{(ZM_FOE_AT_IN_W - ZM_SW) {fo_pilot_i[1][ZM_SW-1]}}, fo_pilot_i[1]};
    fo_pz_im_e1 <= {{(ZM_FOE_AT_IN_W - ZM_SW) {fo_pilot_q[0][ZM_SW-1]}}, fo_pilot_q[0]} +
        {{(ZM_FOE_AT_IN_W - ZM_SW) {fo_pilot_q[1][ZM_SW-1]}}, fo_pilot_q[1]};
  end

  // The outputs can arrive with any relative carrier phase, half a turn
  // after a row exchange for example, and opposite pilots would cancel in
  // the sum. Turn Y by quarters towards X whenever the two pilots are more
  // than a quarter turn apart, from the product x * conj(y).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fo_align_pipe <= 3'd0;
    end else if (seq_clear || fo_coarse_load) begin
      fo_align_pipe <= 3'd0;
    end else begin
      fo_align_pipe <= {fo_align_pipe[1:0], fo_valid && fo_tag[ZM_TAG_PLT] && fo_run};
    end
  end

  always @(posedge clk) begin
    fo_align_turns_e1 <= fo_align_turns;
    fo_align_ii_e1 <= $signed(fo_pilot_i[0]) * $signed(fo_pilot_i[1]);
    fo_align_qq_e1 <= $signed(fo_pilot_q[0]) * $signed(fo_pilot_q[1]);
    fo_align_qi_e1 <= $signed(fo_pilot_q[0]) * $signed(fo_pilot_i[1]);
    fo_align_iq_e1 <= $signed(fo_pilot_i[0]) * $signed(fo_pilot_q[1]);
    fo_align_turns_e2 <= fo_align_turns_e1;
    fo_align_re_e2 <= {fo_align_ii_e1[ALIGN_PROD_W-1], fo_align_ii_e1} +
        {fo_align_qq_e1[ALIGN_PROD_W-1], fo_align_qq_e1};
    fo_align_im_e2 <= {fo_align_qi_e1[ALIGN_PROD_W-1], fo_align_qi_e1} -
        {fo_align_iq_e1[ALIGN_PROD_W-1], fo_align_iq_e1};
  end

  // nearest quarter turn of a product with a negative real part
  assign fo_align_re_abs = fo_align_re_e2[ALIGN_W-1] ? -fo_align_re_e2 : fo_align_re_e2;
  assign fo_align_im_abs = fo_align_im_e2[ALIGN_W-1] ? -fo_align_im_e2 : fo_align_im_e2;

  always @(posedge clk) begin
    fo_align_apart_e3 <= fo_align_re_e2[ALIGN_W-1];
    fo_align_turns_e3 <= fo_align_turns_e2;
    fo_align_quarter_e3 <= (fo_align_re_abs >= fo_align_im_abs) ? 2'd2 :
        (fo_align_im_e2[ALIGN_W-1] ? 2'd3 : 2'd1);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fo_align_turns <= 2'd0;
    end else if (seq_clear || fo_coarse_load) begin
      fo_align_turns <= 2'd0;
    end else if (fo_align_pipe[2] && fo_align_apart_e3) begin
      fo_align_turns <= fo_align_turns_e3 - fo_align_quarter_e3;
    end
  end

  zm_foe_atan u_pilot_atan (
      .clk(clk),
      .at_x(fo_pz_re_e1),
      .at_y(fo_pz_im_e1),
      .at_angle(fo_pilot_angle)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fo_pilot_pipe <= {(ZM_FOE_AT_LAT + 1) {1'b0}};
    end else if (seq_clear || fo_coarse_load) begin
      fo_pilot_pipe <= {(ZM_FOE_AT_LAT + 1) {1'b0}};
    end else begin
      fo_pilot_pipe <= {fo_pilot_pipe[ZM_FOE_AT_LAT-1:0], fo_valid && fo_tag[ZM_TAG_PLT] && fo_run};
    end
  end

  always @(posedge clk) begin
    fo_pilot_slot[0] <= fo_seq_pipe[OUT_LAT-1];
    for (stage = 1; stage <= ZM_FOE_AT_LAT; stage = stage + 1) begin
      fo_pilot_slot[stage] <= fo_pilot_slot[stage-1];
    end
  end

  // scale the pilot error by the loop gains
  assign fo_error_ph = {fo_pilot_angle, {ZM_FOE_ANG_TO_PH{1'b0}}};
  assign fo_error_change = fo_pilot_angle - fo_prev_error;
  assign fo_change_abs = fo_error_change[ZM_FOE_ANG_W-1] ? -fo_error_change : fo_error_change;
  assign fo_change_ph = {fo_error_change, {ZM_FOE_ANG_TO_PH{1'b0}}};
  assign fo_change_step = fo_change_ph >>> AID_SHIFT;
  assign fo_count_full = &fo_lock_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fo_pilot_done <= 1'b0;
      fo_pilot_done_slot <= {ZM_FOE_SLOT_W{1'b0}};
      fo_pilot_jump <= {ZM_FOE_PH_W{1'b0}};
      fo_pilot_step <= {ZM_FOE_PH_W{1'b0}};
      fo_pilot_small <= 1'b0;
      fo_pilot_aid <= {ZM_FOE_PH_W{1'b0}};
    end else begin
      fo_pilot_done <= fo_pilot_pipe[ZM_FOE_AT_LAT] && !seq_clear && !fo_coarse_load;
      fo_pilot_done_slot <= fo_pilot_slot[ZM_FOE_AT_LAT];
      fo_pilot_jump <= fo_error_ph >>> fo_kp;
      fo_pilot_step <= fo_error_ph >>> fo_ki;
      fo_pilot_small <= fo_prev_seen && (fo_change_abs < {2'b00, fo_lock_err, 6'd0});
      fo_pilot_aid <= (fo_prev_seen && !fo_count_full) ? fo_change_step : {ZM_FOE_PH_W{1'b0}};
    end
  end

  // Add the frequency aid in a stage of its own. The pilot-to-pilot change
  // of the error is a frequency detector that does not wrap with the phase,
  // so it pulls in the residual that a training leaves, which the phase
  // loop alone cannot. It is shifted by log2(P) more than the integral
  // path, so its gain times the loop delay in pilots is one half at every P.
  // It runs until the lock count is full rather than until the lock flag is
  // set, because at P=64 the flag comes after half a time constant.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fo_update_done <= 1'b0;
      fo_update_slot <= {ZM_FOE_SLOT_W{1'b0}};
      fo_update_jump <= {ZM_FOE_PH_W{1'b0}};
      fo_update_step <= {ZM_FOE_PH_W{1'b0}};
    end else begin
      fo_update_done <= fo_pilot_done && !seq_clear && !fo_coarse_load;
      fo_update_slot <= fo_pilot_done_slot;
      fo_update_jump <= fo_pilot_jump;
      fo_update_step <= fo_pilot_step + fo_pilot_aid;
    end
  end

  // remember the last pilot error
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fo_prev_error <= {ZM_FOE_ANG_W{1'b0}};
      fo_prev_seen  <= 1'b0;
    end else if (seq_clear || fo_coarse_load) begin
      fo_prev_seen <= 1'b0;
    end else if (fo_pilot_pipe[ZM_FOE_AT_LAT]) begin
      fo_prev_error <= fo_pilot_angle;
      fo_prev_seen  <= 1'b1;
    end
  end

  // Count settled pilots. A pilot outside the threshold takes away
  // ZM_FOE_LOCK_DROP counts rather than all of them, and the lock holds
  // until the count is empty, so single noisy pilots do not toggle it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fo_lock_count <= {ZM_FOE_LOCK_W{1'b0}};
    end else if (seq_clear || fo_coarse_load) begin
      fo_lock_count <= {ZM_FOE_LOCK_W{1'b0}};
    end else if (fo_pilot_done) begin
      if (!fo_pilot_small) begin
        fo_lock_count <= (fo_lock_count > ZM_FOE_LOCK_DROP) ?
            fo_lock_count - ZM_FOE_LOCK_DROP : {ZM_FOE_LOCK_W{1'b0}};
      end else if (fo_lock_count != {ZM_FOE_LOCK_W{1'b1}}) begin
        fo_lock_count <= fo_lock_count + 1'b1;
      end
    end
  end

  assign fo_locked_next = (seq_clear || fo_coarse_load) ? 1'b0 :
      (fo_lock_count >= fo_lock_pilots) ? 1'b1 :
      (fo_lock_count == {ZM_FOE_LOCK_W{1'b0}}) ? 1'b0 : fo_locked;

  // Register the lock from the next flag, so that the flag keeps its clock
  // at the port and only the run condition, which follows the inputs
  // seq_state and HOLD, arrives a clock late.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fo_locked <= 1'b0;
      fo_lock   <= 1'b0;
    end else begin
      fo_locked <= fo_locked_next;
      fo_lock   <= fo_run && fo_locked_next;
    end
  end

  // Take the lock flag as the last training beat leaves. A locked loop
  // ignores a training residual under 1/256 Rs, which is mostly the phase
  // noise of the 32-symbol lag, and still takes a larger one, which is a
  // step of the offset or a pilot alias a multiple of 1/64 Rs away.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fo_trn_locked <= 1'b0;
    end else if (fo_valid && fo_tag[ZM_TAG_TRN] && fo_tag[ZM_TAG_BEAT+:ZM_BEAT_W] == LAST_TRN_BEAT) begin
      fo_trn_locked <= fo_locked;
    end
  end

  assign fo_trn_small = (&fo_trn_step[ZM_FOE_PH_W-1:TRN_SMALL_BIT]) ||
      !(|fo_trn_step[ZM_FOE_PH_W-1:TRN_SMALL_BIT]);
  assign fo_trn_apply = fo_trn_done && !(fo_trn_locked && fo_trn_small);

  // estimate the residual from each training
  zm_foe_trn #(
      .P(P)
  ) u_trn (
      .clk(clk),
      .rst_n(rst_n),
      .tn_clear(seq_clear || fo_coarse_load),
      .tn_valid(fo_valid),
      .tn_xi(fo_xi),
      .tn_xq(fo_xq),
      .tn_yi(fo_yi),
      .tn_yq(fo_yq),
      .tn_tag(fo_tag),
      .tn_seq(fo_seq_pipe[OUT_LAT-1]),
      .tn_enable(fo_run && fo_trn_en),
      .tn_done(fo_trn_done),
      .tn_step(fo_trn_step),
      .tn_slot(fo_trn_slot)
  );

endmodule
