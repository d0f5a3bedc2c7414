// Equalizer checker

module zm_mimo_sva #(
    parameter int P = 8,
    parameter int NTAPS = 15
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tr_valid,
    input logic [       7:0] tr_sb,
    input logic              ad_taps_load,
    input logic              ad_taps_mark,
    input logic              mi_valid,
    input logic [36+4*P-1:0] mi_tag,
    input logic              mi_reg_valid,
    input logic              mi_al_valid_s6,
    input logic              mi_mark_s6,
    input logic              mi_taps_mark_pend_q
);

  localparam int LATENCY = 18;
  localparam int REG_LEAD = 12;
  localparam int TAG_TOK = 0;
  localparam int TAG_SLIP = 1;
  localparam int TAG_MARK = 2;
  localparam int TAG_MOVED = 6;
  localparam int LOOKAHEAD = (4 * P - 4 + (NTAPS - 1) / 2) / (2 * P);

  // count the look-ahead beats after reset, which leave no output beat
  logic [7:0] fill_q;
  logic primed;
  assign primed = fill_q == 8'(LOOKAHEAD);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (tr_valid && !primed) begin
      fill_q <= fill_q + 8'd1;
    end
  end

  // delay the input valid by the unit latency
  logic [  LATENCY:0] live_q;
  logic [LATENCY-1:0] valid_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q  <= '0;
      valid_q <= '0;
    end else begin
      live_q  <= {live_q[LATENCY-1:0], 1'b1};
      valid_q <= {valid_q[LATENCY-2:0], tr_valid && primed};
    end
  end

  // count tokens inside the unit
  logic [2:0] tokens_q;
  logic token_in;
  logic token_out;
  assign token_in  = tr_valid && tr_sb[TAG_TOK];
  assign token_out = mi_valid && mi_tag[TAG_TOK];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens_q <= '0;
    end else begin
      tokens_q <= tokens_q + 3'(token_in) - 3'(token_out);
    end
  end

  // one output beat per input beat after the look-ahead, fixed latency
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) live_q[LATENCY] |-> mi_valid == valid_q[LATENCY-1]);

  // regressors lead their output beat
  a_reg_lead :
  assert property (@(posedge clk) disable iff (!rst_n) mi_reg_valid |-> ##REG_LEAD mi_valid);

  // tag bits only on valid beats
  a_tag_on_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mi_valid |-> !(mi_tag[TAG_TOK] || mi_tag[TAG_SLIP] || mi_tag[TAG_MARK] || mi_tag[TAG_MOVED]));

  // frame fields are left to sync
  a_frame_fields_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      mi_tag[5:3] == '0 && mi_tag[36+4*P-1:7] == '0);

  a_moved_with_token :
  assert property (@(posedge clk) disable iff (!rst_n) mi_tag[TAG_MOVED] |-> mi_tag[TAG_TOK]);

  // a token leaves only after it entered, and at most two are inside
  a_token_not_invented :
  assert property (@(posedge clk) disable iff (!rst_n) token_out |-> tokens_q != 0);

  a_token_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tokens_q <= 2);

  // a marked tap set marks the first beat that uses it
  a_tap_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mi_taps_mark_pend_q && mi_al_valid_s6) |-> mi_mark_s6);

  a_tap_mark_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ad_taps_load && ad_taps_mark) |=> mi_taps_mark_pend_q);

endmodule

bind zm_mimo zm_mimo_sva #(
    .P(P),
    .NTAPS(NTAPS)
) u_mimo_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .tr_valid           (tr_valid),
    .tr_sb              (tr_sb),
    .ad_taps_load       (ad_taps_load),
    .ad_taps_mark       (ad_taps_mark),
    .mi_valid           (mi_valid),
    .mi_tag             (mi_tag),
    .mi_reg_valid       (mi_reg_valid),
    .mi_al_valid_s6     (mi_al_valid_s6),
    .mi_mark_s6         (mi_mark_s6),
    .mi_taps_mark_pend_q(mi_taps_mark_pend_q)
);
