// Monitor checker

module zm_mon_chk (
    input logic clk,
    input logic rst_n,
    input logic adc_valid,
    input logic [23:0] wd_clocks,
    input logic mo_watchdog,
    input logic mo_win_req,
    input logic mo_win_ack,
    input logic mo_win_err,
    input logic [31:0] mo_win_rdata
);

  // window answers: one clock, three clocks after the request rises
  a_ack_answers :
  assert property (@(posedge clk) disable iff (!rst_n) mo_win_ack |-> mo_win_req);

  a_ack_not_on_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(mo_win_req) |-> !mo_win_ack);

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) mo_win_ack |=> !mo_win_ack);

  a_ack_latency :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(mo_win_req) |-> ##3 mo_win_ack);

  a_err_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) mo_win_err |-> mo_win_ack);

  a_err_no_data :
  assert property (@(posedge clk) disable iff (!rst_n) mo_win_err |-> (mo_win_rdata == '0));

  // a beat ends the watchdog and a zero limit disables it
  a_watchdog_beat :
  assert property (@(posedge clk) disable iff (!rst_n) adc_valid |=> !mo_watchdog);

  a_watchdog_off :
  assert property (@(posedge clk) disable iff (!rst_n) (wd_clocks == '0) |=> !mo_watchdog);

endmodule

bind zm_mon zm_mon_chk u_mon_chk (
    .clk(clk),
    .rst_n(rst_n),
    .adc_valid(adc_valid),
    .wd_clocks(cfg_mon_watchdog[23:0]),
    .mo_watchdog(mo_watchdog),
    .mo_win_req(mo_win_req),
    .mo_win_ack(mo_win_ack),
    .mo_win_err(mo_win_err),
    .mo_win_rdata(mo_win_rdata)
);
