// Control unit checker

module zm_ctl_chk #(
    parameter int PEND_W = 62
) (
    input logic              clk,
    input logic              rst_n,
    input logic              adc_valid,
    input logic              cm_tok,
    input logic              cm_bank_lock,
    input logic              cm_accept,
    input logic              cm_done,
    input logic [PEND_W-1:0] cm_pend
);

  // token stream at the ingress input
  a_tok_qualified :
  assert property (@(posedge clk) disable iff (!rst_n) cm_tok |-> $past(adc_valid));

  a_tok_locked :
  assert property (@(posedge clk) disable iff (!rst_n) cm_tok |-> cm_bank_lock);

  // pending bank frozen from acceptance to done
  a_pend_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) cm_bank_lock && $past(
      cm_bank_lock
  ) |-> $stable(
      cm_pend
  ));

  a_lock_from_accept :
  assert property (@(posedge clk) disable iff (!rst_n) cm_accept |=> cm_bank_lock);

  a_unlock_on_done :
  assert property (@(posedge clk) disable iff (!rst_n) cm_done |=> !cm_bank_lock);

endmodule

bind zm_ctl zm_ctl_chk #(
    .PEND_W(ZM_FMT_W + ZM_BANK_W + ZM_TAPS_W + ZM_MU_W + 2 * ZM_GAIN_W + ZM_NPH_W)
) u_ctl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .adc_valid(adc_valid),
    .cm_tok(cm_tok),
    .cm_bank_lock(cm_bank_lock),
    .cm_accept(cm_accept),
    .cm_done(cm_done),
    .cm_pend({
      cm_pend_format,
      cm_pend_cd_bank,
      cm_pend_taps,
      cm_pend_mu,
      cm_pend_tr_gain,
      cm_pend_foe_gain,
      cm_pend_nphase
    })
);
