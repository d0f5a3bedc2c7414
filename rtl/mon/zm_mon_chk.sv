// Monitor checker

module zm_mon_chk #(
    parameter TERM_LAT = 8
) (
    input logic clk,
    input logic rst_n,
    input logic adc_valid,
    input logic [23:0] wd_clocks,
    input logic mo_watchdog,
    input logic los_dead,
    input logic doubt,
    input logic lol_slip,
    input logic lol_evm,
    input logic lol_state,
    input logic pilot,
    input logic term_valid,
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

  // a dead input is decided on the fourth dead beat, five clocks after it
  a_dead_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(los_dead) |-> $past(adc_valid, 5));

  // slip and EVM results wait while the frame is in doubt
  a_slip_not_in_doubt :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(lol_slip) |-> $past(!doubt));

  a_evm_not_in_doubt :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(lol_evm) |-> $past(!doubt));

  // an EVM term belongs to a pilot that arrived in DD or LOCKED, and every such pilot gives one
  logic lol_pilot;
  assign lol_pilot = pilot && lol_state;

  a_term_from_lol_state :
  assert property (@(posedge clk) disable iff (!rst_n) term_valid |-> $past(lol_pilot, TERM_LAT));

  a_lol_pilot_term :
  assert property (@(posedge clk) disable iff (!rst_n) lol_pilot |-> ##TERM_LAT term_valid);

endmodule

bind zm_mon zm_mon_chk #(
    .TERM_LAT(TERM_LAT)
) u_mon_chk (
    .clk(clk),
    .rst_n(rst_n),
    .adc_valid(adc_valid),
    .wd_clocks(cfg_mon_watchdog[23:0]),
    .mo_watchdog(mo_watchdog),
    .los_dead(mo_los_dead),
    .doubt(mo_doubt),
    .lol_slip(mo_lol_slip_q),
    .lol_evm(mo_lol_evm_q),
    .lol_state(mo_lol_state),
    .pilot(cp_valid && cp_tag[ZM_TAG_PLT]),
    .term_valid(mo_term_valid),
    .mo_win_req(mo_win_req),
    .mo_win_ack(mo_win_ack),
    .mo_win_err(mo_win_err),
    .mo_win_rdata(mo_win_rdata)
);
