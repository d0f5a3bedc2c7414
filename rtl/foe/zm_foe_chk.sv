// Frequency offset checker

module zm_foe_chk #(
    parameter int P = 64,
    parameter int TAG_W = 36 + 4 * 64,
    parameter int OUT_LAT = 7
) (
    input logic clk,
    input logic rst_n,
    input logic seq_clear,
    input logic sy_valid,
    input logic [TAG_W-1:0] sy_tag,
    input logic sy_corr_valid,
    input logic fo_valid,
    input logic [TAG_W-1:0] fo_tag,
    input logic fo_coarse_done,
    input logic fo_lock,
    input logic [31:0] fo_freq,
    input logic fo_update_done,
    input logic fo_trn_done,
    input logic [4:0] fo_update_slot,
    input logic [4:0] fo_trn_slot,
    input logic [31:0] fo_slot_valid,
    input logic [4:0] fo_due
);

  logic [OUT_LAT-1:0] live_q;

  // count clocks since reset release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= '0;
    else live_q <= {live_q[OUT_LAT-2:0], 1'b1};
  end

  // fixed latency, tags unchanged
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) live_q[OUT_LAT-1] |-> fo_valid == $past(
      sy_valid, OUT_LAT
  ));
  a_tag_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_q[OUT_LAT-1] && fo_valid |-> fo_tag == $past(
      sy_tag, OUT_LAT
  ));

  // the frequency word is 24 bits sign extended
  a_freq_extended :
  assert property (@(posedge clk) disable iff (!rst_n)
      fo_freq[31:23] == '0 || fo_freq[31:23] == '1);

  // lock needs a coarse estimate
  a_lock_after_coarse :
  assert property (@(posedge clk) disable iff (!rst_n) fo_lock |-> fo_coarse_done);

  // no update lands on a slot that is still pending
  a_pilot_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      fo_update_done |-> !fo_slot_valid[fo_update_slot]);
  a_trn_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) fo_trn_done |-> !fo_slot_valid[fo_trn_slot]);
  a_updates_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      fo_update_done && fo_trn_done |-> fo_update_slot != fo_trn_slot);

  // no update is written for the beat that is due now
  a_not_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      sy_valid && fo_update_done |-> fo_update_slot != fo_due);

  // the coarse strobe sets the done flag
  a_coarse_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      sy_corr_valid && !seq_clear ##1 !seq_clear [*8] |=> fo_coarse_done);

endmodule

bind zm_foe zm_foe_chk #(
    .P(P),
    .TAG_W(ZM_TAG_W),
    .OUT_LAT(OUT_LAT)
) u_zm_foe_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_clear(seq_clear),
    .sy_valid(sy_valid),
    .sy_tag(sy_tag),
    .sy_corr_valid(sy_corr_valid),
    .fo_valid(fo_valid),
    .fo_tag(fo_tag),
    .fo_coarse_done(fo_coarse_done),
    .fo_lock(fo_lock),
    .fo_freq(fo_freq),
    .fo_update_done(fo_update_done),
    .fo_trn_done(fo_trn_done),
    .fo_update_slot(fo_update_slot),
    .fo_trn_slot(fo_trn_slot),
    .fo_slot_valid(fo_slot_valid),
    .fo_due(fo_due)
);
