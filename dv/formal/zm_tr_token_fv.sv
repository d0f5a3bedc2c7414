// Timing recovery token proof

module zm_tr_token_fv #(
    parameter P = 4
) (
    input wire clk,
    input wire rst_n,

    input wire cd_valid,
    input wire [2*P*12-1:0] cd_xi,
    input wire [2*P*12-1:0] cd_xq,
    input wire [2*P*12-1:0] cd_yi,
    input wire [2*P*12-1:0] cd_yq,
    input wire [7:0] cd_sb,
    input wire [15:0] cm_pend_tr_gain,
    input wire [31:0] cfg_tr_ctrl,
    input wire [31:0] cfg_tr_path,
    input wire [3:0] seq_state,
    input wire seq_clear
);

  localparam LAT = 12;

  wire tr_valid;
  wire [2*P*12-1:0] tr_xi;
  wire [2*P*12-1:0] tr_xq;
  wire [2*P*12-1:0] tr_yi;
  wire [2*P*12-1:0] tr_yq;
  wire [7:0] tr_sb;
  wire [15:0] synth_freq;
  wire synth_valid;
  wire tr_lock;
  wire [15:0] tr_slip_count;
  wire [31:0] tr_status;

  zm_tr #(
      .P(P)
  ) u_tr (
      .clk            (clk),
      .rst_n          (rst_n),
      .cd_valid       (cd_valid),
      .cd_xi          (cd_xi),
      .cd_xq          (cd_xq),
      .cd_yi          (cd_yi),
      .cd_yq          (cd_yq),
      .cd_sb          (cd_sb),
      .cm_pend_tr_gain(cm_pend_tr_gain),
      .cfg_tr_ctrl    (cfg_tr_ctrl),
      .cfg_tr_path    (cfg_tr_path),
      .seq_state      (seq_state),
      .seq_clear      (seq_clear),
      .tr_valid       (tr_valid),
      .tr_xi          (tr_xi),
      .tr_xq          (tr_xq),
      .tr_yi          (tr_yi),
      .tr_yq          (tr_yq),
      .tr_sb          (tr_sb),
      .synth_freq     (synth_freq),
      .synth_valid    (synth_valid),
      .tr_lock        (tr_lock),
      .tr_slip_count  (tr_slip_count),
      .tr_status      (tr_status)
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
      .rf_in_valid (cd_valid),
      .rf_in_tok   (cd_sb[0]),
      .rf_in_lane  (cd_sb[7:2]),
      .rf_out_valid(fv_valid),
      .rf_out_tok  (fv_tok),
      .rf_out_lane (fv_lane)
  );

  // same beat, same token, same lane
  always @(*) begin
    if (rst_n) begin
      assert (tr_valid == fv_valid);
      if (tr_valid) begin
        assert (tr_sb[0] == fv_tok);
      end
      if (tr_valid && tr_sb[0]) begin
        assert (tr_sb[7:2] == fv_lane);
      end
    end
  end
`endif

endmodule
