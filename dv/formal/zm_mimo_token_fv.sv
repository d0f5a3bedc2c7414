// Equalizer token proof

module zm_mimo_token_fv #(
    parameter P = 4,
    parameter NTAPS = 25
) (
    input wire clk,
    input wire rst_n,

    input wire tr_valid,
    input wire [2*P*12-1:0] tr_xi,
    input wire [2*P*12-1:0] tr_xq,
    input wire [2*P*12-1:0] tr_yi,
    input wire [2*P*12-1:0] tr_yq,
    input wire [7:0] tr_sb,
    input wire [4:0] cm_pend_taps,
    input wire [(P>1?$clog2(P) : 1)-1:0] sy_shift,
    input wire sy_shift_req,
    input wire [4*NTAPS*16-1:0] ad_taps_re,
    input wire [4*NTAPS*16-1:0] ad_taps_im,
    input wire ad_taps_load,
    input wire ad_taps_mark,
    input wire [63:0] ad_rot_re,
    input wire [63:0] ad_rot_im,
    input wire ad_rot_load,
    input wire [63:0] ad_trk_re,
    input wire [63:0] ad_trk_im,
    input wire ad_trk_load
);

  localparam ROT_LAT = 5;
  localparam OUT_LAT = 13;
  localparam CENTRE = (NTAPS - 1) / 2;
  localparam AHEAD = (4 * P - 4 + CENTRE) / (2 * P);
  localparam SHIFT_W = (P > 1) ? $clog2(P) : 1;
  localparam FILL_W = $clog2(AHEAD + 1);
  localparam TAG_TOK = 0;
  localparam TAG_MOVED = 6;

  wire mi_valid;
  wire [P*12-1:0] mi_xi;
  wire [P*12-1:0] mi_xq;
  wire [P*12-1:0] mi_yi;
  wire [P*12-1:0] mi_yq;
  wire [36+4*P-1:0] mi_tag;
  wire [(P>1?$clog2(P) : 1)-1:0] mi_shift;
  wire mi_reg_valid;
  wire [((P<16)?P : 16)*NTAPS*12-1:0] mi_reg_xi;
  wire [((P<16)?P : 16)*NTAPS*12-1:0] mi_reg_xq;
  wire [((P<16)?P : 16)*NTAPS*12-1:0] mi_reg_yi;
  wire [((P<16)?P : 16)*NTAPS*12-1:0] mi_reg_yq;

  zm_mimo #(
      .P(P),
      .NTAPS(NTAPS)
  ) u_mimo (
      .clk         (clk),
      .rst_n       (rst_n),
      .tr_valid    (tr_valid),
      .tr_xi       (tr_xi),
      .tr_xq       (tr_xq),
      .tr_yi       (tr_yi),
      .tr_yq       (tr_yq),
      .tr_sb       (tr_sb),
      .cm_pend_taps(cm_pend_taps),
      .sy_shift    (sy_shift),
      .sy_shift_req(sy_shift_req),
      .ad_taps_re  (ad_taps_re),
      .ad_taps_im  (ad_taps_im),
      .ad_taps_load(ad_taps_load),
      .ad_taps_mark(ad_taps_mark),
      .ad_rot_re   (ad_rot_re),
      .ad_rot_im   (ad_rot_im),
      .ad_rot_load (ad_rot_load),
      .ad_trk_re   (ad_trk_re),
      .ad_trk_im   (ad_trk_im),
      .ad_trk_load (ad_trk_load),
      .mi_valid    (mi_valid),
      .mi_xi       (mi_xi),
      .mi_xq       (mi_xq),
      .mi_yi       (mi_yi),
      .mi_yq       (mi_yq),
      .mi_tag      (mi_tag),
      .mi_shift    (mi_shift),
      .mi_reg_valid(mi_reg_valid),
      .mi_reg_xi   (mi_reg_xi),
      .mi_reg_xq   (mi_reg_xq),
      .mi_reg_yi   (mi_reg_yi),
      .mi_reg_yq   (mi_reg_yq)
  );

