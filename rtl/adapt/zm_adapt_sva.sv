// Tap owner checker

module zm_adapt_sva #(
    parameter int P = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] cfg_ctrl,
    input logic [31:0] cfg_adapt_ctrl,
    input logic        seq_clear,
    input logic        seq_reseed,
    input logic        ad_win_req,
    input logic        ad_win_we,
    input logic        ad_win_ack,
    input logic        ad_win_err,
    input logic        ad_taps_load,
    input logic        ad_taps_mark,
    input logic        ad_singular,
    input logic        ad_reseed_done,
    input logic        ad_in_flight,
    input logic        ad_win_write,
    input logic        ad_exec_clear,
    input logic        ad_exec_reseed,
    input logic        ad_exec_swap,
    input logic        ad_exec_yshift,
    input logic        ad_exec_center,
    input logic        ad_fir_we,
    input logic        ad_trk_we,
    input logic        ad_rot_we,
    input logic [63:0] ad_trk_re,
    input logic [63:0] ad_trk_im,
    input logic [63:0] ad_rot_re,
    input logic [63:0] ad_rot_im,
    input logic [ 1:0] ad_grad_mode,
    input logic        mi_valid,
    input logic        mi_reg_valid,
    input logic        fo_valid,
    input logic        cp_pre_valid,
    input logic [ 5:0] ad_mi_count_q,
    input logic [ 5:0] ad_cp_count_q,
    input logic [71:0] ad_rate_sums,
    input logic        ad_converged,
    input logic [ 7:0] ad_conv_count
);

  localparam int ADAPT_EN = 1;
  localparam int ROT_EN = 18;
  localparam int BLOCK = 8;
  localparam int RESEED_BOUND = 40;

  // acknowledge answers a held request, one clock long
  a_ack_held_request :
  assert property (@(posedge clk) disable iff (!rst_n) ad_win_ack |-> ad_win_req && $past(
      ad_win_req
  ));

  a_ack_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) ad_win_ack |=> !ad_win_ack);

  // writes are refused while the adaptation owns the taps
  a_owned_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      ad_win_req && ad_win_we && !ad_win_ack && cfg_ctrl[ADAPT_EN]
  ) && ad_win_ack |-> ad_win_err);

  // one change of the working set per clock, never during a push
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ad_win_write, ad_exec_clear, ad_exec_reseed, ad_exec_swap, ad_exec_yshift, ad_exec_center}
  ));

  // loops never write during a row operation or a push
  a_loops_suspended :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ad_in_flight || ad_exec_clear || ad_exec_reseed || ad_exec_swap || ad_exec_yshift ||
       ad_exec_center) |-> !(ad_fir_we || ad_trk_we || ad_rot_we));

  a_no_change_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      ad_in_flight |-> !(ad_win_write || ad_exec_clear || ad_exec_reseed || ad_exec_swap ||
                         ad_exec_yshift || ad_exec_center));

  // marks and completions ride on a tap load
  a_mark_with_load :
  assert property (@(posedge clk) disable iff (!rst_n) ad_taps_mark |-> ad_taps_load);

  a_reseed_done_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      ad_reseed_done |-> ad_taps_load && ad_taps_mark);

  // a re-seed completes unless a restart cancels it
  a_reseed_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_reseed && !seq_clear) |-> ##[1:RESEED_BOUND] (ad_reseed_done || seq_clear));

  // singular pulses only under adaptation ownership
  a_singular_owned :
  assert property (@(posedge clk) disable iff (!rst_n) ad_singular |-> $past(cfg_ctrl[ADAPT_EN]));

  a_singular_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ad_singular |=> !ad_singular);

  // tracker loop: a loop load 9 clocks after its beat, in use one clock later
  localparam int TRK_LOAD = 9;
  localparam int TRK_BOUND = 10;
  localparam int DD_LOAD = 15;
  localparam int DD_BOUND = 64;
  localparam int HIST_DEPTH = 64;
  localparam int PHASE_DEPTH = 32;

  a_trk_loop :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      ad_trk_we
  ) |-> $past(
      mi_valid, TRK_LOAD
  ) && (TRK_LOAD + 1 <= TRK_BOUND));

  // rotation loop: a loop load 16 clocks after its beat
  localparam int ROT_LOAD = 16;

  a_rot_loop :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      ad_rot_we
  ) |-> $past(
      mi_valid, ROT_LOAD
  ));

  // rate sums: zero up to P = 8 and while the rotation loop is off, moved only by a loop write
  localparam int RATE_W = 24;
  localparam int GRAD_MAX = 2 * 32767;

  function automatic logic rate_step_fits(logic [71:0] later, logic [71:0] earlier);
    int   step;
    logic fits;
    fits = 1'b1;
    for (int sum = 0; sum < 3; sum++) begin
      step = int'($signed(later[sum*RATE_W+:RATE_W])) - int'($signed(earlier[sum*RATE_W+:RATE_W]));
      if (step > GRAD_MAX || step < -GRAD_MAX - 2) fits = 1'b0;
    end
    return fits;
  endfunction

  if (P <= 8) begin : g_no_rate
    a_rate_none :
    assert property (@(posedge clk) disable iff (!rst_n) ad_rate_sums == '0);
  end

  a_rate_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ad_exec_clear || !cfg_ctrl[ADAPT_EN] || !cfg_adapt_ctrl[ROT_EN]) |=> ad_rate_sums == '0);

  a_rate_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ad_rot_we && !ad_exec_clear && cfg_ctrl[ADAPT_EN] && cfg_adapt_ctrl[ROT_EN] |=> $stable(
      ad_rate_sums
  ));

  // each rate sum stays where its rate term fits 16 bits
  localparam int RATE_MAX = 32767 * 64;

  function automatic logic rate_in_range(logic [71:0] sums);
    int   value;
    logic fits;
    fits = 1'b1;
    for (int sum = 0; sum < 3; sum++) begin
      value = int'($signed(sums[sum*RATE_W+:RATE_W]));
      if (value > RATE_MAX || value < -RATE_MAX) fits = 1'b0;
    end
    return fits;
  endfunction

  a_rate_clamp :
  assert property (@(posedge clk) disable iff (!rst_n) rate_in_range(ad_rate_sums));

  a_rate_step :
  assert property (@(posedge clk) disable iff (!rst_n) ad_rot_we |=> rate_step_fits(
      ad_rate_sums, $past(ad_rate_sums)
  ));

  // both matrices keep the form [a b; -conj(b) conj(a)]
  function automatic logic [15:0] negate16(logic [15:0] value);
    return (value == 16'h8000) ? 16'h7FFF : -value;
  endfunction

  function automatic logic special_unitary(logic [63:0] mat_re, logic [63:0] mat_im);
    return (mat_re[48+:16] == mat_re[0+:16]) && (mat_im[48+:16] == negate16(mat_im[0+:16])) &&
        (mat_re[32+:16] == negate16(mat_re[16+:16])) && (mat_im[32+:16] == mat_im[16+:16]);
  endfunction

  a_trk_form :
  assert property (@(posedge clk) disable iff (!rst_n) special_unitary(ad_trk_re, ad_trk_im));

  a_rot_form :
  assert property (@(posedge clk) disable iff (!rst_n) special_unitary(ad_rot_re, ad_rot_im));

  // DD loop: mimo output beat to the taps in use, checked at P = 8 without gaps
  int unsigned cycle;
  int unsigned last_gap;
  int unsigned stamp[HIST_DEPTH];
  int hist_fill;
  int phase_fill;
  logic seen_cp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      last_gap <= 0;
      hist_fill <= 0;
      phase_fill <= 0;
      seen_cp <= 1'b0;
    end else begin
      if (cp_pre_valid) seen_cp <= 1'b1;
      cycle <= cycle + 1;
      if (!mi_valid) last_gap <= cycle;
      if (mi_valid) stamp[ad_mi_count_q] <= cycle;
      hist_fill  <= hist_fill + int'(mi_reg_valid) - int'(cp_pre_valid);
      phase_fill <= phase_fill + int'(fo_valid) - int'(cp_pre_valid);
    end
  end

  // the loop bound is stated at P = 8
  if (P == 8) begin : g_dd_loop
    a_dd_loop :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        ad_fir_we
    ) && (ad_grad_mode == 2'd3) && $past(
        cp_pre_valid, DD_LOAD
    ) && (last_gap < stamp[$past(
        ad_cp_count_q, DD_LOAD
    )]) |-> (cycle + 1 - stamp[$past(
        ad_cp_count_q, DD_LOAD
    )] <= DD_BOUND));
  end

  // above P = 8 a decision-directed count converges only after 128 beats of blocks
  function automatic logic [7:0] dd_settle(logic [2:0] block);
    return 8'd128 >> ((block > 3'd4) ? 3'd4 : block);
  endfunction

  if (P > 8) begin : g_dd_settle
    a_dd_settle :
    assert property (@(posedge clk) disable iff (!rst_n) ad_converged && $past(
        cfg_ctrl[ADAPT_EN] && (ad_grad_mode == 2'd3)
    ) |-> $past(
        ad_conv_count >= dd_settle(cfg_adapt_ctrl[BLOCK+:3])
    ));
  end

  // beats between the regressor export and the cpr error fit the history, once cpr delivers
  a_hist_fits :
  assert property (@(posedge clk) disable iff (!rst_n) seen_cp |-> hist_fill < HIST_DEPTH);

  a_phase_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      seen_cp |-> phase_fill >= 0 && phase_fill < PHASE_DEPTH);

