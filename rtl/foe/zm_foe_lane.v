// NCO rotation of one lane

module zm_foe_lane #(
    parameter P = 64
) (
    clk,
    fl_base_f1,
    fl_offset_f1,
    fl_index_f2,
    fl_xi,
    fl_xq,
    fl_yi,
    fl_yq,
    fl_out_xi,
    fl_out_xq,
    fl_out_yi,
    fl_out_yq
);

  `include "zm_params.vh"
  `include "zm_foe_defs.vh"

  input wire clk;
  input wire [ZM_FOE_PH_W-1:0] fl_base_f1;
  input wire [ZM_FOE_PH_W-1:0] fl_offset_f1;
  output reg [ZM_PHASE_W-1:0] fl_index_f2;
  input wire [ZM_SW-1:0] fl_xi;
  input wire [ZM_SW-1:0] fl_xq;
  input wire [ZM_SW-1:0] fl_yi;
  input wire [ZM_SW-1:0] fl_yq;
  output wire [ZM_SW-1:0] fl_out_xi;
  output wire [ZM_SW-1:0] fl_out_xq;
  output wire [ZM_SW-1:0] fl_out_yi;
  output wire [ZM_SW-1:0] fl_out_yq;

  wire [ZM_FOE_PH_W-1:0] fl_phase_f1;
  wire [ZM_SC_W-1:0] fl_cos;
  wire [ZM_SC_W-1:0] fl_sin;

  // table index of the lane
  assign fl_phase_f1 = fl_base_f1 + fl_offset_f1;

  always @(posedge clk) begin
    fl_index_f2 <= fl_phase_f1[ZM_FOE_PH_W-1:ZM_FOE_IDX_SHIFT];
  end

  zm_sincos u_sincos (
      .clk(clk),
      .sc_phase(fl_index_f2),
      .sc_cos(fl_cos),
      .sc_sin(fl_sin)
  );

  zm_cmul #(
      .A_W  (ZM_SW),
      .B_W  (ZM_SC_W),
      .OUT_W(ZM_SW),
      .SHIFT(ZM_SC_W - 1)
  ) u_rot_x (
      .clk (clk),
      .a_re(fl_xi),
      .a_im(fl_xq),
      .b_re(fl_cos),
      .b_im(-fl_sin),
      .p_re(fl_out_xi),
      .p_im(fl_out_xq)
  );

  zm_cmul #(
      .A_W  (ZM_SW),
      .B_W  (ZM_SC_W),
      .OUT_W(ZM_SW),
      .SHIFT(ZM_SC_W - 1)
  ) u_rot_y (
      .clk (clk),
      .a_re(fl_yi),
      .a_im(fl_yq),
      .b_re(fl_cos),
      .b_im(-fl_sin),
      .p_re(fl_out_yi),
      .p_im(fl_out_yq)
  );

endmodule
