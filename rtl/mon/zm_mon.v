// Link monitor

module zm_mon #(
    parameter P = 64
) (
    input wire clk,
    input wire rst_n,

    input wire adc_valid,
    input wire [P*16-1:0] adc_xi,
    input wire [P*16-1:0] adc_xq,
    input wire [P*16-1:0] adc_yi,
    input wire [P*16-1:0] adc_yq,
    input wire ig_stat_valid,
    input wire [31:0] ig_power_x,
    input wire [31:0] ig_power_y,
    input wire [15:0] ig_clip_x,
    input wire [15:0] ig_clip_y,

    input wire sy_frame_miss,
    input wire sy_frame_ok,
    input wire sy_corr_valid,

    input wire cp_valid,
    input wire [P*12-1:0] cp_xi,
    input wire [P*12-1:0] cp_xq,
    input wire [P*12-1:0] cp_yi,
    input wire [P*12-1:0] cp_yq,
    input wire [36+4*P-1:0] cp_tag,
    input wire cp_uncorrectable,
    input wire dm_tok,

    input wire [0:0] cm_pend_format,
    input wire [31:0] fo_freq,
    input wire [31:0] cfg_mon_los,
    input wire [31:0] cfg_mon_watchdog,
    input wire [31:0] cfg_mon_lol,
    input wire [31:0] cfg_mon_meas,
    input wire [31:0] cfg_mon_cap_ctrl,
    input wire [2:0] cfg_mon_cap_cmd,
    input wire [3:0] seq_state,
    input wire seq_clear,

    input wire mo_win_req,
    input wire mo_win_we,
    input wire [11:0] mo_win_addr,
    input wire [31:0] mo_win_wdata,
    output wire mo_win_ack,
    output wire [31:0] mo_win_rdata,
    output wire mo_win_err,

    output wire mo_los,
    output reg mo_watchdog,
    output reg mo_lol,
    output wire [31:0] mo_status,
    output wire [32*13-1:0] mo_regs
);

  `include "zm_params.vh"
  `include "zm_regs.vh"

  // The ingress power carries 8 fraction bits, so whole LSB^2 start at bit 8.
  localparam PWR_LSB = 8;
  localparam WD_W = ZM_MON_WD_CLOCKS_W;
  localparam MISS_W = 4;
  localparam POW_W = 23;
  localparam SUM_W = POW_W + 11;
  localparam COUNT_W = 11;
  localparam THRESH_W = 2 * ZM_MON_EVM_MAX_W + 4;
  localparam SHIFT_MAX = 10;
  localparam DD_SHIFT_MAX = 3;
  localparam UNCORR_W = 8;
  localparam FREQ_W = 24;
  localparam COARSE_LAT = 9;
  localparam CHECK_WAIT = 16;
  localparam WAIT_W = 5;
  localparam TERM_LAT = 5 + (ZM_LANE_W + 1) / 2;

  // signal causes
  reg mo_los_low_q;
  reg mo_los_clip_q;
  reg mo_los_q;
  reg mo_doubt_q;
  wire mo_los_low_next;
  wire mo_los_clip_next;
  wire mo_los_dead;
  wire mo_los_dead_next;
  reg [WD_W-1:0] mo_idle_q;
  wire [WD_W-1:0] mo_idle_next;
  wire [WD_W-1:0] mo_wd_clocks;
  wire [15:0] mo_pwr_min;
  wire [15:0] mo_pwr_x;
  wire [15:0] mo_pwr_y;
  wire [15:0] mo_clip_max;

  // lock causes
  wire mo_lol_state;
  wire [3:0] mo_evm_shift;
  reg [MISS_W-1:0] mo_misses_q;
  reg mo_lol_miss_q;
  reg mo_lol_evm_q;
  reg mo_lol_slip_q;
  reg mo_evm_seen_q;
  reg mo_evm_valid_q;
  reg [UNCORR_W-1:0] mo_uncorr_q;
  reg mo_check_q;
  reg [WAIT_W-1:0] mo_trn_wait_q;
  reg mo_held_slip_q;
  reg mo_held_evm_q;
  reg mo_held_evm_valid_q;
  wire mo_trn_beat;
  wire mo_check_open;
  wire mo_check_end;
  wire mo_doubt;
  wire [MISS_W-1:0] mo_miss_max;
  wire [ZM_MON_EVM_MAX_W-1:0] mo_evm_max;
  reg [3:0] mo_evm_shift_q;
  reg [THRESH_W-1:0] mo_evm_thresh_q;
  wire [ZM_FMT_W-1:0] mo_format_s0;
  reg mo_valid_s1;
  reg mo_lol_state_s1;
  wire mo_ref_valid_s1;
  reg [ZM_FMT_W-1:0] mo_format_s1;
  reg [4*ZM_SYM_BUS-1:0] mo_sym_s1;
  reg mo_plt_s1;
  reg [1:0] mo_ref_x_s1;
  reg [1:0] mo_ref_y_s1;
  wire mo_term_valid;
  wire [POW_W-1:0] mo_term_x;
  wire [POW_W-1:0] mo_term_y;
  reg [COUNT_W-1:0] mo_count_q;
  reg [SUM_W-1:0] mo_sum_x_q;
  reg [SUM_W-1:0] mo_sum_y_q;
  wire [SUM_W-1:0] mo_sum_x_next;
  wire [SUM_W-1:0] mo_sum_y_next;
  wire [COUNT_W-1:0] mo_count_next;
  wire [COUNT_W-1:0] mo_block_len;
  wire mo_block_stale;
  wire mo_block_end;
  wire [SUM_W-1:0] mo_mean_x;
  wire [SUM_W-1:0] mo_mean_y;
  wire mo_evm_over;
  wire [2*ZM_MON_EVM_MAX_W-1:0] mo_evm_square;

  // measurements
  wire [ZM_MON_SNR_W-1:0] mo_snr_x;
  wire [ZM_MON_SNR_W-1:0] mo_snr_y;
  wire [ZM_MON_EVM_W-1:0] mo_evm_x;
  wire [ZM_MON_EVM_W-1:0] mo_evm_y;
  wire [ZM_MON_MSE_W-1:0] mo_mse_x;
  wire [ZM_MON_MSE_W-1:0] mo_mse_y;
  wire [ZM_MON_MS_COUNT_W-1:0] mo_blocks;
  wire [ZM_MON_MS_COUNT_W-1:0] mo_snr_drops;
  wire [ZM_MON_BER_W-1:0] mo_ber_x;
  wire [ZM_MON_BER_W-1:0] mo_ber_y;
  wire [ZM_MON_BER_W-1:0] mo_ber_bits;
  wire [ZM_MON_MS_COUNT_W-1:0] mo_windows;
  wire [ZM_MON_MS_COUNT_W-1:0] mo_ber_drops;

  // frequency readout
  reg [COARSE_LAT-1:0] mo_corr_q;
  reg [FREQ_W-1:0] mo_coarse_q;
  reg [FREQ_W-1:0] mo_fine_q;
  reg [FREQ_W-1:0] mo_coarse_next;

  // capture
  wire [31:0] mo_cap_status;
  wire [31:0] mo_cap_frame;
  wire mo_cap_done;
  wire mo_inputs_unused;

  assign mo_pwr_min = cfg_mon_los[ZM_MON_PWR_MIN+:16];
  assign mo_pwr_x = ig_power_x[PWR_LSB+:16];
  assign mo_pwr_y = ig_power_y[PWR_LSB+:16];
  assign mo_clip_max = cfg_mon_los[ZM_MON_CLIP_MAX+:16];
  assign mo_wd_clocks = cfg_mon_watchdog[WD_W-1:0];
  assign mo_miss_max = cfg_mon_lol[ZM_MON_MISS_MAX+:ZM_MON_MISS_MAX_W];
  assign mo_evm_max = cfg_mon_lol[ZM_MON_EVM_MAX+:ZM_MON_EVM_MAX_W];

  // evaluate low power and clipping on each statistics strobe
  assign mo_los_low_next = ig_stat_valid ? (mo_pwr_x < mo_pwr_min) || (mo_pwr_y < mo_pwr_min) :
      mo_los_low_q;
  assign mo_los_clip_next = ig_stat_valid ? (ig_clip_x > mo_clip_max) || (ig_clip_y > mo_clip_max) :
      mo_los_clip_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mo_los_low_q  <= 1'b0;
      mo_los_clip_q <= 1'b0;
      mo_los_q      <= 1'b0;
    end else begin
      mo_los_low_q  <= mo_los_low_next;
      mo_los_clip_q <= mo_los_clip_next;
      mo_los_q      <= mo_los_low_next || mo_los_clip_next || mo_los_dead_next;
    end
  end

  // find a dead input within a few beats
  zm_mon_dead u_dead (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .dd_xi(adc_xi[31:0]),
      .dd_xq(adc_xq[31:0]),
      .dd_yi(adc_yi[31:0]),
      .dd_yq(adc_yq[31:0]),
      .dd_pwr_min(mo_pwr_min),
      .dd_dead(mo_los_dead),
      .dd_dead_next(mo_los_dead_next)
  );

  assign mo_los = mo_los_q;

  // count clocks without an ADC beat
  assign mo_idle_next = adc_valid ? {WD_W{1'b0}} : ((&mo_idle_q) ? mo_idle_q : mo_idle_q + 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mo_idle_q   <= {WD_W{1'b0}};
      mo_watchdog <= 1'b0;
    end else begin
      mo_idle_q   <= mo_idle_next;
      mo_watchdog <= (mo_wd_clocks != {WD_W{1'b0}}) && (mo_idle_next >= mo_wd_clocks);
    end
  end

  assign mo_lol_state = (seq_state == ZM_SEQ_DD) || (seq_state == ZM_SEQ_LOCKED);

  // count consecutive frame misses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mo_misses_q <= {MISS_W{1'b0}};
    end else if (seq_clear || !mo_lol_state) begin
      mo_misses_q <= {MISS_W{1'b0}};
    end else if (sy_frame_miss) begin
      mo_misses_q <= (&mo_misses_q) ? mo_misses_q : mo_misses_q + 1'b1;
    end else if (sy_frame_ok) begin
      mo_misses_q <= {MISS_W{1'b0}};
    end
  end

  // committed format for the pilot references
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
      .cs_value(mo_format_s0)
  );

  // register the cpr output beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mo_valid_s1 <= 1'b0;
      mo_lol_state_s1 <= 1'b0;
      mo_format_s1 <= ZM_RST_FORMAT;
    end else begin
      mo_valid_s1 <= cp_valid;
      mo_lol_state_s1 <= mo_lol_state;
      mo_format_s1 <= mo_format_s0;
    end
  end

  always @(posedge clk) begin
    mo_sym_s1   <= {cp_yq, cp_yi, cp_xq, cp_xi};
    mo_plt_s1   <= cp_tag[ZM_TAG_PLT];
    mo_ref_x_s1 <= cp_tag[ZM_TAG_REFX+:2];
    mo_ref_y_s1 <= cp_tag[ZM_TAG_REFY+:2];
  end

  // Feed the pilots alone. The training check of zm_sync judges the
  // training, so a corrupted training is a frame miss and not pilot EVM.
  // The state of the input clock rides on the valid, because a pilot from
  // CPR can still be off by a quadrant when its term reaches a DD block.
  assign mo_ref_valid_s1 = mo_valid_s1 && mo_lol_state_s1;

  zm_refpow #(
      .P(P)
  ) u_refpow (
      .clk(clk),
      .rst_n(rst_n),
      .rp_valid(mo_ref_valid_s1),
      .rp_xi(mo_sym_s1[0*ZM_SYM_BUS+:ZM_SYM_BUS]),
      .rp_xq(mo_sym_s1[1*ZM_SYM_BUS+:ZM_SYM_BUS]),
      .rp_yi(mo_sym_s1[2*ZM_SYM_BUS+:ZM_SYM_BUS]),
      .rp_yq(mo_sym_s1[3*ZM_SYM_BUS+:ZM_SYM_BUS]),
      .rp_trn(1'b0),
      .rp_plt(mo_plt_s1),
      .rp_ref_x({{(2 * P - 2) {1'b0}}, mo_ref_x_s1}),
      .rp_ref_y({{(2 * P - 2) {1'b0}}, mo_ref_y_s1}),
      .rp_format(mo_format_s1[0]),
      .rp_term_valid(mo_term_valid),
      .rp_term_x(mo_term_x),
      .rp_term_y(mo_term_y)
  );

  assign mo_evm_square = {{ZM_MON_EVM_MAX_W{1'b0}}, mo_evm_max} * {{ZM_MON_EVM_MAX_W{1'b0}}, mo_evm_max};

  // Blocks in DD are at most eight pilots, so that the first result after
  // DD is entered, which the sequencer waits for, costs little lock time.
  assign mo_evm_shift = cfg_mon_lol[ZM_MON_EVM_SHIFT+:ZM_MON_EVM_SHIFT_W];

  // hold the EVM limit and block length
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mo_evm_shift_q  <= 4'd0;
      mo_evm_thresh_q <= {THRESH_W{1'b0}};
    end else begin
      if ((seq_state == ZM_SEQ_DD) && (mo_evm_shift > DD_SHIFT_MAX)) begin
        mo_evm_shift_q <= DD_SHIFT_MAX;
      end else if (mo_evm_shift > SHIFT_MAX) begin
        mo_evm_shift_q <= SHIFT_MAX;
      end else begin
        mo_evm_shift_q <= mo_evm_shift;
      end
      mo_evm_thresh_q <= {mo_evm_square, 4'd0};
    end
  end

  // A block that already holds the length, because the length was lowered,
  // is dropped without a result, and the next pilot starts a new one.
  assign mo_block_len = {{(COUNT_W - 1) {1'b0}}, 1'b1} << mo_evm_shift_q;
  assign mo_block_stale = (mo_count_q >= mo_block_len);
  assign mo_sum_x_next = (mo_block_stale ? {SUM_W{1'b0}} : mo_sum_x_q) +
      {{(SUM_W - POW_W) {1'b0}}, mo_term_x};
  assign mo_sum_y_next = (mo_block_stale ? {SUM_W{1'b0}} : mo_sum_y_q) +
      {{(SUM_W - POW_W) {1'b0}}, mo_term_y};
  assign mo_count_next = (mo_block_stale ? {COUNT_W{1'b0}} : mo_count_q) + 1'b1;
  assign mo_block_end = mo_term_valid && mo_lol_state && (mo_count_next == mo_block_len);
  assign mo_mean_x = mo_sum_x_next >> mo_evm_shift_q;
  assign mo_mean_y = mo_sum_y_next >> mo_evm_shift_q;
  assign mo_evm_over = (mo_evm_max != {ZM_MON_EVM_MAX_W{1'b0}}) &&
      ((mo_mean_x > {{(SUM_W - THRESH_W) {1'b0}}, mo_evm_thresh_q}) ||
       (mo_mean_y > {{(SUM_W - THRESH_W) {1'b0}}, mo_evm_thresh_q}));

  // average the pilot error power over a block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mo_count_q <= {COUNT_W{1'b0}};
      mo_sum_x_q <= {SUM_W{1'b0}};
      mo_sum_y_q <= {SUM_W{1'b0}};
    end else if (seq_clear || !mo_lol_state || mo_block_end) begin
      mo_count_q <= {COUNT_W{1'b0}};
      mo_sum_x_q <= {SUM_W{1'b0}};
      mo_sum_y_q <= {SUM_W{1'b0}};
    end else if (mo_term_valid) begin
      mo_count_q <= mo_count_next;
      mo_sum_x_q <= mo_sum_x_next;
      mo_sum_y_q <= mo_sum_y_next;
    end
  end

  // track the training check of the superframe at the cpr output
  assign mo_trn_beat = cp_valid && cp_tag[ZM_TAG_TRN];
  assign mo_check_open = mo_trn_beat && cp_tag[ZM_TAG_SOF];
  assign mo_check_end = sy_frame_ok || sy_frame_miss ||
      (!mo_trn_beat && (mo_trn_wait_q == {{(WAIT_W - 1) {1'b0}}, 1'b1}));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mo_check_q <= 1'b0;
      mo_trn_wait_q <= {WAIT_W{1'b0}};
    end else if (seq_clear || !mo_lol_state) begin
      mo_check_q <= 1'b0;
      mo_trn_wait_q <= {WAIT_W{1'b0}};
    end else begin
      if (mo_trn_beat) begin
        mo_trn_wait_q <= CHECK_WAIT;
      end else if (mo_trn_wait_q != {WAIT_W{1'b0}}) begin
        mo_trn_wait_q <= mo_trn_wait_q - 1'b1;
      end
      if (mo_check_open) begin
        mo_check_q <= 1'b1;
      end else if (mo_check_end) begin
        mo_check_q <= 1'b0;
      end
    end
  end

  // The frame is in doubt while its training check is open or misses are
  // counted. Slip and EVM results are held meanwhile, so that a frame loss
  // is reported as FRAME and not through its side effects.
  assign mo_doubt = mo_check_q || ((mo_miss_max != {MISS_W{1'b0}}) &&
                                   (mo_misses_q != {MISS_W{1'b0}}));

  // Report the doubt one clock late, because it depends on MON_LOL and so
  // cannot be formed from next-state terms alone.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mo_doubt_q <= 1'b0;
    end else begin
      mo_doubt_q <= mo_doubt;
    end
  end

  // hold slip and EVM results while in doubt
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mo_held_slip_q <= 1'b0;
      mo_held_evm_q <= 1'b0;
      mo_held_evm_valid_q <= 1'b0;
    end else if (seq_clear || !mo_lol_state || !mo_doubt) begin
      mo_held_slip_q <= 1'b0;
      mo_held_evm_q <= 1'b0;
      mo_held_evm_valid_q <= 1'b0;
    end else begin
      if (cp_uncorrectable) begin
        mo_held_slip_q <= 1'b1;
      end
      if (mo_block_end) begin
        mo_held_evm_q <= mo_evm_over;
        mo_held_evm_valid_q <= 1'b1;
      end
    end
  end

  // loss-of-lock causes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mo_lol_miss_q <= 1'b0;
      mo_lol_evm_q <= 1'b0;
      mo_lol_slip_q <= 1'b0;
      mo_evm_seen_q <= 1'b0;
      mo_evm_valid_q <= 1'b0;
      mo_lol <= 1'b0;
    end else begin
      // Show a result with its effect on mo_lol, so the sequencer never
      // sees it before the EVM cause that it sets.
      mo_lol <= mo_lol_miss_q || mo_lol_evm_q || mo_lol_slip_q;
      mo_evm_valid_q <= mo_evm_seen_q;
      if (seq_clear || !mo_lol_state) begin
        mo_lol_miss_q <= 1'b0;
        mo_lol_evm_q  <= 1'b0;
        mo_lol_slip_q <= 1'b0;
        mo_evm_seen_q <= 1'b0;
      end else begin
        mo_lol_miss_q <= (mo_miss_max != {MISS_W{1'b0}}) && (mo_misses_q >= mo_miss_max);
        if (!mo_doubt && mo_block_end) begin
          mo_lol_evm_q  <= mo_evm_over;
          mo_evm_seen_q <= 1'b1;
        end else if (!mo_doubt && mo_held_evm_valid_q) begin
          mo_lol_evm_q  <= mo_held_evm_q;
          mo_evm_seen_q <= 1'b1;
        end
        if (!mo_doubt && (cp_uncorrectable || mo_held_slip_q)) begin
          mo_lol_slip_q <= 1'b1;
        end
      end
    end
  end

  // count uncorrectable slips since reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mo_uncorr_q <= {UNCORR_W{1'b0}};
    end else if (cp_uncorrectable && !(&mo_uncorr_q)) begin
      mo_uncorr_q <= mo_uncorr_q + 1'b1;
    end
  end

  assign mo_status = {
    7'd0,
    mo_cap_done,
    mo_uncorr_q,
    1'b0,
    mo_evm_valid_q,
    mo_doubt_q,
    mo_los_dead,
    mo_misses_q,
    mo_lol_slip_q,
    mo_lol_evm_q,
    mo_lol_miss_q,
    mo_lol,
    mo_watchdog,
    mo_los_clip_q,
    mo_los_low_q,
    mo_los
  };

  // pilot SNR and EVM
  zm_mon_snr u_snr (
      .clk(clk),
      .rst_n(rst_n),
      .sn_valid(cp_valid),
      .sn_sof(cp_tag[ZM_TAG_SOF]),
      .sn_plt(cp_tag[ZM_TAG_PLT]),
      .sn_xi(cp_xi[11:0]),
      .sn_xq(cp_xq[11:0]),
      .sn_yi(cp_yi[11:0]),
      .sn_yq(cp_yq[11:0]),
      .sn_ref_x(cp_tag[ZM_TAG_REFX+:2]),
      .sn_ref_y(cp_tag[ZM_TAG_REFY+:2]),
      .sn_format(mo_format_s0[0]),
      .seq_clear(seq_clear),
      .cfg_shift(cfg_mon_meas[ZM_MON_SNR_SHIFT+:ZM_MON_MEAS_SHIFT_W]),
      .sn_snr_x(mo_snr_x),
      .sn_snr_y(mo_snr_y),
      .sn_evm_x(mo_evm_x),
      .sn_evm_y(mo_evm_y),
      .sn_mse_x(mo_mse_x),
      .sn_mse_y(mo_mse_y),
      .sn_blocks(mo_blocks),
      .sn_drops(mo_snr_drops)
  );

  // training bit errors
  zm_mon_ber #(
      .P(P)
  ) u_ber (
      .clk(clk),
      .rst_n(rst_n),
      .br_valid(cp_valid),
      .br_sof(cp_tag[ZM_TAG_SOF]),
      .br_trn(cp_tag[ZM_TAG_TRN]),
      .br_xi(cp_xi),
      .br_xq(cp_xq),
      .br_yi(cp_yi),
      .br_yq(cp_yq),
      .br_ref_x(cp_tag[ZM_TAG_REFX+:2*P]),
      .br_ref_y(cp_tag[ZM_TAG_REFY+:2*P]),
      .br_format(mo_format_s0[0]),
      .seq_clear(seq_clear),
      .cfg_shift(cfg_mon_meas[ZM_MON_BER_SHIFT+:ZM_MON_MEAS_SHIFT_W]),
      .br_errors_x(mo_ber_x),
      .br_errors_y(mo_ber_y),
      .br_bits(mo_ber_bits),
      .br_windows(mo_windows),
      .br_drops(mo_ber_drops)
  );

  // Take the coarse word in the ninth clock after the correlation strobe,
  // the first clock in which zm_foe shows it.
  always @(*) begin
    mo_coarse_next = mo_coarse_q;
    if (seq_clear) begin
      mo_coarse_next = {FREQ_W{1'b0}};
    end else if (mo_corr_q[COARSE_LAT-1]) begin
      mo_coarse_next = fo_freq[FREQ_W-1:0];
    end
  end

  // split the frequency word into coarse and fine parts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mo_corr_q   <= {COARSE_LAT{1'b0}};
      mo_coarse_q <= {FREQ_W{1'b0}};
      mo_fine_q   <= {FREQ_W{1'b0}};
    end else begin
      mo_corr_q   <= {mo_corr_q[COARSE_LAT-2:0], sy_corr_valid};
      mo_coarse_q <= mo_coarse_next;
      mo_fine_q   <= fo_freq[FREQ_W-1:0] - mo_coarse_next;
    end
  end

  // capture buffer
  zm_mon_cap #(
      .P(P)
  ) u_cap (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .adc_xi(adc_xi),
      .adc_xq(adc_xq),
      .adc_yi(adc_yi),
      .adc_yq(adc_yq),
      .cp_valid(cp_valid),
      .cp_xi(cp_xi),
      .cp_xq(cp_xq),
      .cp_yi(cp_yi),
      .cp_yq(cp_yq),
      .cp_sf(cp_tag[ZM_TAG_SF+:ZM_SF_W]),
      .cp_beat(cp_tag[ZM_TAG_BEAT+:ZM_BEAT_W]),
      .ev_lol(mo_lol),
      .ev_los(mo_los || mo_watchdog),
      .ev_slip((cp_valid && cp_tag[ZM_TAG_SLIP]) || cp_uncorrectable),
      .ev_commit(dm_tok),
      .cfg_mon_cap_ctrl(cfg_mon_cap_ctrl),
      .cfg_mon_cap_cmd(cfg_mon_cap_cmd),
      .mo_win_req(mo_win_req),
      .mo_win_we(mo_win_we),
      .mo_win_addr(mo_win_addr),
      .mo_win_ack(mo_win_ack),
      .mo_win_rdata(mo_win_rdata),
      .mo_win_err(mo_win_err),
      .ca_status(mo_cap_status),
      .ca_frame(mo_cap_frame),
      .ca_done(mo_cap_done)
  );

  // Captured entries are never written over the window, and F has 24 bits.
  assign mo_inputs_unused = ^{mo_win_wdata, fo_freq[31:FREQ_W]};

  // read-only register words
  assign mo_regs[ZM_MON_RO_SNR_X*32+:32] = {{(32 - ZM_MON_SNR_W) {1'b0}}, mo_snr_x};
  assign mo_regs[ZM_MON_RO_SNR_Y*32+:32] = {{(32 - ZM_MON_SNR_W) {1'b0}}, mo_snr_y};
  assign mo_regs[ZM_MON_RO_EVM*32+:32] = {mo_evm_y, mo_evm_x};
  assign mo_regs[ZM_MON_RO_MSE_X*32+:32] = {{(32 - ZM_MON_MSE_W) {1'b0}}, mo_mse_x};
  assign mo_regs[ZM_MON_RO_MSE_Y*32+:32] = {{(32 - ZM_MON_MSE_W) {1'b0}}, mo_mse_y};
  assign mo_regs[ZM_MON_RO_MEAS_STATUS*32+:32] = {
    mo_ber_drops, mo_windows, mo_snr_drops, mo_blocks
  };
  assign mo_regs[ZM_MON_RO_BER_X*32+:32] = {{(32 - ZM_MON_BER_W) {1'b0}}, mo_ber_x};
  assign mo_regs[ZM_MON_RO_BER_Y*32+:32] = {{(32 - ZM_MON_BER_W) {1'b0}}, mo_ber_y};
  assign mo_regs[ZM_MON_RO_BER_BITS*32+:32] = {{(32 - ZM_MON_BER_W) {1'b0}}, mo_ber_bits};
  assign mo_regs[ZM_MON_RO_FREQ_COARSE*32+:32] = {
    {(32 - FREQ_W) {mo_coarse_q[FREQ_W-1]}}, mo_coarse_q
  };
  assign mo_regs[ZM_MON_RO_FREQ_FINE*32+:32] = {{(32 - FREQ_W) {mo_fine_q[FREQ_W-1]}}, mo_fine_q};
  assign mo_regs[ZM_MON_RO_CAP_STATUS*32+:32] = mo_cap_status;
  assign mo_regs[ZM_MON_RO_CAP_FRAME*32+:32] = mo_cap_frame;

endmodule
