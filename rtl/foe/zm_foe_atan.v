// Pipelined CORDIC arctangent

module zm_foe_atan (
    clk,
    at_x,
    at_y,
    at_angle
);

  `include "zm_foe_defs.vh"

  localparam STAGES = ZM_FOE_AT_ITER / 2;
  localparam [ZM_FOE_ANG_W-1:0] HALF_TURN = 16'h8000;

  input wire clk;
  input wire [ZM_FOE_AT_IN_W-1:0] at_x;
  input wire [ZM_FOE_AT_IN_W-1:0] at_y;
  output wire [ZM_FOE_ANG_W-1:0] at_angle;

  reg signed [ZM_FOE_AT_W-1:0] at_x_q[0:STAGES];
  reg signed [ZM_FOE_AT_W-1:0] at_y_q[0:STAGES];
  reg [ZM_FOE_ANG_W-1:0] at_a_q[0:STAGES];
  wire signed [ZM_FOE_AT_W-1:0] at_x_in;
  wire signed [ZM_FOE_AT_W-1:0] at_y_in;
  reg signed [ZM_FOE_AT_W-1:0] at_x_mid[0:STAGES-1];
  reg signed [ZM_FOE_AT_W-1:0] at_y_mid[0:STAGES-1];
  reg [ZM_FOE_ANG_W-1:0] at_a_mid[0:STAGES-1];
  reg signed [ZM_FOE_AT_W-1:0] at_x_end[0:STAGES-1];
  reg signed [ZM_FOE_AT_W-1:0] at_y_end[0:STAGES-1];
  reg [ZM_FOE_ANG_W-1:0] at_a_end[0:STAGES-1];
  integer stage;

  // elementary angles in 1/65536 turn
  function [ZM_FOE_ANG_W-1:0] step_angle;
    input integer iter;
    begin
      case (iter)
        0: step_angle = 16'd8192;
        1: step_angle = 16'd4836;
        2: step_angle = 16'd2555;
        3: step_angle = 16'd1297;
        4: step_angle = 16'd651;
        5: step_angle = 16'd326;
        6: step_angle = 16'd163;
        7: step_angle = 16'd81;
        8: step_angle = 16'd41;
        9: step_angle = 16'd20;
        10: step_angle = 16'd10;
        11: step_angle = 16'd5;
        12: step_angle = 16'd3;
        default: step_angle = 16'd1;
      endcase
    end
  endfunction

  assign at_x_in = {{(ZM_FOE_AT_W - ZM_FOE_AT_IN_W) {at_x[ZM_FOE_AT_IN_W-1]}}, at_x};
  assign at_y_in = {{(ZM_FOE_AT_W - ZM_FOE_AT_IN_W) {at_y[ZM_FOE_AT_IN_W-1]}}, at_y};

  // fold the left half-plane over
  always @(posedge clk) begin
    if (at_x_in < 0) begin
      at_x_q[0] <= -at_x_in;
      at_y_q[0] <= -at_y_in;
      at_a_q[0] <= HALF_TURN;
    end else begin
      at_x_q[0] <= at_x_in;
      at_y_q[0] <= at_y_in;
      at_a_q[0] <= {ZM_FOE_ANG_W{1'b0}};
    end
  end

  // two micro-rotations per stage
  always @(*) begin
    for (stage = 0; stage < STAGES; stage = stage + 1) begin
      if (at_y_q[stage] >= 0) begin
        at_x_mid[stage] = at_x_q[stage] + (at_y_q[stage] >>> (2 * stage));
        at_y_mid[stage] = at_y_q[stage] - (at_x_q[stage] >>> (2 * stage));
        at_a_mid[stage] = at_a_q[stage] + step_angle(2 * stage);
      end else begin
        at_x_mid[stage] = at_x_q[stage] - (at_y_q[stage] >>> (2 * stage));
        at_y_mid[stage] = at_y_q[stage] + (at_x_q[stage] >>> (2 * stage));
        at_a_mid[stage] = at_a_q[stage] - step_angle(2 * stage);
      end
      if (at_y_mid[stage] >= 0) begin
        at_x_end[stage] = at_x_mid[stage] + (at_y_mid[stage] >>> (2 * stage + 1));
        at_y_end[stage] = at_y_mid[stage] - (at_x_mid[stage] >>> (2 * stage + 1));
        at_a_end[stage] = at_a_mid[stage] + step_angle(2 * stage + 1);
      end else begin
        at_x_end[stage] = at_x_mid[stage] - (at_y_mid[stage] >>> (2 * stage + 1));
        at_y_end[stage] = at_y_mid[stage] + (at_x_mid[stage] >>> (2 * stage + 1));
        at_a_end[stage] = at_a_mid[stage] - step_angle(2 * stage + 1);
      end
    end
  end

  always @(posedge clk) begin
    for (stage = 0; stage < STAGES; stage = stage + 1) begin
      at_x_q[stage+1] <= at_x_end[stage];
      at_y_q[stage+1] <= at_y_end[stage];
      at_a_q[stage+1] <= at_a_end[stage];
    end
  end

  assign at_angle = at_a_q[STAGES];

endmodule
