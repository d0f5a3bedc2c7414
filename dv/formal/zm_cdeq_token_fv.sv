// Overlap-save token proof

module zm_cdeq_token_fv #(
    parameter P = 4
) (
    input wire clk,
    input wire rst_n,

    input wire ig_valid,
    input wire [2*P*12-1:0] ig_xi,
    input wire [2*P*12-1:0] ig_xq,
    input wire [2*P*12-1:0] ig_yi,
    input wire [2*P*12-1:0] ig_yq,
    input wire [7:0] ig_sb,
    input wire cm_pend_cd_bank,
    input wire cm_bank_lock,
    input wire cd_win_req,
    input wire cd_win_we,
    input wire [11:0] cd_win_addr,
    input wire [31:0] cd_win_wdata
);

  localparam LAT = 8 * $clog2(4 * P) + 5;

  wire cd_win_ack;
  wire [31:0] cd_win_rdata;
  wire cd_win_err;
  wire cd_valid;
  wire [2*P*12-1:0] cd_xi;
  wire [2*P*12-1:0] cd_xq;
  wire [2*P*12-1:0] cd_yi;
  wire [2*P*12-1:0] cd_yq;
  wire [7:0] cd_sb;

  zm_cdeq #(
      .P(P)
  ) u_cdeq (
      .clk            (clk),
      .rst_n          (rst_n),
      .ig_valid       (ig_valid),
      .ig_xi          (ig_xi),
      .ig_xq          (ig_xq),
      .ig_yi          (ig_yi),
      .ig_yq          (ig_yq),
      .ig_sb          (ig_sb),
      .cm_pend_cd_bank(cm_pend_cd_bank),
      .cm_bank_lock   (cm_bank_lock),
      .cd_win_req     (cd_win_req),
      .cd_win_we      (cd_win_we),
      .cd_win_addr    (cd_win_addr),
      .cd_win_wdata   (cd_win_wdata),
      .cd_win_ack     (cd_win_ack),
      .cd_win_rdata   (cd_win_rdata),
      .cd_win_err     (cd_win_err),
      .cd_valid       (cd_valid),
      .cd_xi          (cd_xi),
      .cd_xq          (cd_xq),
      .cd_yi          (cd_yi),
      .cd_yq          (cd_yq),
      .cd_sb          (cd_sb)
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
  wire       fv_valid;
  wire       fv_tok;
  wire [5:0] fv_lane;

  zm_token_ref #(
      .LAT   (LAT),
      .HELD  (0),
      .LANE_W(6)
  ) u_ref (
      .clk         (clk),
      .rst_n       (rst_n),
      .rf_in_valid (ig_valid),
      .rf_in_tok   (ig_sb[0]),
      .rf_in_lane  (ig_sb[7:2]),
      .rf_out_valid(fv_valid),
      .rf_out_tok  (fv_tok),
      .rf_out_lane (fv_lane)
  );

  // same beat, same token, same lane
  always @(*) begin
    if (rst_n) begin
      assert (cd_valid == fv_valid);
      if (cd_valid) begin
        assert (cd_sb[0] == fv_tok);
      end
      if (cd_valid && cd_sb[0]) begin
        assert (cd_sb[7:2] == fv_lane);
      end
    end
  end
`endif

endmodule
