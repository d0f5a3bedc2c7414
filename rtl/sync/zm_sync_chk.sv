// Frame synchronization checker

module zm_sync_chk #(
    parameter int P = 64,
    parameter int TAG_W = 36 + 4 * 64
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
    input logic [3:0] sy_state
);

  `include "zm_params.vh"

  localparam int BEAT_W = $clog2(ZM_BEATS_SF);
  localparam logic [3:0] FOUND = 4'd6;
  localparam logic [3:0] ALIGN = 4'd4;

  logic [BEAT_W-1:0] last_beat_q;
  logic seen_q;
  wire [BEAT_W-1:0] beat = sy_tag[ZM_TAG_BEAT+:BEAT_W];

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

endmodule

bind zm_sync zm_sync_chk #(
    .P(P),
    .TAG_W(ZM_TAG_W)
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
    .sy_state(sy_state)
);
