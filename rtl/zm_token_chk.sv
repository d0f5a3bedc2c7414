// Token order checker

module zm_token_chk #(
    parameter int P = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              adc_valid,
    input logic              cm_tok,
    input logic              ig_valid,
    input logic [       7:0] ig_sb,
    input logic              cd_valid,
    input logic [       7:0] cd_sb,
    input logic              tr_valid,
    input logic [       7:0] tr_sb,
    input logic              mi_valid,
    input logic [36+4*P-1:0] mi_tag,
    input logic              sy_valid,
    input logic [36+4*P-1:0] sy_tag,
    input logic              fo_valid,
    input logic [36+4*P-1:0] fo_tag,
    input logic              cp_valid,
    input logic [36+4*P-1:0] cp_tag,
    input logic              dm_tok
);

  localparam int HOPS = 7;
  localparam int COUNT_W = 16;
  localparam int TAG_TOK = 0;
  localparam int TAG_MOVED = 6;
  localparam int SB_TOK = 0;
  localparam int DEMAP_LAT = 4;

  // gather the unit boundaries: ingress, cdeq, tr, mimo, sync, foe, cpr
  logic [HOPS-1:0] hop_in_valid;
  logic            adc_valid_q;
  logic [HOPS-1:0] hop_in_tok;
  logic [HOPS-1:0] hop_out_valid;
  logic [HOPS-1:0] hop_out_tok;

  // The token of an ADC beat comes one clock after the beat, so ingress
  // counts its input beats one clock late.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_valid_q <= 1'b0;
    end else begin
      adc_valid_q <= adc_valid;
    end
  end

  assign hop_in_valid = {fo_valid, sy_valid, mi_valid, tr_valid, cd_valid, ig_valid, adc_valid_q};
  assign hop_in_tok = {
    fo_tag[TAG_TOK],
    sy_tag[TAG_TOK],
    mi_tag[TAG_TOK],
    tr_sb[SB_TOK],
    cd_sb[SB_TOK],
    ig_sb[SB_TOK],
    cm_tok
  };
  assign hop_out_valid = {cp_valid, fo_valid, sy_valid, mi_valid, tr_valid, cd_valid, ig_valid};
  assign hop_out_tok = {
    cp_tag[TAG_TOK],
    fo_tag[TAG_TOK],
    sy_tag[TAG_TOK],
    mi_tag[TAG_TOK],
    tr_sb[SB_TOK],
    cd_sb[SB_TOK],
    ig_sb[SB_TOK]
  };

  // Every unit gives its output beats in input order and one for one, so
  // output beat n after reset is input beat n. mimo and cpr hold back
  // their first beats until the look-ahead has arrived.
  for (genvar hop = 0; hop < HOPS; hop++) begin : g_hop

    logic [COUNT_W-1:0] in_count_q;
    logic [COUNT_W-1:0] out_count_q;
    logic [COUNT_W-1:0] target_q;
    logic               pending_q;
    logic               tok_in;
    logic               tok_out;
    logic               on_target;

    assign tok_in = hop_in_valid[hop] && hop_in_tok[hop];
    assign tok_out = hop_out_valid[hop] && hop_out_tok[hop];
    assign on_target = pending_q && hop_out_valid[hop] && (out_count_q == target_q);

    // count beats and remember the token beat
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_count_q  <= '0;
        out_count_q <= '0;
        target_q    <= '0;
        pending_q   <= 1'b0;
      end else begin
        in_count_q  <= in_count_q + COUNT_W'(hop_in_valid[hop]);
        out_count_q <= out_count_q + COUNT_W'(hop_out_valid[hop]);
        if (tok_in) begin
          target_q  <= in_count_q;
          pending_q <= 1'b1;
        end else if (tok_out) begin
          pending_q <= 1'b0;
        end
      end
    end

    // one token inside a unit at a time
    a_one_token :
    assert property (@(posedge clk) disable iff (!rst_n) tok_in |-> !pending_q || tok_out);

    // the token leaves on the beat it entered with
    if (hop == 3) begin : g_moved
      // A token that mimo moves lands on the next valid beat instead, with
      // moved set, when symbol 0 is not yet in lane 0 of its own beat.
      logic late_q;
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          late_q <= 1'b0;
        end else if (on_target && !tok_out) begin
          late_q <= 1'b1;
        end else if (hop_out_valid[hop]) begin
          late_q <= 1'b0;
        end
      end

      a_token_late :
      assert property (@(posedge clk) disable iff (!rst_n)
          late_q && hop_out_valid[hop] |-> tok_out && mi_tag[TAG_MOVED]);
      a_no_stray_token :
      assert property (@(posedge clk) disable iff (!rst_n)
          tok_out |-> pending_q && (on_target || (late_q && mi_tag[TAG_MOVED])));
    end else begin : g_kept
      a_token_kept :
      assert property (@(posedge clk) disable iff (!rst_n) on_target |-> tok_out);
      a_no_stray_token :
      assert property (@(posedge clk) disable iff (!rst_n)
          tok_out |-> pending_q && out_count_q == target_q);
    end
  end

  // demap reports the token beat four clocks after it entered
  a_demap_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      cp_valid && cp_tag[TAG_TOK] |-> ##DEMAP_LAT dm_tok);
  a_demap_no_stray :
  assert property (@(posedge clk) disable iff (!rst_n) dm_tok |-> $past(
      cp_valid && cp_tag[TAG_TOK], DEMAP_LAT
  ));

endmodule

bind zm_top zm_token_chk #(
    .P(P)
) u_token_chk (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .adc_valid(adc_valid),
    .cm_tok   (cm_tok),
    .ig_valid (ig_valid),
    .ig_sb    (ig_sb),
    .cd_valid (cd_valid),
    .cd_sb    (cd_sb),
    .tr_valid (tr_valid),
    .tr_sb    (tr_sb),
    .mi_valid (mi_valid),
    .mi_tag   (mi_tag),
    .sy_valid (sy_valid),
    .sy_tag   (sy_tag),
    .fo_valid (fo_valid),
    .fo_tag   (fo_tag),
    .cp_valid (cp_valid),
    .cp_tag   (cp_tag),
    .dm_tok   (dm_tok)
);