`ifdef FORMAL
  reg fv_init_q = 1'b1;

  // start in reset
  always @(posedge clk) begin
    fv_init_q <= 1'b0;
  end

  always @(*) begin
    if (fv_init_q) begin
      assume (!rst_n);
    end
  end

  // Reference beats: {lane, token} through the rotation, the look-ahead
  // history and the tail. The alignment takes the shift of the output beat
  // from the unit and returns it on mi_shift, which is checked below.
  reg     [ROT_LAT-1:0] fv_pre_valid_q;
  reg     [        6:0] fv_pre_beat_q  [0:ROT_LAT-1];
  reg     [        6:0] fv_hist_q      [  0:AHEAD-1];
  reg     [ FILL_W-1:0] fv_seen_q;
  reg                   fv_carry_q;
  reg     [OUT_LAT-1:0] fv_out_valid_q;
  reg     [OUT_LAT-1:0] fv_out_tok_q;
  reg     [OUT_LAT-1:0] fv_out_moved_q;
  reg     [SHIFT_W-1:0] fv_out_shift_q [0:OUT_LAT-1];
  wire                  fv_al_valid;
  wire    [SHIFT_W-1:0] fv_shift;
  wire    [        5:0] fv_shift_lane;
  wire                  fv_primed;
  wire                  fv_base_tok;
  wire    [        5:0] fv_base_lane;
  wire                  fv_release;
  wire                  fv_here;
  wire                  fv_early;
  wire                  fv_later;
  reg                   fv_any_tok;
  integer               stage;

  assign fv_al_valid   = fv_pre_valid_q[ROT_LAT-1];
  assign fv_shift      = u_mimo.u_align.al_shift_next;
  assign fv_shift_lane = {{(6 - SHIFT_W) {1'b0}}, fv_shift};
  assign fv_primed     = (fv_seen_q == AHEAD[FILL_W-1:0]);
  assign fv_base_tok   = fv_hist_q[AHEAD-1][0];
  assign fv_base_lane  = fv_hist_q[AHEAD-1][6:1];
  assign fv_release    = fv_al_valid && fv_primed;

  // place the token by the shift of the beat that holds lane 0
  assign fv_here       = fv_release && fv_base_tok && (fv_base_lane == fv_shift_lane);
  assign fv_early      = fv_release && fv_base_tok && (fv_base_lane < fv_shift_lane);
  assign fv_later      = fv_release && fv_base_tok && (fv_base_lane > fv_shift_lane);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_pre_valid_q <= {ROT_LAT{1'b0}};
      for (stage = 0; stage < ROT_LAT; stage = stage + 1) begin
        fv_pre_beat_q[stage] <= 7'd0;
      end
      for (stage = 0; stage < AHEAD; stage = stage + 1) begin
        fv_hist_q[stage] <= 7'd0;
      end
      fv_seen_q <= {FILL_W{1'b0}};
      fv_carry_q <= 1'b0;
      fv_out_valid_q <= {OUT_LAT{1'b0}};
      fv_out_tok_q <= {OUT_LAT{1'b0}};
      fv_out_moved_q <= {OUT_LAT{1'b0}};
      for (stage = 0; stage < OUT_LAT; stage = stage + 1) begin
        fv_out_shift_q[stage] <= {SHIFT_W{1'b0}};
      end
    end else begin
      fv_pre_valid_q   <= {fv_pre_valid_q[ROT_LAT-2:0], tr_valid};
      fv_pre_beat_q[0] <= tr_valid ? {tr_sb[7:2], tr_sb[0]} : 7'd0;
      for (stage = 1; stage < ROT_LAT; stage = stage + 1) begin
        fv_pre_beat_q[stage] <= fv_pre_beat_q[stage-1];
      end
      if (fv_al_valid) begin
        if (!fv_primed) begin
          fv_seen_q <= fv_seen_q + 1'b1;
        end
        fv_hist_q[0] <= fv_pre_beat_q[ROT_LAT-1];
        for (stage = 1; stage < AHEAD; stage = stage + 1) begin
          fv_hist_q[stage] <= fv_hist_q[stage-1];
        end
        fv_carry_q <= fv_later;
      end
      fv_out_valid_q <= {fv_out_valid_q[OUT_LAT-2:0], fv_release};
      fv_out_tok_q <= {
        fv_out_tok_q[OUT_LAT-2:0], fv_release && (fv_carry_q || fv_here || fv_early)
      };
      fv_out_moved_q <= {fv_out_moved_q[OUT_LAT-2:0], fv_release && (fv_carry_q || fv_early)};
      fv_out_shift_q[0] <= fv_shift;
      for (stage = 1; stage < OUT_LAT; stage = stage + 1) begin
        fv_out_shift_q[stage] <= fv_out_shift_q[stage-1];
      end
    end
  end

  // The chain holds one token at a time, so a token enters only once the
  // last one has left the unit.
  always @(*) begin
    fv_any_tok = fv_carry_q || (|fv_out_tok_q);
    for (stage = 0; stage < ROT_LAT; stage = stage + 1) begin
      fv_any_tok = fv_any_tok || fv_pre_beat_q[stage][0];
    end
    for (stage = 0; stage < AHEAD; stage = stage + 1) begin
      fv_any_tok = fv_any_tok || fv_hist_q[stage][0];
    end
  end

  always @(*) begin
    if (rst_n && fv_any_tok) begin
      assume (!(tr_valid && tr_sb[0]));
    end
  end

  // same beat, same token and moved bit, at the stated latency
  always @(*) begin
    if (rst_n) begin
      assert (mi_valid == fv_out_valid_q[OUT_LAT-1]);
      if (mi_valid) begin
        assert (mi_tag[TAG_TOK] == fv_out_tok_q[OUT_LAT-1]);
        assert (mi_tag[TAG_MOVED] == fv_out_moved_q[OUT_LAT-1]);
        assert (mi_shift == fv_out_shift_q[OUT_LAT-1]);
      end
    end
  end

  // helpers: the reference state matches the unit
  always @(*) begin
    if (rst_n) begin
      assert (fv_pre_valid_q == u_mimo.mi_rot_valid_q);
      for (stage = 0; stage < ROT_LAT; stage = stage + 1) begin
        assert (fv_pre_beat_q[stage] == {
          u_mimo.mi_rot_sb_q[stage][7:2], u_mimo.mi_rot_sb_q[stage][0]
        });
      end
      for (stage = 0; stage < AHEAD; stage = stage + 1) begin
        assert (fv_hist_q[stage] == {
          u_mimo.u_align.al_sb_hist_q[stage][7:2], u_mimo.u_align.al_sb_hist_q[stage][0]
        });
      end
      assert (fv_seen_q == u_mimo.u_align.al_fill_q);
      assert (fv_carry_q == u_mimo.u_align.al_tok_carry_q);
    end
  end
`endif

endmodule
