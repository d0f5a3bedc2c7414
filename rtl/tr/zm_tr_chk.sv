// Timing recovery checker

module zm_tr_chk #(
    parameter int P = 64,
    parameter int DELAY = 2,
    parameter int RING_W = 1,
    parameter int RANGE = 8,
    parameter int AID_SLOTS = 2,
    parameter int AID_SLOT_W = 1,
    parameter int AID_AHEAD = 1,
    parameter int PATH_WORDS = 32,
    parameter int PHASE_W = 15
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         cd_valid,
    input logic        [           7:0] cd_sb,
    input logic                         tr_valid,
    input logic        [           7:0] tr_sb,
    input logic                         tr_run,
    input logic                         tr_first_in,
    input logic                         tr_last_in,
    input logic                         tr_slip_in,
    input logic        [    RING_W-1:0] tr_slot_q,
    input logic        [    RING_W-1:0] lp_slot_u2,
    input logic                         lp_done_u2,
    input logic signed [          21:0] lp_t_q,
    input logic        [          15:0] tr_slip_count,
    input logic        [          16:0] synth_freq,
    input logic                         synth_valid,
    input logic                         tr_lock,
    input logic                         lp_aid,
    input logic                         lp_aid_u2,
    input logic                         lp_preset_u2,
    input logic signed [          34:0] lp_rate_q,
    input logic signed [          34:0] lp_g_q,
    input logic signed [          32:0] lp_f_q,
    input logic                         lp_done_u1,
    input logic        [AID_SLOT_W-1:0] lp_aid_slot_q,
    input logic        [           4:0] lp_aid_primed_q,
    input logic                         ai_valid_a4,
    input logic        [AID_SLOT_W-1:0] ai_slot_a4,
    input logic        [           3:0] ai_rounds,
    input logic        [           3:0] ai_rounds_max,
    input logic                         lp_updated_q,
    input logic signed [          21:0] lp_comp_q,
    input logic        [           5:0] lp_path_words_q,
    input logic        [           4:0] lp_path_ptr_q,
    input logic signed [   PHASE_W-1:0] lp_path_line_q [PATH_WORDS]
);

  localparam int LAT = 12;
  localparam int T_HIGH = (RANGE + 1) * 65536;
  localparam int T_LOW = -RANGE * 65536;
  localparam logic signed [32:0] F_RAIL_HIGH = {1'b0, {32{1'b1}}};
  localparam logic signed [32:0] F_RAIL_LOW = {1'b1, 32'd0};

  // count clocks since reset release
  logic [LAT:0] live_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= '0;
    else live_q <= {live_q[LAT-1:0], 1'b1};
  end

  // fixed latency of the beat stream
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) live_q[LAT-1] |-> tr_valid == $past(
      cd_valid, LAT
  ));

  // token and lane pass unchanged, slip only from this unit
  a_sideband :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_q[LAT-1] && tr_valid |-> {tr_sb[7:2], tr_sb[0]} == $past(
      {cd_sb[7:2], cd_sb[0]}, LAT
  ));

  a_slip_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_q[LAT-1] && tr_valid |-> tr_sb[1] == ($past(
      tr_slip_in, LAT
  ) || $past(
      cd_sb[1], LAT
  )));

  // slips are counted one at a time
  a_slip_count :
  assert property (@(posedge clk) disable iff (!rst_n) tr_slip_count != $past(
      tr_slip_count
  ) |-> $past(
      tr_slip_in
  ) && tr_slip_count == $past(
      tr_slip_count
  ) + 16'd1);

  // offset stays inside the elastic range
  a_offset_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(lp_t_q) < T_HIGH && int'(lp_t_q) >= T_LOW);

  // every slot is rewritten before the block that reads it
  logic [DELAY-1:0] fresh_q;
  logic [7:0] blocks_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q  <= '0;
      blocks_q <= '0;
    end else if (!tr_run) begin
      fresh_q  <= '0;
      blocks_q <= '0;
    end else begin
      if (tr_first_in) fresh_q[tr_slot_q] <= 1'b0;
      if (lp_done_u2) fresh_q[lp_slot_u2] <= 1'b1;
      if (tr_last_in && blocks_q != 8'hFF) blocks_q <= blocks_q + 8'd1;
    end
  end

  a_ring_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_run && tr_first_in && int'(blocks_q) >= DELAY |-> fresh_q[tr_slot_q]);

  a_ring_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_first_in && lp_done_u2 |-> tr_slot_q != lp_slot_u2);

  // the word is zero while the loop is stopped
  a_word_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !tr_run ##1 !tr_run |-> synth_freq == '0);

  // the integrator leaves the word range only past the rail that holds the word
  a_integrator_past_rail :
  assert property (@(posedge clk) disable iff (!rst_n)
      lp_g_q != 35'(lp_f_q) |-> (lp_f_q == F_RAIL_HIGH && lp_g_q > 35'(lp_f_q)) ||
      (lp_f_q == F_RAIL_LOW && lp_g_q < 35'(lp_f_q)));

  a_word_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) synth_freq != $past(
      synth_freq
  ) |-> synth_valid);

  // the aid holds the loop offset, apart from the rate and one preset, and never runs in lock
  logic signed [21:0] own_offset;
  assign own_offset = lp_t_q - lp_comp_q;

  a_aid_holds_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_run && lp_done_u2 && lp_aid_u2 && !lp_preset_u2 && lp_rate_q == '0 |=> own_offset == $past(
      own_offset
  ));

  logic preset_seen_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) preset_seen_q <= 1'b0;
    else if (!tr_run) preset_seen_q <= 1'b0;
    else if (lp_done_u2 && lp_preset_u2) preset_seen_q <= 1'b1;
  end

  a_aid_preset_once :
  assert property (@(posedge clk) disable iff (!rst_n) tr_run && preset_seen_q && lp_done_u2 |-> !lp_preset_u2);

  a_aid_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) lp_aid |-> !tr_lock);

  // the handover is final until the loop restarts
  logic handed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) handed_q <= 1'b0;
    else if (!tr_run) handed_q <= 1'b0;
    else if (lp_done_u2 && !lp_aid_u2) handed_q <= 1'b1;
  end

  a_aid_handover_final :
  assert property (@(posedge clk) disable iff (!rst_n) tr_run && handed_q && lp_done_u2 |-> !lp_aid_u2);

  a_aid_rounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      ai_rounds <= ((ai_rounds_max == 4'd0) ? 4'd1 : ai_rounds_max));

  // every aid entry is written before the update that reads it
  logic [AID_SLOTS-1:0] aid_fresh_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) aid_fresh_q <= '0;
    else if (!tr_run) aid_fresh_q <= '0;
    else begin
      if (lp_done_u1 && lp_aid_primed_q == 5'(AID_AHEAD)) aid_fresh_q[lp_aid_slot_q] <= 1'b0;
      if (ai_valid_a4) aid_fresh_q[ai_slot_a4] <= 1'b1;
    end
  end

  a_aid_ring_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_run && lp_done_u1 && lp_aid_primed_q == 5'(AID_AHEAD) |-> aid_fresh_q[lp_aid_slot_q]);

  a_aid_ring_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      lp_done_u1 && ai_valid_a4 |-> lp_aid_slot_q != ai_slot_a4);

  // the compensation is always the negated phase of the words in the window
  function automatic logic signed [21:0] window_sum(input logic [5:0] words,
                                                    input logic [4:0] next);
    logic signed [21:0] sum;
    sum = '0;
    for (int age = 1; age <= PATH_WORDS; age++) begin
      if (age <= int'(words)) sum += 22'(lp_path_line_q[5'(int'(next)-age)]);
    end
    return sum;
  endfunction

  a_path_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_run && lp_updated_q |-> lp_comp_q == -window_sum(
      lp_path_words_q, lp_path_ptr_q
  ));

  a_path_words_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(lp_path_words_q) <= PATH_WORDS);

  // the window length holds for the whole run
  logic path_seen_q;
  logic [5:0] path_words_seen_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_seen_q <= 1'b0;
      path_words_seen_q <= '0;
    end else if (!tr_run) begin
      path_seen_q <= 1'b0;
    end else if (lp_updated_q) begin
      path_seen_q <= 1'b1;
      path_words_seen_q <= lp_path_words_q;
    end
  end

  a_path_words_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_run && lp_updated_q && path_seen_q |-> lp_path_words_q == path_words_seen_q);

