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

      zm_cdeq_coef_bin #(
          .DW   (DW),
          .CW   (CW),
          .SHIFT(COEF_SHIFT)
      ) u_bin (
          .clk         (clk),
          .cd_sel      (cd_sel_rep_q[point/GROUP]),
          .cd_bank0_re (cd_bank0_re[BIN*CW+:CW]),
          .cd_bank0_im (cd_bank0_im[BIN*CW+:CW]),
          .cd_bank1_re (cd_bank1_re[BIN*CW+:CW]),
          .cd_bank1_im (cd_bank1_im[BIN*CW+:CW]),
          .cd_x_re     (cd_x_re[point*DW+:DW]),
          .cd_x_im     (cd_x_im[point*DW+:DW]),
          .cd_y_re     (cd_y_re[point*DW+:DW]),
          .cd_y_im     (cd_y_im[point*DW+:DW]),
          .cd_x_prod_re(cd_x_prod_re[point*DW+:DW]),
          .cd_x_prod_im(cd_x_prod_im[point*DW+:DW]),
          .cd_y_prod_re(cd_y_prod_re[point*DW+:DW]),
          .cd_y_prod_im(cd_y_prod_im[point*DW+:DW])
      );
    end
  endgenerate

endmodule
