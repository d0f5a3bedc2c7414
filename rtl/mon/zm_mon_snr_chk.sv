// SNR measurement checker

module zm_mon_snr_chk (
    input logic clk,
    input logic rst_n,
    input logic mean_valid,
    input logic recip_busy_x,
    input logic recip_done_x,
    input logic recip_done_y,
    input logic root_busy_x,
    input logic root_busy_y,
    input logic span_close,
    input logic span_start
);

  // both polarizations finish together, the roots before the reciprocals
  a_recip_together :
  assert property (@(posedge clk) disable iff (!rst_n) recip_done_x == recip_done_y);

  a_root_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      recip_done_x |-> (!root_busy_x && !root_busy_y));

  // a window is never handed over while the last one is computed
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) mean_valid |-> !recip_busy_x);

  // a closing beat always opens the next window
  a_close_opens :
  assert property (@(posedge clk) disable iff (!rst_n) span_close |-> span_start);

endmodule

bind zm_mon_snr zm_mon_snr_chk u_snr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mean_valid(sn_mean_valid_q),
    .recip_busy_x(sn_rc_busy_x),
    .recip_done_x(sn_rc_done_x),
    .recip_done_y(sn_rc_done_y),
    .root_busy_x(sn_sq_busy_x),
    .root_busy_y(sn_sq_busy_y),
    .span_close(sn_close),
    .span_start(sn_start)
);
