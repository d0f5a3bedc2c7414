// Tap owner checker

module zm_adapt_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] cfg_ctrl,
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
    input logic        ad_exec_yshift
);

  localparam int ADAPT_EN = 1;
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
      {ad_win_write, ad_exec_clear, ad_exec_reseed, ad_exec_swap, ad_exec_yshift}
  ));

  a_no_change_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      ad_in_flight |-> !(ad_win_write || ad_exec_clear || ad_exec_reseed || ad_exec_swap || ad_exec_yshift));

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

endmodule

bind zm_adapt zm_adapt_sva u_adapt_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg_ctrl      (cfg_ctrl),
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
    .ad_exec_yshift(ad_exec_yshift)
);
