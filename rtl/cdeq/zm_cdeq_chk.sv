// cdeq checkers

module zm_cdeq_chk #(
    parameter int P = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              ig_valid,
    input logic [       7:0] ig_sb,
    input logic              cm_bank_lock,
    input logic              cd_win_req,
    input logic              cd_win_ack,
    input logic [      31:0] cd_win_rdata,
    input logic              cd_win_err,
    input logic              cd_valid,
    input logic [       7:0] cd_sb,
    input logic              cd_in_sel,
    input logic              cd_mul_sel,
    input logic [4*12*P-1:0] cd_bank0_re,
    input logic [4*12*P-1:0] cd_bank0_im,
    input logic [4*12*P-1:0] cd_bank1_re,
    input logic [4*12*P-1:0] cd_bank1_im
);

  localparam int N = 4 * P;
  localparam int L = $clog2(N);
  localparam int LATENCY = 8 * L + 5;
  localparam int SEL_DELAY = 4 * L - 1;

  // count clocks since reset release
  logic [LATENCY:0] live_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= '0;
    else live_q <= {live_q[LATENCY-1:0], 1'b1};
  end

  // nothing crosses a port in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !cd_valid && !cd_win_ack);

  // window handshake
  a_ack_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) cd_win_ack |-> cd_win_req);

  a_ack_not_on_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(cd_win_req) |-> !cd_win_ack);

  a_ack_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) cd_win_ack |=> !cd_win_ack);

  a_err_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) cd_win_ack && cd_win_err |-> cd_win_rdata == 32'd0);

  a_pad_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      cd_win_ack |-> cd_win_rdata[15:12] == 4'd0 && cd_win_rdata[31:28] == 4'd0);

  // banks hold while locked
  a_lock_holds_banks :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      cm_bank_lock
  ) |=> $stable(
      {cd_bank0_re, cd_bank0_im, cd_bank1_re, cd_bank1_im}
  ));

  // an active bank is never written
  a_bank0_write_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) live_q[2] && !$stable(
      {cd_bank0_re, cd_bank0_im}
  ) |-> $past(
      cd_in_sel, 2
  ) && $past(
      cd_mul_sel, 2
  ));

  a_bank1_write_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) live_q[2] && !$stable(
      {cd_bank1_re, cd_bank1_im}
  ) |-> !$past(
      cd_in_sel, 2
  ) && !$past(
      cd_mul_sel, 2
  ));

  // the multiply select trails the input select
  a_mul_sel_delay :
  assert property (@(posedge clk) disable iff (!rst_n) live_q[SEL_DELAY] |-> cd_mul_sel == $past(
      cd_in_sel, SEL_DELAY
  ));

  // fixed latency for valid and sideband
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) live_q[LATENCY] |-> cd_valid == $past(
      ig_valid, LATENCY
  ));

  a_sb_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_q[LATENCY] && cd_valid |-> cd_sb == $past(
      ig_sb, LATENCY
  ));

endmodule

bind zm_cdeq zm_cdeq_chk #(
    .P(P)
) u_cdeq_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ig_valid    (ig_valid),
    .ig_sb       (ig_sb),
    .cm_bank_lock(cm_bank_lock),
    .cd_win_req  (cd_win_req),
    .cd_win_ack  (cd_win_ack),
    .cd_win_rdata(cd_win_rdata),
    .cd_win_err  (cd_win_err),
    .cd_valid    (cd_valid),
    .cd_sb       (cd_sb),
    .cd_in_sel   (cd_in_sel),
    .cd_mul_sel  (cd_mul_sel),
    .cd_bank0_re (cd_bank0_re),
    .cd_bank0_im (cd_bank0_im),
    .cd_bank1_re (cd_bank1_re),
    .cd_bank1_im (cd_bank1_im)
);
