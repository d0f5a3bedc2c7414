// Frame sync token proof

module zm_sync_token_fv #(
    parameter P = 4
) (
    input wire clk,
    input wire rst_n,

    input wire mi_valid,
    input wire [P*12-1:0] mi_xi,
    input wire [P*12-1:0] mi_xq,
    input wire [P*12-1:0] mi_yi,
    input wire [P*12-1:0] mi_yq,
    input wire [36+4*P-1:0] mi_tag,
    input wire [(P>1?$clog2(P) : 1)-1:0] mi_shift,
    input wire cp_valid,
    input wire [P*12-1:0] cp_xi,
    input wire [P*12-1:0] cp_xq,
    input wire [P*12-1:0] cp_yi,
    input wire [P*12-1:0] cp_yq,
    input wire [36+4*P-1:0] cp_tag,
    input wire [31:0] cfg_sync_ctrl,
    input wire [31:0] cfg_sync_seed_x,
    input wire [31:0] cfg_sync_seed_y,
    input wire [3:0] seq_state,
    input wire seq_clear
);

  localparam LAT = 1;
  localparam TAG_TOK = 0;
  localparam TAG_MOVED = 6;

  wire sy_valid;
  wire [P*12-1:0] sy_xi;
  wire [P*12-1:0] sy_xq;
  wire [P*12-1:0] sy_yi;
  wire [P*12-1:0] sy_yq;
  wire [36+4*P-1:0] sy_tag;
  wire [(P>1?$clog2(P) : 1)-1:0] sy_shift;
  wire sy_shift_req;
  wire sy_swap_req;
  wire [2:0] sy_yshift;
  wire sy_yshift_req;
  wire sy_corr_valid;
  wire [31:0] sy_corr_re;
  wire [31:0] sy_corr_im;
  wire [1:0] sy_quad_x;
  wire [1:0] sy_quad_y;
  wire sy_quad_valid;
  wire sy_found;
  wire sy_frame_ok;
  wire sy_frame_miss;
  wire sy_rebase;
  wire [31:0] sy_status;
  wire [31:0] sy_misses;

  zm_sync #(
      .P(P)
  ) u_sync (
      .clk            (clk),
      .rst_n          (rst_n),
      .mi_valid       (mi_valid),
      .mi_xi          (mi_xi),
      .mi_xq          (mi_xq),
      .mi_yi          (mi_yi),
      .mi_yq          (mi_yq),
      .mi_tag         (mi_tag),
      .mi_shift       (mi_shift),
      .cp_valid       (cp_valid),
      .cp_xi          (cp_xi),
      .cp_xq          (cp_xq),
      .cp_yi          (cp_yi),
      .cp_yq          (cp_yq),
      .cp_tag         (cp_tag),
      .cfg_sync_ctrl  (cfg_sync_ctrl),
      .cfg_sync_seed_x(cfg_sync_seed_x),
      .cfg_sync_seed_y(cfg_sync_seed_y),
      .seq_state      (seq_state),
      .seq_clear      (seq_clear),
      .sy_valid       (sy_valid),
      .sy_xi          (sy_xi),
      .sy_xq          (sy_xq),
      .sy_yi          (sy_yi),
      .sy_yq          (sy_yq),
      .sy_tag         (sy_tag),
      .sy_shift       (sy_shift),
      .sy_shift_req   (sy_shift_req),
      .sy_swap_req    (sy_swap_req),
      .sy_yshift      (sy_yshift),
      .sy_yshift_req  (sy_yshift_req),
      .sy_corr_valid  (sy_corr_valid),
      .sy_corr_re     (sy_corr_re),
      .sy_corr_im     (sy_corr_im),
      .sy_quad_x      (sy_quad_x),
      .sy_quad_y      (sy_quad_y),
      .sy_quad_valid  (sy_quad_valid),
      .sy_found       (sy_found),
      .sy_frame_ok    (sy_frame_ok),
      .sy_frame_miss  (sy_frame_miss),
      .sy_rebase      (sy_rebase),
      .sy_status      (sy_status),
      .sy_misses      (sy_misses)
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
      .rf_in_valid (mi_valid),
      .rf_in_tok   (mi_tag[TAG_TOK]),
      .rf_in_lane  (mi_tag[TAG_MOVED]),
      .rf_out_valid(fv_valid),
      .rf_out_tok  (fv_tok),
      .rf_out_lane (fv_moved)
  );

  // same beat, same token, same moved bit
  always @(*) begin
    if (rst_n) begin
      assert (sy_valid == fv_valid);
      if (sy_valid) begin
        assert (sy_tag[TAG_TOK] == fv_tok);
      end
      if (sy_valid && sy_tag[TAG_TOK]) begin
        assert (sy_tag[TAG_MOVED] == fv_moved);
      end
    end
  end
`endif

endmodule
