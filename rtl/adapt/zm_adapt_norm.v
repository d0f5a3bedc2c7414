// Matrix renormalization

module zm_adapt_norm (
    input wire clk,

    input  wire [2*16-1:0] nm_a,
    input  wire [2*16-1:0] nm_b,
    output reg  [2*20-1:0] nm_corr_a,
    output reg  [2*20-1:0] nm_corr_b
);

  localparam W = 16;
  localparam SQ_W = 2 * W;
  localparam N_W = SQ_W + 2;
  localparam EPS_SHIFT = 12;
  localparam CORR_SHIFT = 13;
  localparam CORR_W = 20;
  localparam PROD_W = 2 * W;
  localparam signed [N_W-1:0] EPS_ONE = {{(N_W - 17) {1'b0}}, 17'h1_0000};
  localparam [N_W-1:0] UNIT = {{(N_W - 1) {1'b0}}, 1'b1};

  reg [4*SQ_W-1:0] nm_sq_s1;
  reg [4*W-1:0] nm_view_s1;
  reg [4*W-1:0] nm_view_s2;
  reg [4*W-1:0] nm_view_s3;
  reg signed [N_W-1:0] nm_norm_s2;
  reg signed [W-1:0] nm_eps_s3;
  reg [4*PROD_W-1:0] nm_prod_s4;

  wire [4*W-1:0] nm_view = {nm_b, nm_a};
  wire signed [N_W-1:0] nm_sq_a_s1 = widen(nm_sq_s1[0*SQ_W+:SQ_W]);
  wire signed [N_W-1:0] nm_sq_b_s1 = widen(nm_sq_s1[1*SQ_W+:SQ_W]);
  wire signed [N_W-1:0] nm_sq_c_s1 = widen(nm_sq_s1[2*SQ_W+:SQ_W]);
  wire signed [N_W-1:0] nm_sq_d_s1 = widen(nm_sq_s1[3*SQ_W+:SQ_W]);
  wire signed [N_W-1:0] nm_norm_round_s2;
  wire signed [N_W-1:0] nm_eps_s2;

  // squares of the four parts
  genvar part;
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_square
      always @(posedge clk) begin
        nm_sq_s1[part*SQ_W+:SQ_W] <= $signed(nm_view[part*W+:W]) * $signed(nm_view[part*W+:W]);
      end
    end
  endgenerate

  always @(posedge clk) begin
    nm_view_s1 <= nm_view;
  end

  // norm
  always @(posedge clk) begin
    nm_norm_s2 <= (nm_sq_a_s1 + nm_sq_b_s1) + (nm_sq_c_s1 + nm_sq_d_s1);
    nm_view_s2 <= nm_view_s1;
  end

  // distance from 1.0 with 1.0 = 2^16, rne(2^28 - n) = 2^16 - rne(n)
  assign nm_norm_round_s2 = round_even(nm_norm_s2, EPS_SHIFT);
  assign nm_eps_s2 = EPS_ONE - nm_norm_round_s2;

  always @(posedge clk) begin
    nm_eps_s3  <= sat16(nm_eps_s2);
    nm_view_s3 <= nm_view_s2;
  end

  // correction products
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_product
      always @(posedge clk) begin
        nm_prod_s4[part*PROD_W+:PROD_W] <= nm_eps_s3 * $signed(nm_view_s3[part*W+:W]);
      end
    end
  endgenerate

  // one sixteenth of the first-order step
  always @(posedge clk) begin
    nm_corr_a[0+:CORR_W] <= corr(nm_prod_s4[0*PROD_W+:PROD_W]);
    nm_corr_a[CORR_W+:CORR_W] <= corr(nm_prod_s4[1*PROD_W+:PROD_W]);
    nm_corr_b[0+:CORR_W] <= corr(nm_prod_s4[2*PROD_W+:PROD_W]);
    nm_corr_b[CORR_W+:CORR_W] <= corr(nm_prod_s4[3*PROD_W+:PROD_W]);
  end

  function signed [N_W-1:0] widen;
    input signed [SQ_W-1:0] value;
    begin
      widen = {{(N_W - SQ_W) {value[SQ_W-1]}}, value};
    end
  endfunction

  function signed [N_W-1:0] round_even;
    input signed [N_W-1:0] value;
    input integer shift;
    reg up;
    begin
      up = value[shift-1] && (value[shift] || ((value & ((UNIT << (shift - 1)) - UNIT)) != 0));
      round_even = (value >>> shift) + $signed({{(N_W - 1) {1'b0}}, up});
    end
  endfunction

  function signed [W-1:0] sat16;
    input signed [N_W-1:0] value;
    begin
      if (value > 32767) begin
        sat16 = 16'sh7FFF;
      end else if (value < -32768) begin
        sat16 = 16'sh8000;
      end else begin
        sat16 = value[W-1:0];
      end
    end
  endfunction

  function signed [CORR_W-1:0] corr;
    input signed [PROD_W-1:0] value;
    reg up;
    begin
      up   = value[CORR_SHIFT-1] && (value[CORR_SHIFT] || (value[CORR_SHIFT-2:0] != 0));
      corr = {value[PROD_W-1], value[PROD_W-1:CORR_SHIFT]} + {{(CORR_W - 1) {1'b0}}, up};
    end
  endfunction

endmodule
