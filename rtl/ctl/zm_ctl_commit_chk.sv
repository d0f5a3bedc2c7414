// Commit engine checker

module zm_ctl_commit_chk #(
    parameter int SF_W = 16,
    parameter int FLIGHT_W = 9,
    parameter int POS_W = 28,
    parameter int BEAT_BITS = 12
) (
    input logic                clk,
    input logic                rst_n,
    input logic                cm_commit_req,
    input logic                cm_cancel_req,
    input logic                adc_valid,
    input logic                sy_valid,
    input logic                sy_tok,
    input logic                dm_tok,
    input logic                cm_tok,
    input logic                cm_accept,
    input logic                cm_done,
    input logic                cm_defer,
    input logic                cm_refuse,
    input logic                cm_armed,
    input logic                cm_inflight,
    input logic [    SF_W-1:0] cm_target_sf,
    input logic [    SF_W-1:0] cm_in_sf,
    input logic [   POS_W-1:0] cm_in_pos_q,
    input logic [FLIGHT_W-1:0] cm_flight_q,
    input logic                cm_rebase,
    input logic [   POS_W-1:0] cm_sy_pos,
    input logic                cm_cancel_ok,
    input logic                cm_busy
);

  // token position and whether a rebase followed it
  logic             clean_q;
  logic [POS_W-1:0] tok_pos_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_q   <= 1'b0;
      tok_pos_q <= '0;
    end else if (cm_tok) begin
      clean_q   <= 1'b1;
      tok_pos_q <= cm_in_pos_q;
    end else if (cm_rebase) begin
      clean_q <= 1'b0;
    end
  end

  // token leaves sync on its target without a rebase
  a_tok_lands_on_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      sy_valid && sy_tok && clean_q && !cm_rebase |-> cm_sy_pos == tok_pos_q);

  // every commit ends once, in done or cancel
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(cm_done && cm_cancel_ok));

  a_busy_until_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      cm_busy && !cm_done && !cm_cancel_ok |=> cm_busy);

  a_outcome_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cm_done || cm_cancel_ok |=> !cm_busy);

  a_refuse_keeps_target :
  assert property (@(posedge clk) disable iff (!rst_n) cm_refuse && !cm_defer |=> $stable(
      cm_target_sf
  ));

  // token with a beat, from an armed engine, on the target position
  a_tok_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) cm_tok |-> adc_valid && cm_armed);

  a_tok_on_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      cm_tok |-> cm_in_pos_q == {cm_target_sf, {BEAT_BITS{1'b0}}});

  // one token per commit
  a_tok_then_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) cm_tok |=> cm_inflight);

  a_no_tok_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) cm_inflight |-> !cm_tok);

  // exclusive engine states
  a_states_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(cm_armed && cm_inflight));

  // accept only when idle, refuse otherwise
  a_accept_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      cm_accept |-> !cm_armed && !cm_inflight ##1 cm_armed);

  a_refuse_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      cm_commit_req && (cm_armed || cm_inflight) |-> cm_refuse && !cm_accept);

  // a deferral moves past the next input beat
  a_defer_forward :
  assert property (@(posedge clk) disable iff (!rst_n) cm_defer |=> cm_target_sf == $past(
      cm_in_sf
  ) + 1'b1);

  // target moves only on acceptance or deferral
  a_target_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      cm_accept
  ) && !$past(
      cm_defer
  ) |-> $stable(
      cm_target_sf
  ));

  // done only for the token in flight
  a_done_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) dm_tok |-> cm_inflight);

  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cm_done |=> !cm_armed && !cm_inflight);

  // no token at the sync output without one in flight
  a_sync_tok_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) sy_valid && sy_tok |-> cm_inflight);

  // beat count stays in range
  a_flight_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) sy_valid |-> cm_flight_q != '0);

  a_flight_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) adc_valid |-> cm_flight_q != '1);

  // cover the special outcomes
  c_defer :
  cover property (@(posedge clk) disable iff (!rst_n) cm_defer);
  c_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) cm_cancel_req && cm_armed ##1 !cm_armed);
  c_refuse :
  cover property (@(posedge clk) disable iff (!rst_n) cm_refuse);
  c_done :
  cover property (@(posedge clk) disable iff (!rst_n) cm_done);

endmodule

bind zm_ctl_commit zm_ctl_commit_chk #(
    .SF_W(SF_W),
    .FLIGHT_W(FLIGHT_W),
    .POS_W(POS_W),
    .BEAT_BITS(BEAT_BITS)
) u_commit_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cm_commit_req(cm_commit_req),
    .cm_cancel_req(cm_cancel_req),
    .adc_valid    (adc_valid),
    .sy_valid     (sy_valid),
    .sy_tok       (sy_tok),
    .dm_tok       (dm_tok),
    .cm_tok       (cm_tok),
    .cm_accept    (cm_accept),
    .cm_done      (cm_done),
    .cm_defer     (cm_defer),
    .cm_refuse    (cm_refuse),
    .cm_armed     (cm_armed),
    .cm_inflight  (cm_inflight),
    .cm_target_sf (cm_target_sf),
    .cm_in_sf     (cm_in_sf),
    .cm_in_pos_q  (cm_in_pos_q),
    .cm_flight_q  (cm_flight_q),
    .cm_rebase    (cm_rebase),
    .cm_sy_pos    (cm_sy_pos),
    .cm_cancel_ok (cm_cancel_ok),
    .cm_busy      (cm_busy)
);
