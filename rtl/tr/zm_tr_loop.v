// Timing loop filter

module zm_tr_loop #(
    parameter P = 64,
    parameter DELAY = 2,
    parameter RING_W = 1,
    parameter ENTRY_W = 23
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            lp_run,
    input  wire                            lp_valid,
    input  wire                            lp_first,
    input  wire                            lp_last,
    input  wire        [       RING_W-1:0] lp_slot,
    input  wire signed [           40-1:0] lp_err,
    input  wire signed [           40-1:0] lp_level,
    input  wire        [             15:0] lp_gain,
    input  wire        [              2:0] lp_acq,
    input  wire        [              3:0] lp_recenter,
    input  wire        [              7:0] lp_lock_thr,
    input  wire                            lp_aid_enable,
    input  wire        [              3:0] lp_aid_rounds_max,
    input  wire        [              7:0] lp_aid_threshold,
    input  wire        [              9:0] lp_path_clocks,
    output wire        [DELAY*ENTRY_W-1:0] lp_ring,
    output reg signed  [             16:0] lp_word,
    output reg                             lp_word_load,
    output reg                             lp_lock,
    output reg         [              2:0] lp_gear,
    output reg                             lp_aid,
    output wire        [              3:0] lp_aid_rounds,
    output reg                             lp_slipped
);

  `include "zm_params.vh"
  `include "zm_regs.vh"
  `include "zm_tr.vh"

  localparam WIDE_W = 72;
  localparam SHIFT_W = 6;
  localparam COUNT_W = 5;
  localparam signed [ZM_TR_T_W-1:0] T_HIGH = (ZM_TR_RANGE + 1) * 65536;
  localparam signed [ZM_TR_T_W-1:0] T_LOW = -ZM_TR_RANGE * 65536;
  localparam signed [ZM_TR_T_W-1:0] T_WRAP = 2 * 65536;
  localparam signed [WIDE_W-1:0] F_MAX = 72'sh0_FFFF_FFFF;
  localparam signed [WIDE_W-1:0] F_MIN = -72'sh1_0000_0000;
  localparam signed [WIDE_W-1:0] G_MAX = 72'sh1_FFFF_FFFF;
  localparam signed [WIDE_W-1:0] G_MIN = -72'sh2_0000_0000;
  localparam signed [WIDE_W-1:0] STEP_MAX = ZM_TR_STEP_MAX;
  localparam AID_SLOT_W = ZM_TR_AID_SLOT_W;
  localparam AID_ENTRY_W = ZM_TR_AID_ENTRY_W;
  localparam AID_DELTA_W = ZM_TR_AID_DELTA_W;
  localparam integer AID_SLOT_LAST_INT = ZM_TR_AID_SLOTS - 1;
  localparam integer AID_AHEAD_INT = ZM_TR_AID_AHEAD;
  localparam [AID_SLOT_W-1:0] AID_SLOT_LAST = AID_SLOT_LAST_INT[AID_SLOT_W-1:0];
  localparam [AID_SLOT_W-1:0] AID_SLOT_FIRST = 1;
  localparam [COUNT_W-1:0] AID_AHEAD = AID_AHEAD_INT[COUNT_W-1:0];
  localparam PATH_M_W = ZM_TR_PATH_M_W;
  localparam PATH_PTR_W = ZM_TR_PATH_PTR_W;
  localparam PHASE_W = ZM_TR_PHASE_W;
  localparam PRODUCT_W = ZM_SYNTH_W + 17;
  localparam DRIFT_W = ZM_TR_G_W + 2;
  localparam integer PATH_ROUND_INT = ZM_TR_WORD_LAT - 1 + ZM_TR_BLOCK / 2;
  localparam integer PATH_BLOCKS_W = ZM_TR_PATH_CLOCKS_W + 1;
  localparam integer PATH_SKIP_INT = DELAY - 1;
  localparam integer PATH_WORDS_INT = ZM_TR_PATH_WORDS;
  localparam [PATH_BLOCKS_W-1:0] PATH_ROUND = PATH_ROUND_INT[PATH_BLOCKS_W-1:0];
  localparam [PATH_BLOCKS_W-1:0] PATH_SKIP = PATH_SKIP_INT[PATH_BLOCKS_W-1:0];
  localparam [PATH_BLOCKS_W-1:0] PATH_WORDS = PATH_WORDS_INT[PATH_BLOCKS_W-1:0];
  localparam signed [16:0] WORD_PHASE = ZM_TR_WORD_PHASE;

  // block sums
  reg signed [ZM_TR_SUM_W-1:0] lp_err_acc_q;
  reg signed [ZM_TR_SUM_W-1:0] lp_level_acc_q;
  reg lp_done_a1;
  reg [RING_W-1:0] lp_slot_a1;
  reg [4:0] lp_kp_gain_a1;
  reg [4:0] lp_ki_gain_a1;

  // scaled statistics and shifts
  reg signed [ZM_TR_SUM_W-1:0] lp_eps_u1;
  reg signed [ZM_TR_SUM_W-1:0] lp_rho_u1;
  reg [SHIFT_W-1:0] lp_kp_u1;
  reg [SHIFT_W-1:0] lp_ki_u1;
  reg lp_done_u1;
  reg [RING_W-1:0] lp_slot_u1;

  // update terms
  reg signed [WIDE_W-1:0] lp_step_u2;
  reg signed [WIDE_W-1:0] lp_int_u2;
  reg signed [WIDE_W-1:0] lp_rec_u2;
  reg signed [ZM_TR_SUM_W-1:0] lp_rf_step_u2;
  reg lp_aid_u2;
  reg lp_preset_u2;
  reg lp_done_u2;
  reg [RING_W-1:0] lp_slot_u2;

  // loop state
  reg signed [ZM_TR_T_W-1:0] lp_t_q;
  reg signed [ZM_TR_F_W-1:0] lp_f_q;
  reg signed [ZM_TR_G_W-1:0] lp_g_q;
  reg signed [ZM_TR_G_W-1:0] lp_rate_q;
  reg signed [ZM_TR_SUM_W-1:0] lp_rf_q;
  reg [COUNT_W-1:0] lp_lock_count_q;
  reg [COUNT_W-1:0] lp_gear_count_q;
  reg lp_fresh_q;
  reg [ENTRY_W-1:0] lp_ring_q[0:DELAY-1];

  // word path compensation
  reg [PATH_BLOCKS_W-1:0] lp_path_blocks_q;
  reg [PATH_M_W-1:0] lp_path_words_q;
  reg lp_updated_q;
  reg lp_path_c1;
  reg signed [PHASE_W-1:0] lp_phase_new_c1;
  reg signed [PHASE_W-1:0] lp_phase_old_c1;
  reg [PATH_PTR_W-1:0] lp_path_ptr_q;
  reg signed [PHASE_W-1:0] lp_path_line_q[0:ZM_TR_PATH_WORDS-1];
  reg signed [PHASE_W:0] lp_comp_step_q;
  reg signed [DRIFT_W-1:0] lp_drift_q;
  reg signed [PHASE_W:0] lp_comp_u2;
  reg signed [ZM_TR_T_W-1:0] lp_comp_q;
  reg signed [ZM_TR_T_W-1:0] lp_own_q;
  wire signed [PRODUCT_W-1:0] lp_phase_product;
  wire [PATH_PTR_W-1:0] lp_path_old_slot;
  wire [PATH_BLOCKS_W-1:0] lp_path_rounded;
  wire [PATH_BLOCKS_W-1:0] lp_path_excess;
  wire signed [PHASE_W:0] lp_comp_next;
  wire signed [DRIFT_W-1:0] lp_comp_next_wide;
  wire signed [DRIFT_W-1:0] lp_rate_drift;
  wire signed [WIDE_W-1:0] lp_drift_wide;
  wire signed [WIDE_W-1:0] lp_own_wide;
  integer word;

  wire [4:0] lp_kp_gain;
  wire [4:0] lp_ki_gain;
  wire [SHIFT_W-1:0] lp_kp_geared;
  wire [SHIFT_W-1:0] lp_ki_geared;
  wire signed [WIDE_W-1:0] lp_eps_wide;
  wire signed [WIDE_W-1:0] lp_step_raw;
  wire signed [WIDE_W-1:0] lp_f_sum;
  wire signed [WIDE_W-1:0] lp_f_clamped;
  wire signed [ZM_TR_G_W-1:0] lp_g_clamped;
  wire signed [WIDE_W-1:0] lp_step_clamped;
  reg lp_beyond_q;
  wire signed [ZM_TR_G_W-1:0] lp_excess;
  wire signed [ZM_TR_T_W-1:0] lp_t_sum;
  wire lp_wrap_high;
  wire lp_wrap_low;
  wire signed [ZM_TR_T_W-1:0] lp_t_next;
  wire signed [ZM_TR_SUM_W-1:0] lp_rf_next;
  wire signed [ZM_TR_SUM_W-1:0] lp_threshold;
  wire lp_good;
  wire lp_bad;
  wire lp_slip;
  integer entry;

  // frequency aid on the block statistics
  wire [ZM_TR_AID_SLOTS*AID_ENTRY_W-1:0] lp_aid_ring;
  wire [AID_ENTRY_W-1:0] lp_aid_entry;
  wire lp_aid_entry_active;
  wire lp_aid_entry_load;
  wire lp_aid_entry_preset;
  wire signed [AID_DELTA_W-1:0] lp_aid_entry_delta;
  wire signed [WIDE_W-1:0] lp_aid_delta_wide;
  reg [AID_SLOT_W-1:0] lp_aid_slot_q;
  reg [COUNT_W-1:0] lp_aid_primed_q;

  zm_tr_aid #(
      .P      (P),
      .SLOTS  (ZM_TR_AID_SLOTS),
      .ENTRY_W(AID_ENTRY_W)
  ) u_aid (
      .clk          (clk),
      .rst_n        (rst_n),
      .ai_run       (lp_run),
      .ai_enable    (lp_aid_enable),
      .ai_rounds_max(lp_aid_rounds_max),
      .ai_threshold (lp_aid_threshold),
      .ai_valid     (lp_done_u1),
      .ai_level     (lp_rho_u1),
      .ai_err       (lp_eps_u1),
      .ai_ring      (lp_aid_ring),
      .ai_rounds    (lp_aid_rounds)
  );

  // Updates before the first aid entry of the run use the start entry (active when enabled),
  // because the ring slots they would read are not written yet.
  assign lp_aid_entry = lp_aid_ring[lp_aid_slot_q*AID_ENTRY_W+:AID_ENTRY_W];
  assign lp_aid_entry_active = (lp_aid_primed_q == AID_AHEAD) ? lp_aid_entry[AID_ENTRY_W-1] : lp_aid_enable;
  assign lp_aid_entry_load = (lp_aid_primed_q == AID_AHEAD) && lp_aid_entry[AID_ENTRY_W-2];
  assign lp_aid_entry_preset = (lp_aid_primed_q == AID_AHEAD) && lp_aid_entry[AID_ENTRY_W-3];
  assign lp_aid_entry_delta = (lp_aid_primed_q == AID_AHEAD) ? lp_aid_entry[AID_DELTA_W-1:0] : {AID_DELTA_W{1'b0}};
  assign lp_aid_delta_wide = {
    {(WIDE_W - AID_DELTA_W) {lp_aid_entry_delta[AID_DELTA_W-1]}}, lp_aid_entry_delta
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_aid_slot_q   <= AID_SLOT_FIRST;
      lp_aid_primed_q <= {COUNT_W{1'b0}};
    end else if (!lp_run) begin
      lp_aid_slot_q   <= AID_SLOT_FIRST;
      lp_aid_primed_q <= {COUNT_W{1'b0}};
    end else if (lp_done_u1) begin
      lp_aid_slot_q <= (lp_aid_slot_q == AID_SLOT_LAST) ? {AID_SLOT_W{1'b0}} : lp_aid_slot_q + 1'b1;
      if (lp_aid_primed_q != AID_AHEAD) begin
        lp_aid_primed_q <= lp_aid_primed_q + 1'b1;
      end
    end
  end

  // accumulate the block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_err_acc_q <= {ZM_TR_SUM_W{1'b0}};
      lp_level_acc_q <= {ZM_TR_SUM_W{1'b0}};
      lp_done_a1 <= 1'b0;
      lp_slot_a1 <= {RING_W{1'b0}};
      lp_kp_gain_a1 <= ZM_RST_TR_GAIN[ZM_GAIN_KP+:ZM_GAIN_SHIFT_W];
      lp_ki_gain_a1 <= ZM_RST_TR_GAIN[ZM_GAIN_KI+:ZM_GAIN_SHIFT_W];
    end else if (!lp_run) begin
      lp_err_acc_q <= {ZM_TR_SUM_W{1'b0}};
      lp_level_acc_q <= {ZM_TR_SUM_W{1'b0}};
      lp_done_a1 <= 1'b0;
      lp_slot_a1 <= {RING_W{1'b0}};
    end else begin
      lp_done_a1 <= lp_valid && lp_last;
      if (lp_valid) begin
        lp_err_acc_q   <= (lp_first ? {ZM_TR_SUM_W{1'b0}} : lp_err_acc_q) + lp_err;
        lp_level_acc_q <= (lp_first ? {ZM_TR_SUM_W{1'b0}} : lp_level_acc_q) + lp_level;
      end
      if (lp_valid && lp_last) begin
        lp_slot_a1 <= lp_slot;
        lp_kp_gain_a1 <= lp_gain[ZM_GAIN_KP+:ZM_GAIN_SHIFT_W];
        lp_ki_gain_a1 <= lp_gain[ZM_GAIN_KI+:ZM_GAIN_SHIFT_W];
      end
    end
  end

  // scale and select the gear
  assign lp_kp_gain = lp_kp_gain_a1;
  assign lp_ki_gain = lp_ki_gain_a1;
  assign lp_kp_geared = ({1'b0, lp_kp_gain} > {3'b000, lp_gear}) ? {1'b0, lp_kp_gain} - {3'b000, lp_gear} : {SHIFT_W{1'b0}};
  assign lp_ki_geared = ({1'b0, lp_ki_gain} > {2'b00, lp_gear, 1'b0}) ? {1'b0, lp_ki_gain} - {2'b00, lp_gear, 1'b0} : {SHIFT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_eps_u1  <= {ZM_TR_SUM_W{1'b0}};
      lp_rho_u1  <= {ZM_TR_SUM_W{1'b0}};
      lp_kp_u1   <= {SHIFT_W{1'b0}};
      lp_ki_u1   <= {SHIFT_W{1'b0}};
      lp_done_u1 <= 1'b0;
      lp_slot_u1 <= {RING_W{1'b0}};
    end else begin
      lp_done_u1 <= lp_run && lp_done_a1;
      lp_eps_u1  <= lp_err_acc_q >>> (ZM_TR_TERMS_LOG - 2);
      lp_rho_u1  <= lp_level_acc_q >>> (ZM_TR_TERMS_LOG - 2);
      lp_kp_u1   <= lp_kp_geared;
      lp_ki_u1   <= lp_ki_geared;
      lp_slot_u1 <= lp_slot_a1;
    end
  end

  // Size the compensation window from the path. The path is held for the whole run,
  // so the window length is static while the loop runs.
  assign lp_path_rounded = ({1'b0, lp_path_clocks} + PATH_ROUND) >> ZM_TR_BLOCK_W;
  assign lp_path_excess  = lp_path_blocks_q - PATH_SKIP;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_path_blocks_q <= {PATH_BLOCKS_W{1'b0}};
      lp_path_words_q  <= {PATH_M_W{1'b0}};
    end else begin
      lp_path_blocks_q <= lp_path_rounded;
      if (lp_path_blocks_q <= PATH_SKIP) begin
        lp_path_words_q <= {PATH_M_W{1'b0}};
      end else if (lp_path_excess >= PATH_WORDS) begin
        lp_path_words_q <= PATH_WORDS[PATH_M_W-1:0];
      end else begin
        lp_path_words_q <= lp_path_excess[PATH_M_W-1:0];
      end
    end
  end

  // phase of the newest word and of the word that leaves the window
  assign lp_phase_product = lp_word * WORD_PHASE;
  assign lp_path_old_slot = lp_path_ptr_q - lp_path_words_q[PATH_PTR_W-1:0];
  assign lp_comp_next = {lp_phase_old_c1[PHASE_W-1], lp_phase_old_c1} - {lp_phase_new_c1[PHASE_W-1], lp_phase_new_c1};
  assign lp_comp_next_wide = {{(DRIFT_W - PHASE_W - 1) {lp_comp_next[PHASE_W]}}, lp_comp_next};
  assign lp_rate_drift = {{(DRIFT_W - ZM_TR_G_W) {lp_rate_q[ZM_TR_G_W-1]}}, lp_rate_q};

  // The two stages end three clocks after the update, inside the shortest block of four
  // clocks (P = 64), so the next update always finds the change of this one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_updated_q <= 1'b0;
      lp_path_c1 <= 1'b0;
      lp_phase_new_c1 <= {PHASE_W{1'b0}};
      lp_phase_old_c1 <= {PHASE_W{1'b0}};
      lp_path_ptr_q <= {PATH_PTR_W{1'b0}};
      lp_comp_step_q <= {(PHASE_W + 1) {1'b0}};
      lp_drift_q <= {DRIFT_W{1'b0}};
      for (word = 0; word < ZM_TR_PATH_WORDS; word = word + 1) begin
        lp_path_line_q[word] <= {PHASE_W{1'b0}};
      end
    end else if (!lp_run) begin
      lp_updated_q <= 1'b0;
      lp_path_c1 <= 1'b0;
      lp_phase_new_c1 <= {PHASE_W{1'b0}};
      lp_phase_old_c1 <= {PHASE_W{1'b0}};
      lp_path_ptr_q <= {PATH_PTR_W{1'b0}};
      lp_comp_step_q <= {(PHASE_W + 1) {1'b0}};
      lp_drift_q <= {DRIFT_W{1'b0}};
      for (word = 0; word < ZM_TR_PATH_WORDS; word = word + 1) begin
        lp_path_line_q[word] <= {PHASE_W{1'b0}};
      end
    end else begin
      lp_updated_q <= lp_done_u2;
      lp_path_c1   <= lp_updated_q;

      // An empty window reads the newest word back, so the compensation does not move.
      if (lp_updated_q) begin
        lp_phase_new_c1 <= lp_phase_product[16+:PHASE_W];
        lp_phase_old_c1 <= (lp_path_words_q == {PATH_M_W{1'b0}}) ? lp_phase_product[16+:PHASE_W] :
            lp_path_line_q[lp_path_old_slot];
      end

      // Fold the rate into the change, which holds until the next update because the
      // rate moves only with the integrator.
      if (lp_path_c1) begin
        lp_path_line_q[lp_path_ptr_q] <= lp_phase_new_c1;
        lp_path_ptr_q <= lp_path_ptr_q + 1'b1;
        lp_comp_step_q <= lp_comp_next;
        lp_drift_q <= lp_comp_next_wide - lp_rate_drift;
      end
    end
  end

  // offset built up by the loop itself
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_own_q <= {ZM_TR_T_W{1'b0}};
    end else begin
      lp_own_q <= lp_t_q - lp_comp_q;
    end
  end

  // form the proportional, integral and recentering terms
  assign lp_eps_wide = {{(WIDE_W - ZM_TR_SUM_W) {lp_eps_u1[ZM_TR_SUM_W-1]}}, lp_eps_u1};
  assign lp_step_raw = lp_eps_wide >>> lp_kp_u1;
  assign lp_step_clamped = (lp_step_raw > STEP_MAX) ? STEP_MAX : (lp_step_raw < -STEP_MAX) ? -STEP_MAX : lp_step_raw;
  assign lp_drift_wide = {{(WIDE_W - DRIFT_W) {lp_drift_q[DRIFT_W-1]}}, lp_drift_q};
  assign lp_own_wide = {{(WIDE_W - ZM_TR_T_W) {lp_own_q[ZM_TR_T_W-1]}}, lp_own_q};
  assign lp_excess = lp_g_q - {{(ZM_TR_G_W - ZM_TR_F_W) {lp_f_q[ZM_TR_F_W-1]}}, lp_f_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_step_u2 <= {WIDE_W{1'b0}};
      lp_int_u2 <= {WIDE_W{1'b0}};
      lp_rec_u2 <= {WIDE_W{1'b0}};
      lp_rf_step_u2 <= {ZM_TR_SUM_W{1'b0}};
      lp_comp_u2 <= {(PHASE_W + 1) {1'b0}};
      lp_aid_u2 <= 1'b0;
      lp_preset_u2 <= 1'b0;
      lp_done_u2 <= 1'b0;
      lp_slot_u2 <= {RING_W{1'b0}};
    end else begin
      lp_done_u2   <= lp_run && lp_done_u1;
      lp_aid_u2    <= lp_aid_entry_active;
      lp_preset_u2 <= lp_aid_entry_active && lp_aid_entry_preset;
      lp_comp_u2   <= lp_comp_step_q;

      // While the aid runs the loop offset moves only by the rate and its one phase preset, and the word
      // only by its corrections.
      if (lp_aid_entry_active) begin
        lp_step_u2 <= (lp_aid_entry_preset ? lp_aid_delta_wide : {WIDE_W{1'b0}}) + lp_drift_wide;
        lp_int_u2  <= lp_aid_entry_load ? lp_aid_delta_wide : {WIDE_W{1'b0}};
        lp_rec_u2  <= {WIDE_W{1'b0}};
      end else begin
        lp_step_u2 <= lp_step_clamped + lp_drift_wide;
        lp_int_u2  <= (lp_eps_wide <<< 18) >>> lp_ki_u1;

        // Recentre only while the integrator lies inside the word range. Beyond a rail the word cannot take
        // the offset over, and the term would only drive the integrator further out.
        if (lp_beyond_q) begin
          lp_rec_u2 <= {WIDE_W{1'b0}};
        end else begin
          lp_rec_u2 <= (lp_own_wide <<< 23) >>> (lp_ki_u1 + {2'b00, lp_recenter});
        end
      end
      lp_rf_step_u2 <= (lp_rho_u1 - lp_rf_q) >>> 4;
      lp_slot_u2 <= lp_slot_u1;
    end
  end

  // next offset with the elastic wrap
  assign lp_t_sum = lp_t_q + lp_step_u2[ZM_TR_T_W-1:0];
  assign lp_wrap_high = lp_t_sum >= T_HIGH;
  assign lp_wrap_low = lp_t_sum < T_LOW;
  assign lp_t_next = lp_wrap_high ? lp_t_sum - T_WRAP : lp_wrap_low ? lp_t_sum + T_WRAP : lp_t_sum;
  assign lp_slip = lp_wrap_high || lp_wrap_low;

  // next integrator and frequency word
  assign lp_f_sum = {{(WIDE_W - ZM_TR_G_W) {lp_g_q[ZM_TR_G_W-1]}}, lp_g_q} - lp_int_u2 - lp_rec_u2;
  assign lp_f_clamped = (lp_f_sum > F_MAX) ? F_MAX : (lp_f_sum < F_MIN) ? F_MIN : lp_f_sum;
  assign lp_g_clamped = (lp_f_sum > G_MAX) ? G_MAX[ZM_TR_G_W-1:0] : (lp_f_sum < G_MIN) ? G_MIN[ZM_TR_G_W-1:0] : lp_f_sum[ZM_TR_G_W-1:0];

  // Move the offset at the rate that the word cannot take beyond its rail, so the loop keeps its
  // integral action past the synthesizer range.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_rate_q   <= {ZM_TR_G_W{1'b0}};
      lp_beyond_q <= 1'b0;
    end else begin
      lp_rate_q   <= lp_excess >>> ZM_TR_RATE_SHIFT;
      lp_beyond_q <= lp_excess != {ZM_TR_G_W{1'b0}};
    end
  end

  // lock on the band-edge level
  assign lp_rf_next = lp_rf_q + lp_rf_step_u2;
  assign lp_threshold = {{(ZM_TR_SUM_W - 19) {1'b0}}, lp_lock_thr, 11'd0};
  assign lp_good = lp_rf_next >= lp_threshold;
  assign lp_bad = (lp_rf_next < (lp_threshold >>> 1)) || lp_slip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_t_q <= {ZM_TR_T_W{1'b0}};
      lp_comp_q <= {ZM_TR_T_W{1'b0}};
      lp_f_q <= {ZM_TR_F_W{1'b0}};
      lp_g_q <= {ZM_TR_G_W{1'b0}};
      lp_rf_q <= {ZM_TR_SUM_W{1'b0}};
      lp_lock <= 1'b0;
      lp_lock_count_q <= {COUNT_W{1'b0}};
      lp_gear <= 3'd0;
      lp_gear_count_q <= {COUNT_W{1'b0}};
      lp_fresh_q <= 1'b1;
      lp_word <= {ZM_SYNTH_W{1'b0}};
      lp_word_load <= 1'b0;
      lp_aid <= 1'b0;
      lp_slipped <= 1'b0;
      for (entry = 0; entry < DELAY; entry = entry + 1) begin
        lp_ring_q[entry] <= {ENTRY_W{1'b0}};
      end
    end else if (!lp_run) begin
      lp_t_q <= {ZM_TR_T_W{1'b0}};
      lp_comp_q <= {ZM_TR_T_W{1'b0}};
      lp_f_q <= {ZM_TR_F_W{1'b0}};
      lp_g_q <= {ZM_TR_G_W{1'b0}};
      lp_rf_q <= {ZM_TR_SUM_W{1'b0}};
      lp_lock <= 1'b0;
      lp_lock_count_q <= {COUNT_W{1'b0}};
      lp_gear <= lp_acq;
      lp_gear_count_q <= {COUNT_W{1'b0}};
      lp_fresh_q <= 1'b0;
      lp_word <= {ZM_SYNTH_W{1'b0}};
      lp_word_load <= lp_word != {ZM_SYNTH_W{1'b0}};
      lp_aid <= 1'b0;
      lp_slipped <= 1'b0;
      for (entry = 0; entry < DELAY; entry = entry + 1) begin
        lp_ring_q[entry] <= {ENTRY_W{1'b0}};
      end
    end else begin
      lp_word_load <= lp_done_u2;

      // take the acquisition gear when the loop starts from reset
      lp_fresh_q   <= 1'b0;
      if (lp_fresh_q) begin
        lp_gear <= lp_acq;
      end

      if (lp_done_u2) begin
        lp_t_q <= lp_t_next;
        lp_comp_q <= lp_comp_q + {{(ZM_TR_T_W - PHASE_W - 1) {lp_comp_u2[PHASE_W]}}, lp_comp_u2};
        lp_f_q <= lp_f_clamped[ZM_TR_F_W-1:0];
        lp_g_q <= lp_g_clamped;
        lp_rf_q <= lp_rf_next;
        lp_word <= lp_f_clamped[ZM_TR_F_W-1:ZM_TR_FRAC];
        lp_ring_q[lp_slot_u2] <= {lp_slip, lp_t_next};
        lp_aid <= lp_aid_u2;
        if (lp_slip) begin
          lp_slipped <= 1'b1;
        end

        // narrow the gear while locked, and hold the lock count while the aid runs
        if (lp_aid_u2) begin
          lp_lock_count_q <= {COUNT_W{1'b0}};
        end else if (lp_bad) begin
          lp_lock <= 1'b0;
          lp_lock_count_q <= {COUNT_W{1'b0}};
          lp_gear <= lp_acq;
          lp_gear_count_q <= {COUNT_W{1'b0}};
        end else begin
          if (lp_lock && lp_gear != 3'd0) begin
            if (lp_gear_count_q == ZM_TR_GEAR_BLOCKS - 1) begin
              lp_gear <= lp_gear - 3'd1;
              lp_gear_count_q <= {COUNT_W{1'b0}};
            end else begin
              lp_gear_count_q <= lp_gear_count_q + 1'b1;
            end
          end
          if (lp_good) begin
            if (lp_lock_count_q == ZM_TR_LOCK_BLOCKS - 1) begin
              lp_lock <= 1'b1;
            end else begin
              lp_lock_count_q <= lp_lock_count_q + 1'b1;
            end
          end else begin
            lp_lock_count_q <= {COUNT_W{1'b0}};
          end
        end
      end
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < DELAY; slot = slot + 1) begin : g_ring
      assign lp_ring[slot*ENTRY_W+:ENTRY_W] = lp_ring_q[slot];
    end
  endgenerate

endmodule
