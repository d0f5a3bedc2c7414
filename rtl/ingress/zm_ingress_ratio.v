// Normalized ratio on the shared reciprocal

module zm_ingress_ratio #(
    parameter NUM_W = 28,
    parameter DEN_W = 27
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    rt_start,
    input  wire signed [NUM_W-1:0] rt_num,
    input  wire        [DEN_W-1:0] rt_den,
    output wire                    rt_busy,
    output reg                     rt_done,
    output reg signed  [     17:0] rt_quot
);

  localparam NORM_BIT = 15;
  localparam SHIFT_W = 5;
  localparam WIDE_W = NUM_W + NORM_BIT + 1;
  localparam RECIP_W = 16;
  localparam RECIP_FRAC = 31;
  localparam signed [WIDE_W-1:0] NUM_MAX = (1 <<< 17) - 1;
  localparam signed [WIDE_W-1:0] NUM_MIN = -(1 <<< 17);

  reg                       rt_run_s1;
  reg signed  [  NUM_W-1:0] rt_num_s1;
  reg         [  DEN_W-1:0] rt_den_s1;
  reg                       rt_run_s2;
  reg signed  [  NUM_W-1:0] rt_num_s2;
  reg         [  DEN_W-1:0] rt_den_s2;
  reg         [SHIFT_W-1:0] rt_lead_s2;
  reg                       rt_run_s3;
  reg signed  [ WIDE_W-1:0] rt_num_s3;
  reg         [RECIP_W-1:0] rt_den_s3;
  reg signed  [       15:0] rt_num16_q;

  wire                      rc_done;
  wire        [RECIP_W-1:0] rc_dout;

  reg         [SHIFT_W-1:0] rt_lead;
  reg         [  DEN_W-1:0] rt_den_norm;
  reg signed  [ WIDE_W-1:0] rt_num_norm;
  wire signed [ WIDE_W-1:0] rt_num_wide;
  wire signed [ WIDE_W-1:0] rt_num_clamp;
  wire signed [       32:0] rt_product;
  integer                   bit_index;

  // find the leading one
  always @(*) begin
    rt_lead = {SHIFT_W{1'b0}};
    for (bit_index = 0; bit_index < DEN_W; bit_index = bit_index + 1) begin
      if (rt_den_s1[bit_index]) begin
        rt_lead = bit_index[SHIFT_W-1:0];
      end
    end
  end

  // shift both operands so that the leading one lands on bit 15
  assign rt_num_wide = {{(WIDE_W - NUM_W) {rt_num_s2[NUM_W-1]}}, rt_num_s2};

  always @(*) begin
    if (rt_lead_s2 >= NORM_BIT) begin
      rt_den_norm = rt_den_s2 >> (rt_lead_s2 - NORM_BIT);
      rt_num_norm = rt_num_wide >>> (rt_lead_s2 - NORM_BIT);
    end else begin
      rt_den_norm = rt_den_s2 << (NORM_BIT - rt_lead_s2);
      rt_num_norm = rt_num_wide <<< (NORM_BIT - rt_lead_s2);
    end
  end

  // clamp the numerator to 18 bits and keep the top 16
  assign rt_num_clamp = (rt_num_s3 > NUM_MAX) ? NUM_MAX : (rt_num_s3 < NUM_MIN) ? NUM_MIN : rt_num_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_run_s1 <= 1'b0;
      rt_num_s1 <= {NUM_W{1'b0}};
      rt_den_s1 <= {DEN_W{1'b0}};
      rt_run_s2 <= 1'b0;
      rt_num_s2 <= {NUM_W{1'b0}};
      rt_den_s2 <= {DEN_W{1'b0}};
      rt_lead_s2 <= {SHIFT_W{1'b0}};
      rt_run_s3 <= 1'b0;
      rt_num_s3 <= {WIDE_W{1'b0}};
      rt_den_s3 <= {RECIP_W{1'b0}};
      rt_num16_q <= 16'sd0;
      rt_done <= 1'b0;
      rt_quot <= 18'sd0;
    end else begin
      rt_run_s1 <= rt_start;
      if (rt_start) begin
        rt_num_s1 <= rt_num;
        rt_den_s1 <= rt_den;
      end

      rt_run_s2 <= rt_run_s1;
      if (rt_run_s1) begin
        rt_num_s2  <= rt_num_s1;
        rt_den_s2  <= rt_den_s1;
        rt_lead_s2 <= rt_lead;
      end

      rt_run_s3 <= rt_run_s2;
      if (rt_run_s2) begin
        rt_num_s3 <= rt_num_norm;
        rt_den_s3 <= rt_den_norm[RECIP_W-1:0];
      end

      if (rt_run_s3) begin
        rt_num16_q <= rt_num_clamp[17:2];
      end

      // scale the reciprocal by the numerator
      rt_done <= rc_done;
      if (rc_done) begin
        rt_quot <= rt_product[32:15];
      end
    end
  end

  assign rt_product = rt_num16_q * $signed({1'b0, rc_dout});

  zm_recip #(
      .IN_W (RECIP_W),
      .OUT_W(RECIP_W),
      .FRAC (RECIP_FRAC)
  ) u_recip (
      .clk     (clk),
      .rst_n   (rst_n),
      .rc_start(rt_run_s3),
      .rc_din  (rt_den_s3),
      .rc_busy (rt_busy),
      .rc_done (rc_done),
      .rc_dout (rc_dout)
  );

endmodule