endmodule

bind zm_adapt zm_adapt_sva #(
    .P(P)
) u_adapt_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg_ctrl      (cfg_ctrl),
    .cfg_adapt_ctrl(cfg_adapt_ctrl),
    .seq_clear     (seq_clear),
    .seq_reseed    (seq_reseed),
    .ad_win_req    (ad_win_req),
    .ad_win_we     (ad_win_we),
    .ad_win_ack    (ad_win_ack),
    .ad_win_err    (ad_win_err),
    .ad_taps_load  (ad_taps_load),
    .ad_taps_mark  (ad_taps_mark),
    .ad_singular   (ad_singular),
    .ad_reseed_done(ad_reseed_done),
    .ad_in_flight  (ad_in_flight),
    .ad_win_write  (ad_win_write),
    .ad_exec_clear (ad_exec_clear),
    .ad_exec_reseed(ad_exec_reseed),
    .ad_exec_swap  (ad_exec_swap),
    .ad_exec_yshift(ad_exec_yshift),
    .ad_exec_center(ad_exec_center),
    .ad_fir_we     (ad_fir_we),
    .ad_trk_we     (ad_trk_we),
    .ad_rot_we     (ad_rot_we),
    .ad_trk_re     (ad_trk_re),
    .ad_trk_im     (ad_trk_im),
    .ad_rot_re     (ad_rot_re),
    .ad_rot_im     (ad_rot_im),
    .ad_grad_mode  (ad_grad_mode),
    .mi_valid      (mi_valid),
    .mi_reg_valid  (mi_reg_valid),
    .fo_valid      (fo_valid),
    .cp_pre_valid  (cp_pre_valid),
    .ad_mi_count_q (ad_mi_count_q),
    .ad_cp_count_q (ad_cp_count_q),
    .ad_rate_sums  (u_rot.rt_rate_sums),
    .ad_converged  (ad_converged),
    .ad_conv_count (ad_conv_count)
);
