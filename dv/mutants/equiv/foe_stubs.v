// Empty foe submodules for equivalence checks

(* blackbox *)
module zm_foe_sum #(
    parameter IN_W  = 11,
    parameter OUT_W = 17
) (
    input  wire                     clk,
    input  wire       [64*IN_W-1:0] sum_in,
    output wire signed [  OUT_W-1:0] sum_out
);
endmodule

(* blackbox *)
module zm_foe_atan #(
    parameter IN_W  = 18,
    parameter ANG_W = 16
) (
    input  wire             clk,
    input  wire [ IN_W-1:0] at_x,
    input  wire [ IN_W-1:0] at_y,
    output wire [ANG_W-1:0] at_angle
);
endmodule

(* blackbox *)
module zm_foe_quarter #(
    parameter ZM_SW = 12
) (
    input  wire [ZM_SW-1:0] qt_in_i,
    input  wire [ZM_SW-1:0] qt_in_q,
    input  wire [      1:0] qt_turns,
    output wire [ZM_SW-1:0] qt_out_i,
    output wire [ZM_SW-1:0] qt_out_q
);
endmodule
