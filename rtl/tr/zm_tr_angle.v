// Band-edge phasor angle

module zm_tr_angle #(
    parameter P = 64
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 an_run,
    input  wire                 an_valid,
    input  wire signed [40-1:0] an_level,
    input  wire signed [40-1:0] an_err,
    output wire                 an_angle_valid,
    output wire        [  15:0] an_angle
);

  `include "zm_tr.vh"

  localparam XY_W = ZM_TR_AID_XY_W;
  localparam ITER = ZM_TR_AID_ITER;
  localparam [16*ITER-1:0] ATAN = {
    16'd1,
    16'd3,
    16'd5,
    16'd10,
    16'd20,
    16'd41,
    16'd81,
    16'd163,
    16'd326,
    16'd651,
    16'd1297,
    16'd2555,
    16'd4836,
    16'd8192
  };

  reg [ITER:0] an_valid_q;
  reg signed [XY_W-1:0] an_x_q[0:ITER];
  reg signed [XY_W-1:0] an_y_q[0:ITER];
  reg [15:0] an_z_q[0:ITER];

  wire signed [XY_W-1:0] an_x_in;
  wire signed [XY_W-1:0] an_y_in;

  // scale the block sums
  assign an_x_in = an_level[4+:XY_W];
  assign an_y_in = an_err[4+:XY_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      an_valid_q <= {(ITER + 1) {1'b0}};
    end else if (!an_run) begin
      an_valid_q <= {(ITER + 1) {1'b0}};
    end else begin
      an_valid_q <= {an_valid_q[ITER-1:0], an_valid};
    end
  end

  // turn into the right half-plane
  always @(posedge clk) begin
    if (an_x_in < 0) begin
      an_x_q[0] <= -an_x_in;
      an_y_q[0] <= -an_y_in;
      an_z_q[0] <= 16'h8000;
    end else begin
      an_x_q[0] <= an_x_in;
      an_y_q[0] <= an_y_in;
      an_z_q[0] <= 16'h0000;
    end
  end

  // rotate towards the real axis, one step per stage
  genvar step;
  generate
    for (step = 0; step < ITER; step = step + 1) begin : g_step
      always @(posedge clk) begin
        if (!an_y_q[step][XY_W-1]) begin
          an_x_q[step+1] <= an_x_q[step] + (an_y_q[step] >>> step);
          an_y_q[step+1] <= an_y_q[step] - (an_x_q[step] >>> step);
          an_z_q[step+1] <= an_z_q[step] + ATAN[16*step+:16];
        end else begin
          an_x_q[step+1] <= an_x_q[step] - (an_y_q[step] >>> step);
          an_y_q[step+1] <= an_y_q[step] + (an_x_q[step] >>> step);
          an_z_q[step+1] <= an_z_q[step] - ATAN[16*step+:16];
        end
      end
    end
  endgenerate

  assign an_angle_valid = an_valid_q[ITER];
  assign an_angle = an_z_q[ITER];

endmodule
