// Frame synchronization checker

module zm_sync_chk #(
    parameter int P = 64,
    parameter int TAG_W = 36 + 4 * 64,
    parameter int MAG_W = 9
) (
    input logic clk,
    input logic rst_n,
    input logic mi_valid,
    input logic seq_clear,
    input logic sy_valid,
    input logic [TAG_W-1:0] sy_tag,
    input logic sy_shift_req,
    input logic sy_swap_req,
    input logic sy_yshift_req,
    input logic [2:0] sy_yshift,
    input logic sy_corr_valid,
    input logic sy_rebase,
    input logic sy_found,
    input logic sy_frame_ok,
    input logic sy_frame_miss,
    input logic sy_quad_valid,
    input logic [3:0] sy_state,
    input logic [3:0] sy_kept,
    input logic [3:0] sy_kept_sum,
    input logic [1:0] sy_win,
    input logic [MAG_W-1:0] sy_kept_mag0,
    input logic [MAG_W-1:0] sy_kept_mag1,
    input logic [MAG_W-1:0] sy_kept_mag2,
    input logic [MAG_W-1:0] sy_kept_mag3,
    input logic sy_cr_valid,
    input logic [3:0] sy_cr_found,
    input logic [4*MAG_W-1:0] sy_cr_mag,
    input logic [4*6-1:0] sy_cr_lane
);

  `include "zm_params.vh"

  localparam int BEAT_W = $clog2(ZM_BEATS_SF);
  localparam logic [3:0] FOUND = 4'd6;
  localparam logic [3:0] ALIGN = 4'd4;
  localparam logic [3:0] HOLD = 4'd2;
  localparam logic [3:0] ORDER = 4'd8;
  // 63 agreeing codes on a diagonal give 189 + 189 / 2
  localparam int QMAG_MAX = 283;

  logic [3:0][MAG_W-1:0] kept_mag;
  logic [3:0] earlier;
  logic [BEAT_W-1:0] last_beat_q;
  logic seen_q;
  wire [BEAT_W-1:0] beat = sy_tag[ZM_TAG_BEAT+:BEAT_W];

  assign kept_mag[0] = sy_kept_mag0;
  assign kept_mag[1] = sy_kept_mag1;
  assign kept_mag[2] = sy_kept_mag2;
  assign kept_mag[3] = sy_kept_mag3;
  assign earlier = (4'd1 << sy_win) - 4'd1;

  // remember the last tagged beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      last_beat_q <= '0;
    end else if (sy_valid) begin
      seen_q <= 1'b1;
      last_beat_q <= beat;
    end
  end

  // Tag stage adds one clock. A beat offered in the last clock of reset is
  // not taken, so the past reset qualifies the past valid.
  a_tag_latency :
  assert property (@(posedge clk) disable iff (!rst_n) sy_valid == ($past(
      mi_valid
  ) && $past(
      rst_n
  )));

  // beats are numbered in order unless rebased
  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sy_valid && seen_q && !sy_rebase) |-> beat == BEAT_W'(last_beat_q + 1'b1));

  // frame fields agree with the beat index
  a_sof_is_training :
  assert property (@(posedge clk) disable iff (!rst_n)
      sy_valid && sy_tag[ZM_TAG_SOF] |-> sy_tag[ZM_TAG_TRN] && beat == '0);
  a_pilot_not_training :
  assert property (@(posedge clk) disable iff (!rst_n)
      sy_valid && sy_tag[ZM_TAG_PLT] |-> !sy_tag[ZM_TAG_TRN]);
  a_refs_only_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      sy_valid && !sy_tag[ZM_TAG_TRN] && !sy_tag[ZM_TAG_PLT] |->
      sy_tag[ZM_TAG_REFX+:2*P] == '0 && sy_tag[ZM_TAG_REFY+:2*P] == '0);

  // orders are single-clock pulses
  a_shift_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sy_shift_req |=> !sy_shift_req);
  a_swap_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sy_swap_req |=> !sy_swap_req);
  a_yshift_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sy_yshift_req |=> !sy_yshift_req);
  a_rebase_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sy_rebase |=> !sy_rebase);

  // alignment follows the coarse statistic by one clock
  a_shift_after_corr :
  assert property (@(posedge clk) disable iff (!rst_n)
      sy_corr_valid && !seq_clear |=> sy_shift_req || seq_clear);

  // a Y row shift is one or two symbols either way
  a_yshift_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      sy_yshift_req |-> sy_yshift inside {3'd1, 3'd2, 3'd6, 3'd7});

  // a Y row shift never comes with an alignment
  a_yshift_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      sy_yshift_req |-> !sy_corr_valid && !sy_shift_req && !sy_swap_req);

  // the frame is found only in the found state
  a_found_state :
  assert property (@(posedge clk) disable iff (!rst_n) sy_found |-> sy_state == FOUND);

  // rebase happens only while aligning
  a_rebase_in_align :
  assert property (@(posedge clk) disable iff (!rst_n) sy_rebase |-> $past(sy_state) == ALIGN);

  // check results are exclusive and need the frame
  a_ok_or_miss :
  assert property (@(posedge clk) disable iff (!rst_n) !(sy_frame_ok && sy_frame_miss));
  a_quad_with_ok :
  assert property (@(posedge clk) disable iff (!rst_n) sy_quad_valid |-> sy_frame_ok);

  // a per-beat peak lies in the beat and within the reach of the codes
  for (genvar pair = 0; pair < 4; pair++) begin : g_pair
    a_peak_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
        sy_cr_valid && sy_cr_found[pair] |-> 32'(sy_cr_lane[pair*6+:6]) < P);
    a_peak_mag :
    assert property (@(posedge clk) disable iff (!rst_n)
        sy_cr_valid && sy_cr_found[pair] |-> 32'(sy_cr_mag[pair*MAG_W+:MAG_W]) <= QMAG_MAX);

    // a kept peak is only replaced by a larger one within the hold window
    a_kept_grows :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        sy_state
    ) == HOLD && sy_state inside {HOLD, 4'd7} && $past(
        sy_kept[pair]
    ) |-> sy_kept[pair] && kept_mag[pair] >= $past(
        kept_mag[pair]
    ));

    // The winner has the largest kept magnitude, and a pair earlier in the
    // order only loses to a strictly larger one.
    a_winner_largest :
    assert property (@(posedge clk) disable iff (!rst_n)
        sy_state == ORDER && sy_kept[pair] |->
        earlier[pair] ? kept_mag[pair] < kept_mag[sy_win] : kept_mag[pair] <= kept_mag[sy_win]);
  end

  a_winner_kept :
  assert property (@(posedge clk) disable iff (!rst_n) sy_state == ORDER |-> sy_kept[sy_win]);

  // the full precision sum is formed only for the best pair of each beat,
  // which the winner always was when its peak was kept
  a_winner_has_sum :
  assert property (@(posedge clk) disable iff (!rst_n) sy_state == ORDER |-> sy_kept_sum[sy_win]);

endmodule

bind zm_sync zm_sync_chk #(
    .P(P),
    .TAG_W(ZM_TAG_W),
    .MAG_W(ZM_SYNC_MAG_W)
) u_zm_sync_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mi_valid(mi_valid),
    .seq_clear(seq_clear),
    .sy_valid(sy_valid),
    .sy_tag(sy_tag),
    .sy_shift_req(sy_shift_req),
    .sy_swap_req(sy_swap_req),
    .sy_yshift_req(sy_yshift_req),
    .sy_yshift(sy_yshift),
    .sy_corr_valid(sy_corr_valid),
    .sy_rebase(sy_rebase),
    .sy_found(sy_found),
    .sy_frame_ok(sy_frame_ok),
    .sy_frame_miss(sy_frame_miss),
    .sy_quad_valid(sy_quad_valid),
    .sy_state(sy_state),
    .sy_kept(sy_kept),
    .sy_kept_sum(sy_kept_sum),
    .sy_win(sy_win),
    .sy_kept_mag0(sy_kept_mag[0]),
    .sy_kept_mag1(sy_kept_mag[1]),
    .sy_kept_mag2(sy_kept_mag[2]),
    .sy_kept_mag3(sy_kept_mag[3]),
    .sy_cr_valid(sy_cr_valid),
    .sy_cr_found(sy_cr_found),
    .sy_cr_mag(sy_cr_mag),
    .sy_cr_lane(sy_cr_lane)
);
