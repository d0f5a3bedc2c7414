// Coefficient multiply of one bin

module zm_cdeq_coef_bin #(
    parameter DW    = 16,
    parameter CW    = 12,
    parameter SHIFT = 11
) (
    input  wire          clk,
    input  wire          cd_sel,
    input  wire [CW-1:0] cd_bank0_re,
    input  wire [CW-1:0] cd_bank0_im,
    input  wire [CW-1:0] cd_bank1_re,
    input  wire [CW-1:0] cd_bank1_im,
    input  wire [DW-1:0] cd_x_re,
    input  wire [DW-1:0] cd_x_im,
    input  wire [DW-1:0] cd_y_re,
    input  wire [DW-1:0] cd_y_im,
    output wire [DW-1:0] cd_x_prod_re,
    output wire [DW-1:0] cd_x_prod_im,
    output wire [DW-1:0] cd_y_prod_re,
    output wire [DW-1:0] cd_y_prod_im
);

  reg [CW-1:0] cd_coef_re_q;
  reg [CW-1:0] cd_coef_im_q;

  // pick this bin from the selected bank
  always @(posedge clk) begin
    if (cd_sel) begin
      cd_coef_re_q <= cd_bank1_re;
      cd_coef_im_q <= cd_bank1_im;
    end else begin
      cd_coef_re_q <= cd_bank0_re;
      cd_coef_im_q <= cd_bank0_im;
    end
  end

  zm_cmul #(
      .A_W  (DW),
      .B_W  (CW),
      .OUT_W(DW),
      .SHIFT(SHIFT)
  ) u_x_mul (
      .clk (clk),
      .a_re(cd_x_re),
      .a_im(cd_x_im),
      .b_re(cd_coef_re_q),
      .b_im(cd_coef_im_q),
      .p_re(cd_x_prod_re),
      .p_im(cd_x_prod_im)
  );

  zm_cmul #(
      .A_W  (DW),
      .B_W  (CW),
      .OUT_W(DW),
      .SHIFT(SHIFT)
  ) u_y_mul (
      .clk (clk),
      .a_re(cd_y_re),
      .a_im(cd_y_im),
      .b_re(cd_coef_re_q),
      .b_im(cd_coef_im_q),
      .p_re(cd_y_prod_re),
      .p_im(cd_y_prod_im)
  );

endmodule
