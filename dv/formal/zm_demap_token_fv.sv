// Demapper token proof

module zm_demap_token_fv #(
    parameter P = 4
) (
    input wire clk,
    input wire rst_n,

    input wire cp_valid,
    input wire [P*12-1:0] cp_xi,
    input wire [P*12-1:0] cp_xq,
    input wire [P*12-1:0] cp_yi,
    input wire [P*12-1:0] cp_yq,
    input wire [36+4*P-1:0] cp_tag,
    input wire cm_pend_format,
    input wire [31:0] cfg_demap_ctrl,
    input wire [3:0] seq_state
);

  localparam LAT = 4;
  localparam TAG_TOK = 0;

  wire llr_valid;
  wire llr_sof;
  wire llr_format;
  wire [2*P*4*6-1:0] llr_data;
  wire dm_tok;
  wire [31:0] dm_sigma_x;
  wire [31:0] dm_sigma_y;

  zm_demap #(
      .P(P)
  ) u_demap (
      .clk           (clk),
      .rst_n         (rst_n),
      .cp_valid      (cp_valid),
      .cp_xi         (cp_xi),
      .cp_xq         (cp_xq),
      .cp_yi         (cp_yi),
      .cp_yq         (cp_yq),
      .cp_tag        (cp_tag),
      .cm_pend_format(cm_pend_format),
      .cfg_demap_ctrl(cfg_demap_ctrl),
      .seq_state     (seq_state),
      .llr_valid     (llr_valid),
      .llr_sof       (llr_sof),
      .llr_format    (llr_format),
      .llr_data      (llr_data),
      .dm_tok        (dm_tok),
      .dm_sigma_x    (dm_sigma_x),
      .dm_sigma_y    (dm_sigma_y)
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

  // expected token beat
  wire fv_valid;
  wire fv_tok;
  wire fv_unused;

  zm_token_ref #(
      .LAT   (LAT),
      .HELD  (0),
      .LANE_W(1)
  ) u_ref (
      .clk         (clk),
      .rst_n       (rst_n),
      .rf_in_valid (cp_valid),
      .rf_in_tok   (cp_tag[TAG_TOK]),
      .rf_in_lane  (1'b0),
      .rf_out_valid(fv_valid),
      .rf_out_tok  (fv_tok),
      .rf_out_lane (fv_unused)
  );

  // report the token beat and no other
  always @(*) begin
    if (rst_n) begin
      assert (dm_tok == fv_tok);
    end
  end
`endif

endmodule
