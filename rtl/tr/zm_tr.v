// Timing recovery

module zm_tr #(
    parameter P = 64
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              cd_valid,
    input  wire [2*P*12-1:0] cd_xi,
    input  wire [2*P*12-1:0] cd_xq,
    input  wire [2*P*12-1:0] cd_yi,
    input  wire [2*P*12-1:0] cd_yq,
    input  wire [       7:0] cd_sb,
    input  wire [      15:0] cm_pend_tr_gain,
    input  wire [      31:0] cfg_tr_ctrl,
    input  wire [      31:0] cfg_tr_path,
    input  wire [       3:0] seq_state,
    input  wire              seq_clear,
    output wire              tr_valid,
    output wire [2*P*12-1:0] tr_xi,
    output wire [2*P*12-1:0] tr_xq,
    output wire [2*P*12-1:0] tr_yi,
    output wire [2*P*12-1:0] tr_yq,
    output wire [       7:0] tr_sb,
    output wire [      16:0] synth_freq,
    output wire              synth_valid,
    output wire              tr_lock,
    output reg  [      15:0] tr_slip_count,
    output wire [      31:0] tr_status
);

  `include "zm_params.vh"
  `include "zm_regs.vh"
  `include "zm_tr.vh"

  localparam ENTRY_W = ZM_TR_T_W + 1;
  localparam TREE_LEVELS = $clog2(2 * ZM_TR_NT);
  localparam TED_LAT = 3 + (TREE_LEVELS + 1) / 2;
  localparam FLAG_DELAY = ZM_TR_LAT + TED_LAT;
  localparam FLAG_W = 3 + ZM_TR_RING_W;
  localparam HIST_BITS = ZM_TR_HIST * ZM_SW;
  localparam integer BEAT_LAST_INT = ZM_TR_BLOCK - 1;
  localparam integer SLOT_LAST_INT = ZM_TR_DELAY - 1;
  localparam [ZM_TR_BLOCK_W-1:0] BEAT_LAST = BEAT_LAST_INT[ZM_TR_BLOCK_W-1:0];
  localparam [ZM_TR_RING_W-1:0] SLOT_LAST = SLOT_LAST_INT[ZM_TR_RING_W-1:0];
  localparam [2:0] ACQ_MAX = ZM_TR_ACQ_MAX[2:0];
  localparam [ZM_TR_SEL_W-1:0] SEL_CENTRE = ZM_TR_RANGE[ZM_TR_SEL_W-1:0];

  // control fields
  wire tr_enable;
  wire [2:0] tr_acq_field;
  wire [2:0] tr_acq;
  wire [3:0] tr_recenter;
  wire [7:0] tr_lock_thr;
  wire tr_run;

  assign tr_enable = cfg_tr_ctrl[ZM_TR_CTRL_EN];
  assign tr_acq_field = cfg_tr_ctrl[ZM_TR_CTRL_ACQ+:3];

  // Limit the acquisition gear where the loop delay is long (P = 64), because a wider
  // loop then oscillates and runs the synthesizer word to the end of its range.
  generate
    if (ZM_TR_ACQ_MAX < 7) begin : g_acq_limit
      assign tr_acq = (tr_acq_field > ACQ_MAX) ? ACQ_MAX : tr_acq_field;
    end else begin : g_acq_full
      assign tr_acq = tr_acq_field;
    end
  endgenerate
  assign tr_recenter = cfg_tr_ctrl[ZM_TR_CTRL_RC+:4];
  assign tr_lock_thr = cfg_tr_ctrl[ZM_TR_CTRL_LOCK_THR+:8];
  assign tr_run = tr_enable && (seq_state >= ZM_SEQ_CMA) && (seq_state <= ZM_SEQ_LOCKED) && !seq_clear;

  // take the aid fields and the word path as the loop starts
  reg tr_run_q;
  reg tr_aid_enable_q;
  reg [3:0] tr_aid_rounds_q;
  reg [7:0] tr_aid_thr_q;
  reg [ZM_TR_PATH_CLOCKS_W-1:0] tr_path_q;
  wire tr_start;
  wire tr_aid_enable;
  wire [3:0] tr_aid_rounds_max;
  wire [7:0] tr_aid_thr;
  wire [ZM_TR_PATH_CLOCKS_W-1:0] tr_path_clocks;

  assign tr_start = tr_run && !tr_run_q;
  assign tr_aid_enable = tr_start ? cfg_tr_ctrl[ZM_TR_CTRL_AID] : tr_aid_enable_q;
  assign tr_aid_rounds_max = tr_start ? cfg_tr_ctrl[ZM_TR_CTRL_AID_ROUNDS+:4] : tr_aid_rounds_q;
  assign tr_aid_thr = tr_start ? cfg_tr_ctrl[ZM_TR_CTRL_AID_THR+:8] : tr_aid_thr_q;
  assign tr_path_clocks = tr_start ? cfg_tr_path[ZM_TR_PATH_CLOCKS+:ZM_TR_PATH_CLOCKS_W] : tr_path_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_run_q <= 1'b0;
      tr_aid_enable_q <= 1'b0;
      tr_aid_rounds_q <= 4'd0;
      tr_aid_thr_q <= 8'd0;
      tr_path_q <= {ZM_TR_PATH_CLOCKS_W{1'b0}};
    end else begin
      tr_run_q <= tr_run;
      tr_aid_enable_q <= tr_aid_enable;
      tr_aid_rounds_q <= tr_aid_rounds_max;
      tr_aid_thr_q <= tr_aid_thr;
      tr_path_q <= tr_path_clocks;
    end
  end

  // committed gains
  wire [ZM_GAIN_W*(FLAG_DELAY+1)-1:0] tr_gain_pipe;
  wire [ZM_GAIN_W-1:0] tr_gain_acc;

  zm_commit_stage #(
      .WIDTH      (ZM_GAIN_W),
      .LAT        (FLAG_DELAY),
      .RESET_VALUE(ZM_RST_TR_GAIN)
  ) u_gain (
      .clk     (clk),
      .rst_n   (rst_n),
      .cs_valid(cd_valid),
      .cs_tok  (cd_sb[ZM_SB_TOK]),
      .cs_pend (cm_pend_tr_gain),
      .cs_value(tr_gain_pipe)
  );

  assign tr_gain_acc = tr_gain_pipe[FLAG_DELAY*ZM_GAIN_W+:ZM_GAIN_W];

  // count beats into blocks
  reg [ZM_TR_BLOCK_W-1:0] tr_beat_q;
  reg [ZM_TR_RING_W-1:0] tr_slot_q;
  wire tr_first_in;
  wire tr_last_in;

  assign tr_first_in = cd_valid && tr_run && (tr_beat_q == {ZM_TR_BLOCK_W{1'b0}});
  assign tr_last_in  = cd_valid && tr_run && (tr_beat_q == BEAT_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_beat_q <= {ZM_TR_BLOCK_W{1'b0}};
      tr_slot_q <= {ZM_TR_RING_W{1'b0}};
    end else if (!tr_run) begin
      tr_beat_q <= {ZM_TR_BLOCK_W{1'b0}};
      tr_slot_q <= {ZM_TR_RING_W{1'b0}};
    end else if (cd_valid) begin
      if (tr_last_in) begin
        tr_beat_q <= {ZM_TR_BLOCK_W{1'b0}};
        tr_slot_q <= (tr_slot_q == SLOT_LAST) ? {ZM_TR_RING_W{1'b0}} : tr_slot_q + 1'b1;
      end else begin
        tr_beat_q <= tr_beat_q + 1'b1;
      end
    end
  end

  // take the offset of this block from the ring
  wire [ZM_TR_DELAY*ENTRY_W-1:0] tr_ring;
  wire [ENTRY_W-1:0] tr_entry;
  wire signed [ZM_TR_T_W-1:0] tr_entry_t;
  wire tr_entry_slip;
  wire [ZM_TR_SEL_W-1:0] tr_entry_sel;

  assign tr_entry = tr_ring[tr_slot_q*ENTRY_W+:ENTRY_W];
  assign tr_entry_t = tr_entry[ZM_TR_T_W-1:0];
  assign tr_entry_slip = tr_entry[ZM_TR_T_W];
  assign tr_entry_sel = tr_entry_t[ZM_TR_FRAC+:ZM_TR_SEL_W] + SEL_CENTRE;

  reg [ZM_TR_GROUPS*ZM_TR_SEL_W-1:0] tr_sel_s1;
  reg [ZM_TR_GROUPS*ZM_TR_MU_W-1:0] tr_mu_s1;
  reg [ZM_TR_SEL_W-1:0] tr_status_int_q;
  reg [ZM_TR_MU_W-1:0] tr_status_mu_q;

  genvar group;
  generate
    for (group = 0; group < ZM_TR_GROUPS; group = group + 1) begin : g_phase
      // Keep every group copy, so that each drives only its own Farrow lanes.
      // Yosys merges identical registers, and one merged copy drove every
      // lane of the four interpolators.
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tr_sel_s1[group*ZM_TR_SEL_W+:ZM_TR_SEL_W] <= SEL_CENTRE;
          tr_mu_s1[group*ZM_TR_MU_W+:ZM_TR_MU_W] <= {ZM_TR_MU_W{1'b0}};
        end else if (!tr_run) begin
          tr_sel_s1[group*ZM_TR_SEL_W+:ZM_TR_SEL_W] <= SEL_CENTRE;
          tr_mu_s1[group*ZM_TR_MU_W+:ZM_TR_MU_W] <= {ZM_TR_MU_W{1'b0}};
        end else if (tr_first_in) begin
          tr_sel_s1[group*ZM_TR_SEL_W+:ZM_TR_SEL_W] <= tr_entry_sel;
          tr_mu_s1[group*ZM_TR_MU_W+:ZM_TR_MU_W] <= tr_entry_t[ZM_TR_FRAC-1-:ZM_TR_MU_W];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_status_int_q <= {ZM_TR_SEL_W{1'b0}};
      tr_status_mu_q  <= {ZM_TR_MU_W{1'b0}};
    end else if (!tr_run) begin
      tr_status_int_q <= {ZM_TR_SEL_W{1'b0}};
      tr_status_mu_q  <= {ZM_TR_MU_W{1'b0}};
    end else if (tr_first_in) begin
      tr_status_int_q <= tr_entry_t[ZM_TR_FRAC+:ZM_TR_SEL_W];
      tr_status_mu_q  <= tr_entry_t[ZM_TR_FRAC-1-:ZM_TR_MU_W];
    end
  end

  // input beat, sideband and slip
  reg tr_valid_s1;
  reg [ZM_SB_W-1:0] tr_sb_s1;
  reg [ZM_SAMP_BUS-1:0] tr_xi_s1;
  reg [ZM_SAMP_BUS-1:0] tr_xq_s1;
  reg [ZM_SAMP_BUS-1:0] tr_yi_s1;
  reg [ZM_SAMP_BUS-1:0] tr_yq_s1;
  wire tr_slip_in;

  assign tr_slip_in = tr_first_in && tr_entry_slip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_valid_s1 <= 1'b0;
      tr_sb_s1 <= {ZM_SB_W{1'b0}};
      tr_slip_count <= 16'd0;
    end else begin
      tr_valid_s1 <= cd_valid;
      tr_sb_s1 <= cd_valid ? (cd_sb | ({{(ZM_SB_W - 1) {1'b0}}, tr_slip_in} << ZM_SB_SLIP)) : {ZM_SB_W{1'b0}};
      if (tr_slip_in && tr_slip_count != 16'hFFFF) begin
        tr_slip_count <= tr_slip_count + 16'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (cd_valid) begin
      tr_xi_s1 <= cd_xi;
      tr_xq_s1 <= cd_xq;
      tr_yi_s1 <= cd_yi;
      tr_yq_s1 <= cd_yq;
    end
  end

  // history of each component across beats
  reg [HIST_BITS-1:0] tr_hist_xi_q;
  reg [HIST_BITS-1:0] tr_hist_xq_q;
  reg [HIST_BITS-1:0] tr_hist_yi_q;
  reg [HIST_BITS-1:0] tr_hist_yq_q;
  wire [ZM_TR_WIN*ZM_SW-1:0] tr_win_xi;
  wire [ZM_TR_WIN*ZM_SW-1:0] tr_win_xq;
  wire [ZM_TR_WIN*ZM_SW-1:0] tr_win_yi;
  wire [ZM_TR_WIN*ZM_SW-1:0] tr_win_yq;

  assign tr_win_xi = {tr_xi_s1, tr_hist_xi_q};
  assign tr_win_xq = {tr_xq_s1, tr_hist_xq_q};
  assign tr_win_yi = {tr_yi_s1, tr_hist_yi_q};
  assign tr_win_yq = {tr_yq_s1, tr_hist_yq_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_hist_xi_q <= {HIST_BITS{1'b0}};
      tr_hist_xq_q <= {HIST_BITS{1'b0}};
      tr_hist_yi_q <= {HIST_BITS{1'b0}};
      tr_hist_yq_q <= {HIST_BITS{1'b0}};
    end else if (tr_valid_s1) begin
      tr_hist_xi_q <= tr_win_xi[ZM_TR_WIN*ZM_SW-1-:HIST_BITS];
      tr_hist_xq_q <= tr_win_xq[ZM_TR_WIN*ZM_SW-1-:HIST_BITS];
      tr_hist_yi_q <= tr_win_yi[ZM_TR_WIN*ZM_SW-1-:HIST_BITS];
      tr_hist_yq_q <= tr_win_yq[ZM_TR_WIN*ZM_SW-1-:HIST_BITS];
    end
  end

  // interpolate the four components
  zm_tr_farrow #(
      .P    (P),
      .RANGE(ZM_TR_RANGE),
      .GROUP(ZM_TR_GROUP)
  ) u_farrow_xi (
      .clk      (clk),
      .fa_win_s1(tr_win_xi),
      .fa_sel_s1(tr_sel_s1),
      .fa_mu_s1 (tr_mu_s1),
      .fa_y_s12 (tr_xi)
  );

  zm_tr_farrow #(
      .P    (P),
      .RANGE(ZM_TR_RANGE),
      .GROUP(ZM_TR_GROUP)
  ) u_farrow_xq (
      .clk      (clk),
      .fa_win_s1(tr_win_xq),
      .fa_sel_s1(tr_sel_s1),
      .fa_mu_s1 (tr_mu_s1),
      .fa_y_s12 (tr_xq)
  );

  zm_tr_farrow #(
      .P    (P),
      .RANGE(ZM_TR_RANGE),
      .GROUP(ZM_TR_GROUP)
  ) u_farrow_yi (
      .clk      (clk),
      .fa_win_s1(tr_win_yi),
      .fa_sel_s1(tr_sel_s1),
      .fa_mu_s1 (tr_mu_s1),
      .fa_y_s12 (tr_yi)
  );

  zm_tr_farrow #(
      .P    (P),
      .RANGE(ZM_TR_RANGE),
      .GROUP(ZM_TR_GROUP)
  ) u_farrow_yq (
      .clk      (clk),
      .fa_win_s1(tr_win_yq),
      .fa_sel_s1(tr_sel_s1),
      .fa_mu_s1 (tr_mu_s1),
      .fa_y_s12 (tr_yq)
  );

  // valid and sideband beside the interpolator
  reg [ZM_TR_LAT-2:0] tr_valid_pipe_q;
  reg [ZM_SB_W*(ZM_TR_LAT-1)-1:0] tr_sb_pipe_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_valid_pipe_q <= {(ZM_TR_LAT - 1) {1'b0}};
      tr_sb_pipe_q <= {(ZM_SB_W * (ZM_TR_LAT - 1)) {1'b0}};
    end else begin
      tr_valid_pipe_q <= {tr_valid_pipe_q[ZM_TR_LAT-3:0], tr_valid_s1};
      tr_sb_pipe_q <= {tr_sb_pipe_q[ZM_SB_W*(ZM_TR_LAT-2)-1:0], tr_sb_s1};
    end
  end

  assign tr_valid = tr_valid_pipe_q[ZM_TR_LAT-2];
  assign tr_sb = tr_sb_pipe_q[ZM_SB_W*(ZM_TR_LAT-1)-1-:ZM_SB_W];

  // detector on the interpolated beat
  wire signed [ZM_TR_SUM_W-1:0] tr_err;
  wire signed [ZM_TR_SUM_W-1:0] tr_level;

  zm_tr_ted #(
      .P(P)
  ) u_ted (
      .clk      (clk),
      .te_xi_s12(tr_xi),
      .te_xq_s12(tr_xq),
      .te_yi_s12(tr_yi),
      .te_yq_s12(tr_yq),
      .te_err   (tr_err),
      .te_level (tr_level)
  );

  // block flags beside the data and the detector
  reg [FLAG_W-1:0] tr_flag_pipe_q[0:FLAG_DELAY-1];
  wire [FLAG_W-1:0] tr_flag_in;
  wire [FLAG_W-1:0] tr_flag_out;
  integer stage;

  assign tr_flag_in = {tr_slot_q, tr_last_in, tr_first_in, cd_valid && tr_run};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < FLAG_DELAY; stage = stage + 1) begin
        tr_flag_pipe_q[stage] <= {FLAG_W{1'b0}};
      end
    end else if (!tr_run) begin
      for (stage = 0; stage < FLAG_DELAY; stage = stage + 1) begin
        tr_flag_pipe_q[stage] <= {FLAG_W{1'b0}};
      end
    end else begin
      tr_flag_pipe_q[0] <= tr_flag_in;
      for (stage = 1; stage < FLAG_DELAY; stage = stage + 1) begin
        tr_flag_pipe_q[stage] <= tr_flag_pipe_q[stage-1];
      end
    end
  end

  assign tr_flag_out = tr_flag_pipe_q[FLAG_DELAY-1];

  // loop filter
  wire signed [ZM_SYNTH_W-1:0] tr_word;
  wire tr_word_load;
  wire tr_lock_q;
  wire [2:0] tr_gear;
  wire tr_aid;
  wire [3:0] tr_aid_rounds;
  wire tr_slipped;

  zm_tr_loop #(
      .P      (P),
      .DELAY  (ZM_TR_DELAY),
      .RING_W (ZM_TR_RING_W),
      .ENTRY_W(ENTRY_W)
  ) u_loop (
      .clk              (clk),
      .rst_n            (rst_n),
      .lp_run           (tr_run),
      .lp_valid         (tr_flag_out[0]),
      .lp_first         (tr_flag_out[1]),
      .lp_last          (tr_flag_out[2]),
      .lp_slot          (tr_flag_out[3+:ZM_TR_RING_W]),
      .lp_err           (tr_err),
      .lp_level         (tr_level),
      .lp_gain          (tr_gain_acc),
      .lp_acq           (tr_acq),
      .lp_recenter      (tr_recenter),
      .lp_lock_thr      (tr_lock_thr),
      .lp_aid_enable    (tr_aid_enable),
      .lp_aid_rounds_max(tr_aid_rounds_max),
      .lp_aid_threshold (tr_aid_thr),
      .lp_path_clocks   (tr_path_q),
      .lp_ring          (tr_ring),
      .lp_word          (tr_word),
      .lp_word_load     (tr_word_load),
      .lp_lock          (tr_lock_q),
      .lp_gear          (tr_gear),
      .lp_aid           (tr_aid),
      .lp_aid_rounds    (tr_aid_rounds),
      .lp_slipped       (tr_slipped)
  );

  assign synth_freq = tr_word;
  assign synth_valid = tr_word_load;
  assign tr_lock = tr_lock_q;

  // status
  assign tr_status = {
    4'd0,
    tr_aid_rounds,
    1'b0,
    tr_gear,
    tr_aid,
    tr_slipped,
    tr_run_q,
    tr_lock_q,
    3'd0,
    tr_status_int_q,
    tr_status_mu_q
  };

endmodule
