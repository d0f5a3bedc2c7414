// Frequency estimator token proof

module zm_foe_token_fv #(
    parameter P = 4
) (
    input wire clk,
    input wire rst_n,

    input wire sy_valid,
    input wire [P*12-1:0] sy_xi,
    input wire [P*12-1:0] sy_xq,
    input wire [P*12-1:0] sy_yi,
    input wire [P*12-1:0] sy_yq,
    input wire [36+4*P-1:0] sy_tag,
    input wire sy_corr_valid,
    input wire [31:0] sy_corr_re,
    input wire [31:0] sy_corr_im,
    input wire [15:0] cm_pend_foe_gain,
    input wire [31:0] cfg_foe_ctrl,
    input wire [3:0] seq_state,
    input wire seq_clear
);

  localparam LAT = 7;
  localparam TAG_TOK = 0;
  localparam TAG_MOVED = 6;

  wire fo_valid;
  wire [P*12-1:0] fo_xi;
  wire [P*12-1:0] fo_xq;
  wire [P*12-1:0] fo_yi;
  wire [P*12-1:0] fo_yq;
  wire [36+4*P-1:0] fo_tag;
  wire fo_coarse_done;
  wire fo_lock;
  wire [31:0] fo_freq;
  wire [P*10-1:0] fo_phase;

  zm_foe #(
      .P(P)
  ) u_foe (
      .clk             (clk),
      .rst_n           (rst_n),
      .sy_valid        (sy_valid),
      .sy_xi           (sy_xi),
      .sy_xq           (sy_xq),
      .sy_yi           (sy_yi),
      .sy_yq           (sy_yq),
      .sy_tag          (sy_tag),
      .sy_corr_valid   (sy_corr_valid),
      .sy_corr_re      (sy_corr_re),
      .sy_corr_im      (sy_corr_im),
      .cm_pend_foe_gain(cm_pend_foe_gain),
      .cfg_foe_ctrl    (cfg_foe_ctrl),
      .seq_state       (seq_state),
      .seq_clear       (seq_clear),
      .fo_valid        (fo_valid),
      .fo_xi           (fo_xi),
      .fo_xq           (fo_xq),
      .fo_yi           (fo_yi),
      .fo_yq           (fo_yq),
      .fo_tag          (fo_tag),
      .fo_coarse_done  (fo_coarse_done),
      .fo_lock         (fo_lock),
      .fo_freq         (fo_freq),
      .fo_phase        (fo_phase)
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

  // expected output beat
  wire fv_valid;
  wire fv_tok;
  wire fv_moved;

  zm_token_ref #(
      .LAT   (LAT),
      .HELD  (0),
      .LANE_W(1)
  ) u_ref (
      .clk         (clk),
      .rst_n       (rst_n),
      .rf_in_valid (sy_valid),
      .rf_in_tok   (sy_tag[TAG_TOK]),
      .rf_in_lane  (sy_tag[TAG_MOVED]),
      .rf_out_valid(fv_valid),
      .rf_out_tok  (fv_tok),
      .rf_out_lane (fv_moved)
  );

  // same beat, same token, same moved bit
  always @(*) begin
    if (rst_n) begin
      assert (fo_valid == fv_valid);
      if (fo_valid) begin
        assert (fo_tag[TAG_TOK] == fv_tok);
      end
      if (fo_valid && fo_tag[TAG_TOK]) begin
        assert (fo_tag[TAG_MOVED] == fv_moved);
      end
    end
  end
`endif

endmodule
