// Coefficient select and multiply

module zm_cdeq_coef #(
    parameter N  = 32,
    parameter L  = 5,
    parameter DW = 16,
    parameter CW = 12
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            cd_bank_sel,
    input  wire [N*CW-1:0] cd_bank0_re,
    input  wire [N*CW-1:0] cd_bank0_im,
    input  wire [N*CW-1:0] cd_bank1_re,
    input  wire [N*CW-1:0] cd_bank1_im,
    input  wire [N*DW-1:0] cd_x_re,
    input  wire [N*DW-1:0] cd_x_im,
    input  wire [N*DW-1:0] cd_y_re,
    input  wire [N*DW-1:0] cd_y_im,
    output wire            cd_mul_sel,
    output wire [N*DW-1:0] cd_x_prod_re,
    output wire [N*DW-1:0] cd_x_prod_im,
    output wire [N*DW-1:0] cd_y_prod_re,
    output wire [N*DW-1:0] cd_y_prod_im
);

  localparam COEF_SHIFT = 11;
  localparam GROUP = 16;
  localparam GROUPS = (N + GROUP - 1) / GROUP;

  // bit reversal of a transform index
  function integer bit_reverse;
    input integer value;
    input integer bits;
    integer position;
    begin
      bit_reverse = 0;
      for (position = 0; position < bits; position = position + 1) begin
        if ((value >> position) % 2 == 1) begin
          bit_reverse = bit_reverse + (1 << (bits - 1 - position));
        end
      end
    end
  endfunction

  // Keep one copy of the select per group of bins to bound its fanout.
  // Every copy loads the same value, so all bins of a beat use one bank.
  reg [GROUPS-1:0] cd_sel_rep_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cd_sel_rep_q <= {GROUPS{1'b0}};
    end else begin
      cd_sel_rep_q <= {GROUPS{cd_bank_sel}};
    end
  end

  assign cd_mul_sel = cd_sel_rep_q[0];

  genvar point;
  generate
    for (point = 0; point < N; point = point + 1) begin : g_point
      localparam BIN = bit_reverse(point, L);
      reg [CW-1:0] cd_coef_re_q;
      reg [CW-1:0] cd_coef_im_q;

      // pick this bin from the selected bank
      always @(posedge clk) begin
        if (cd_sel_rep_q[point/GROUP]) begin
          cd_coef_re_q <= cd_bank1_re[BIN*CW+:CW];
          cd_coef_im_q <= cd_bank1_im[BIN*CW+:CW];
        end else begin
          cd_coef_re_q <= cd_bank0_re[BIN*CW+:CW];
          cd_coef_im_q <= cd_bank0_im[BIN*CW+:CW];
        end
      end

      zm_cmul #(
          .A_W  (DW),
          .B_W  (CW),
          .OUT_W(DW),
          .SHIFT(COEF_SHIFT)
      ) u_x_mul (
          .clk (clk),
          .a_re(cd_x_re[point*DW+:DW]),
          .a_im(cd_x_im[point*DW+:DW]),
          .b_re(cd_coef_re_q),
          .b_im(cd_coef_im_q),
          .p_re(cd_x_prod_re[point*DW+:DW]),
          .p_im(cd_x_prod_im[point*DW+:DW])
      );

      zm_cmul #(
          .A_W  (DW),
          .B_W  (CW),
          .OUT_W(DW),
          .SHIFT(COEF_SHIFT)
      ) u_y_mul (
          .clk (clk),
          .a_re(cd_y_re[point*DW+:DW]),
          .a_im(cd_y_im[point*DW+:DW]),
          .b_re(cd_coef_re_q),
          .b_im(cd_coef_im_q),
          .p_re(cd_y_prod_re[point*DW+:DW]),
          .p_im(cd_y_prod_im[point*DW+:DW])
      );
    end
  endgenerate

endmodule
