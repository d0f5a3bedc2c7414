// Phase recovery checker

module zm_cpr_chk #(
    parameter int P = 8,
    parameter int NPHASES = 32
) (
    input logic clk,
    input logic rst_n,
    input logic fo_valid,
    input logic fo_tok,
    input logic cp_valid,
    input logic cp_tok,
    input logic cp_pre_valid,
    input logic cp_lock,
    input logic cp_resolved,
    input logic cp_uncorrectable,
    input logic [63/P:0] hold_beats
);

  localparam int HALF_MAX = 15;
  localparam int LAT_MAX = 40;
  localparam int CAPACITY = LAT_MAX + (HALF_MAX + P) / P + 64 / P;

  int unsigned beats_in;
  int unsigned beats_out;
  int unsigned beats_pre;
  int unsigned tokens_in;
  int unsigned tokens_out;

  // count beats and tokens at both ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_in   <= 0;
      beats_out  <= 0;
      beats_pre  <= 0;
      tokens_in  <= 0;
      tokens_out <= 0;
    end else begin
      beats_in   <= beats_in + 32'(fo_valid);
      beats_out  <= beats_out + 32'(cp_valid);
      beats_pre  <= beats_pre + 32'(cp_pre_valid);
      tokens_in  <= tokens_in + 32'(fo_valid && fo_tok);
      tokens_out <= tokens_out + 32'(cp_valid && cp_tok);
    end
  end

  // no beat is invented and the unit holds a bounded number
  a_no_extra_beat :
  assert property (@(posedge clk) disable iff (!rst_n) beats_out <= beats_pre && beats_pre <= beats_in);

  a_bounded_flight :
  assert property (@(posedge clk) disable iff (!rst_n) beats_in - beats_out <= CAPACITY);

  a_token_order :
  assert property (@(posedge clk) disable iff (!rst_n) tokens_out <= tokens_in);

  // the hold fills from the input end
  a_hold_thermometer :
  assert property (@(posedge clk) disable iff (!rst_n) (hold_beats & (hold_beats + 1'b1)) == '0);

  // lock needs a resolved quadrant
  a_lock_resolved :
  assert property (@(posedge clk) disable iff (!rst_n) cp_lock |-> cp_resolved);

  // an uncorrectable error drops the lock
  a_uncorrectable_unlocks :
  assert property (@(posedge clk) disable iff (!rst_n) cp_uncorrectable |-> !cp_lock);

  a_uncorrectable_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cp_uncorrectable |=> !cp_uncorrectable);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cp_valid, cp_lock, cp_pre_valid}
  ));

endmodule

bind zm_cpr zm_cpr_chk #(
    .P(P),
    .NPHASES(NPHASES)
) u_cpr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fo_valid(fo_valid),
    .fo_tok(fo_tag[0]),
    .cp_valid(cp_valid),
    .cp_tok(cp_tag[0]),
    .cp_pre_valid(cp_pre_valid),
    .cp_lock(cp_lock),
    .cp_resolved(cp_resolved_q),
    .cp_uncorrectable(cp_uncorrectable),
    .hold_beats(u_hold.ho_slot_beat_q)
);
