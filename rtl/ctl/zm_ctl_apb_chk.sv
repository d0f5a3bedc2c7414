// APB and window checker

module zm_ctl_apb_chk #(
    parameter int          WIN_AW       = 12,
    parameter logic [15:0] CAP_CMD_ADDR = 16'h0
) (
    input logic              clk,
    input logic              rst_n,
    input logic [      15:0] paddr,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [      31:0] pwdata,
    input logic [       3:0] pstrb,
    input logic              pready,
    input logic              pslverr,
    input logic [       2:0] ap_cap_cmd,
    input logic              cd_win_req,
    input logic              cd_win_we,
    input logic [WIN_AW-1:0] cd_win_addr,
    input logic [      31:0] cd_win_wdata,
    input logic              cd_win_ack,
    input logic              ad_win_req,
    input logic              ad_win_we,
    input logic [WIN_AW-1:0] ad_win_addr,
    input logic [      31:0] ad_win_wdata,
    input logic              ad_win_ack,
    input logic              mo_win_req,
    input logic              mo_win_we,
    input logic [WIN_AW-1:0] mo_win_addr,
    input logic [      31:0] mo_win_wdata,
    input logic              mo_win_ack
);

  // no transfer accepted in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !pready);

  // answer only an access phase
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  // requester holds a waiting access
  a_master_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  a_master_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && !penable |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ));

  // a capture command only from a strobed write of its register
  a_cap_cmd_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) ap_cap_cmd != '0 |-> $past(
      psel && pwrite && pstrb[0] && (paddr[15:2] == CAP_CMD_ADDR[15:2])
  ));

  // one window at a time, and never with pready
  a_one_window :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {cd_win_req, ad_win_req, mo_win_req}
  ));

  a_no_ready_while_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cd_win_req || ad_win_req || mo_win_req) |-> !pready);

  // window handshakes
  a_cd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cd_win_req && !cd_win_ack |=> cd_win_req && $stable(
      cd_win_we
  ) && $stable(
      cd_win_addr
  ) && $stable(
      cd_win_wdata
  ));
  a_cd_ack_late :
  assert property (@(posedge clk) disable iff (!rst_n) cd_win_ack |-> cd_win_req && $past(
      cd_win_req
  ));
  a_cd_drop :
  assert property (@(posedge clk) disable iff (!rst_n) cd_win_ack |=> !cd_win_req);

  a_ad_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ad_win_req && !ad_win_ack |=> ad_win_req && $stable(
      ad_win_we
  ) && $stable(
      ad_win_addr
  ) && $stable(
      ad_win_wdata
  ));
  a_ad_ack_late :
  assert property (@(posedge clk) disable iff (!rst_n) ad_win_ack |-> ad_win_req && $past(
      ad_win_req
  ));
  a_ad_drop :
  assert property (@(posedge clk) disable iff (!rst_n) ad_win_ack |=> !ad_win_req);

  a_mo_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mo_win_req && !mo_win_ack |=> mo_win_req && $stable(
      mo_win_we
  ) && $stable(
      mo_win_addr
  ) && $stable(
      mo_win_wdata
  ));
  a_mo_ack_late :
  assert property (@(posedge clk) disable iff (!rst_n) mo_win_ack |-> mo_win_req && $past(
      mo_win_req
  ));
  a_mo_drop :
  assert property (@(posedge clk) disable iff (!rst_n) mo_win_ack |=> !mo_win_req);

  // cover the slow paths
  c_window_wait :
  cover property (@(posedge clk) disable iff (!rst_n) cd_win_req && !cd_win_ack ##1 cd_win_ack);
  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr);

endmodule

bind zm_ctl_apb zm_ctl_apb_chk #(
    .WIN_AW(WIN_AW),
    .CAP_CMD_ADDR(ZM_REG_MON_CAP_CMD)
) u_apb_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .paddr       (paddr),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .pwdata      (pwdata),
    .pstrb       (pstrb),
    .pready      (pready),
    .pslverr     (pslverr),
    .ap_cap_cmd  (ap_cap_cmd),
    .cd_win_req  (cd_win_req),
    .cd_win_we   (cd_win_we),
    .cd_win_addr (cd_win_addr),
    .cd_win_wdata(cd_win_wdata),
    .cd_win_ack  (cd_win_ack),
    .ad_win_req  (ad_win_req),
    .ad_win_we   (ad_win_we),
    .ad_win_addr (ad_win_addr),
    .ad_win_wdata(ad_win_wdata),
    .ad_win_ack  (ad_win_ack),
    .mo_win_req  (mo_win_req),
    .mo_win_we   (mo_win_we),
    .mo_win_addr (mo_win_addr),
    .mo_win_wdata(mo_win_wdata),
    .mo_win_ack  (mo_win_ack)
);