endmodule

bind zm_tr zm_tr_chk #(
    .P         (P),
    .DELAY     (ZM_TR_DELAY),
    .RING_W    (ZM_TR_RING_W),
    .RANGE     (ZM_TR_RANGE),
    .AID_SLOTS (ZM_TR_AID_SLOTS),
    .AID_SLOT_W(ZM_TR_AID_SLOT_W),
    .AID_AHEAD (ZM_TR_AID_AHEAD),
    .PATH_WORDS(ZM_TR_PATH_WORDS),
    .PHASE_W   (ZM_TR_PHASE_W)
) u_tr_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cd_valid       (cd_valid),
    .cd_sb          (cd_sb),
    .tr_valid       (tr_valid),
    .tr_sb          (tr_sb),
    .tr_run         (tr_run),
    .tr_first_in    (tr_first_in),
    .tr_last_in     (tr_last_in),
    .tr_slip_in     (tr_slip_in),
    .tr_slot_q      (tr_slot_q),
    .lp_slot_u2     (u_loop.lp_slot_u2),
    .lp_done_u2     (u_loop.lp_done_u2),
    .lp_t_q         (u_loop.lp_t_q),
    .tr_slip_count  (tr_slip_count),
    .synth_freq     (synth_freq),
    .synth_valid    (synth_valid),
    .tr_lock        (tr_lock),
    .lp_aid         (u_loop.lp_aid),
    .lp_aid_u2      (u_loop.lp_aid_u2),
    .lp_preset_u2   (u_loop.lp_preset_u2),
    .lp_rate_q      (u_loop.lp_rate_q),
    .lp_g_q         (u_loop.lp_g_q),
    .lp_f_q         (u_loop.lp_f_q),
    .lp_done_u1     (u_loop.lp_done_u1),
    .lp_aid_slot_q  (u_loop.lp_aid_slot_q),
    .lp_aid_primed_q(u_loop.lp_aid_primed_q),
    .ai_valid_a4    (u_loop.u_aid.ai_valid_a4),
    .ai_slot_a4     (u_loop.u_aid.ai_slot_a4),
    .ai_rounds      (u_loop.u_aid.ai_rounds),
    .ai_rounds_max  (u_loop.u_aid.ai_rounds_max),
    .lp_updated_q   (u_loop.lp_updated_q),
    .lp_comp_q      (u_loop.lp_comp_q),
    .lp_path_words_q(u_loop.lp_path_words_q),
    .lp_path_ptr_q  (u_loop.lp_path_ptr_q),
    .lp_path_line_q (u_loop.lp_path_line_q)
);
