// Coefficient accumulators

module zm_adapt_store #(
    parameter P = 8,
    parameter NTAPS = 15,
    parameter BLK_W = 32
) (
    input wire clk,
    input wire rst_n,

    input wire       st_exec_clear,
    input wire       st_exec_reseed,
    input wire       st_exec_swap,
    input wire       st_exec_yshift,
    input wire [2:0] st_yshift_step,
    input wire       st_exec_center,
    input wire       st_center_late,

    input wire        st_win_tap_we,
    input wire        st_win_trk_we,
    input wire        st_win_rot_we,
    input wire [ 1:0] st_win_filter,
    input wire [ 4:0] st_win_tap,
    input wire [ 1:0] st_win_element,
    input wire [31:0] st_win_wdata,

    input wire                     st_fir_we,
    input wire [4*NTAPS*BLK_W-1:0] st_fir_delta_re,
    input wire [4*NTAPS*BLK_W-1:0] st_fir_delta_im,
    input wire [              3:0] st_fir_leak,
    input wire [        NTAPS-1:0] st_active_mask,

    input wire            st_trk_we,
    input wire [4*27-1:0] st_trk_step,
    input wire [     3:0] st_trk_up,
    input wire [4*20-1:0] st_trk_corr,
    input wire            st_rot_we,
    input wire [4*27-1:0] st_rot_step,
    input wire [     3:0] st_rot_up,
    input wire [4*20-1:0] st_rot_corr,

    output wire [4*NTAPS*16-1:0] st_taps_re,
    output wire [4*NTAPS*16-1:0] st_taps_im,
    output wire [      4*16-1:0] st_trk_re,
    output wire [      4*16-1:0] st_trk_im,
    output wire [      4*16-1:0] st_rot_re,
    output wire [      4*16-1:0] st_rot_im,
    output wire [      4*16-1:0] st_trk_view,
    output wire [      4*16-1:0] st_rot_view
);

  `include "zm_start_taps.vh"

  localparam CENTRE = (NTAPS - 1) / 2;
  localparam COEFS = 4 * NTAPS;
  localparam SLOT_W = $clog2(COEFS);
  localparam TAP_W = 16;
  localparam ACC_W = 24;
  localparam FRAC = ACC_W - TAP_W;
  localparam STEP_W = 27;
  localparam CORR_W = 20;
  localparam WIDE = 40;
  localparam YSTEP_W = 3;
  localparam FILTER_XX = 0;
  localparam FILTER_XY = 1;
  localparam FILTER_YX = 2;
  localparam FILTER_YY = 3;
  localparam M00 = 0;
  localparam M01 = 1;
  localparam M10 = 2;
  localparam M11 = 3;
  // matrix state: a (or c) re, im, then b (or d) re, im
  localparam A_RE = 0;
  localparam A_IM = 1;
  localparam B_RE = 2;
  localparam B_IM = 3;
  localparam [ACC_W-1:0] ACC_ONE = 24'h40_0000;
  localparam [ACC_W-1:0] ACC_MAX = {1'b0, {ACC_W - 1{1'b1}}};
  localparam [ACC_W-1:0] ACC_MIN = {1'b1, {ACC_W - 1{1'b0}}};

  reg [ACC_W-1:0] st_tap_re_q[0:COEFS-1];
  reg [ACC_W-1:0] st_tap_im_q[0:COEFS-1];
  reg [ACC_W-1:0] st_trk_q[0:3];
  reg [ACC_W-1:0] st_rot_q[0:3];

  wire [ACC_W-1:0] st_win_value_re;
  wire [ACC_W-1:0] st_win_value_im;
  wire [YSTEP_W-1:0] st_center_step;
  wire [SLOT_W-1:0] st_win_slot;

  assign st_win_value_re = {st_win_wdata[TAP_W-1:0], {FRAC{1'b0}}};
  assign st_win_value_im = {st_win_wdata[2*TAP_W-1:TAP_W], {FRAC{1'b0}}};
  assign st_center_step = st_center_late ? 3'd1 : 3'd7;
  assign st_win_slot = {{(SLOT_W - 2) {1'b0}}, st_win_filter} * NTAPS[SLOT_W-1:0] +
      {{(SLOT_W - 5) {1'b0}}, st_win_tap};

  // taps: one row operation, a window write or a loop step per clock
  integer tap;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (tap = 0; tap < COEFS; tap = tap + 1) begin
        st_tap_re_q[tap] <= reset_tap(tap);
        st_tap_im_q[tap] <= {ACC_W{1'b0}};
      end
    end else if (st_exec_clear) begin
      for (tap = 0; tap < COEFS; tap = tap + 1) begin
        st_tap_re_q[tap] <= restart_tap(tap, st_active_mask);
        st_tap_im_q[tap] <= {ACC_W{1'b0}};
      end
    end else if (st_exec_reseed) begin
      for (tap = 0; tap < NTAPS; tap = tap + 1) begin
        st_tap_re_q[FILTER_YY*NTAPS+tap] <= st_tap_re_q[FILTER_XX*NTAPS+NTAPS-1-tap];
        st_tap_im_q[FILTER_YY*NTAPS+tap] <= negate(st_tap_im_q[FILTER_XX*NTAPS+NTAPS-1-tap]);
        st_tap_re_q[FILTER_YX*NTAPS+tap] <= negate(st_tap_re_q[FILTER_XY*NTAPS+NTAPS-1-tap]);
        st_tap_im_q[FILTER_YX*NTAPS+tap] <= st_tap_im_q[FILTER_XY*NTAPS+NTAPS-1-tap];
      end
    end else if (st_exec_swap) begin
      for (tap = 0; tap < 2 * NTAPS; tap = tap + 1) begin
        st_tap_re_q[tap] <= st_tap_re_q[2*NTAPS+tap];
        st_tap_im_q[tap] <= st_tap_im_q[2*NTAPS+tap];
        st_tap_re_q[2*NTAPS+tap] <= st_tap_re_q[tap];
        st_tap_im_q[2*NTAPS+tap] <= st_tap_im_q[tap];
      end
    end else if (st_exec_yshift) begin
      for (tap = 0; tap < NTAPS; tap = tap + 1) begin
        st_tap_re_q[FILTER_YX*NTAPS+tap] <= shifted(st_yshift_step, FILTER_YX, tap, 1'b0);
        st_tap_im_q[FILTER_YX*NTAPS+tap] <= shifted(st_yshift_step, FILTER_YX, tap, 1'b1);
        st_tap_re_q[FILTER_YY*NTAPS+tap] <= shifted(st_yshift_step, FILTER_YY, tap, 1'b0);
        st_tap_im_q[FILTER_YY*NTAPS+tap] <= shifted(st_yshift_step, FILTER_YY, tap, 1'b1);
      end
    end else if (st_exec_center) begin
      for (tap = 0; tap < COEFS; tap = tap + 1) begin
        st_tap_re_q[tap] <= shifted(st_center_step, tap / NTAPS, tap % NTAPS, 1'b0);
        st_tap_im_q[tap] <= shifted(st_center_step, tap / NTAPS, tap % NTAPS, 1'b1);
      end
    end else if (st_win_tap_we) begin
      st_tap_re_q[st_win_slot] <= st_win_value_re;
      st_tap_im_q[st_win_slot] <= st_win_value_im;
    end else if (st_fir_we) begin
      for (tap = 0; tap < COEFS; tap = tap + 1) begin
        if (st_active_mask[tap%NTAPS]) begin
          st_tap_re_q[tap] <= fir_step(st_tap_re_q[tap], st_fir_delta_re[tap*BLK_W+:BLK_W]);
          st_tap_im_q[tap] <= fir_step(st_tap_im_q[tap], st_fir_delta_im[tap*BLK_W+:BLK_W]);
        end else begin
          st_tap_re_q[tap] <= {ACC_W{1'b0}};
          st_tap_im_q[tap] <= {ACC_W{1'b0}};
        end
      end
    end
  end

  // tracker matrix
  integer part;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (part = 0; part < 4; part = part + 1) begin
        st_trk_q[part] <= reset_part(part);
      end
    end else if (st_exec_clear) begin
      for (part = 0; part < 4; part = part + 1) begin
        st_trk_q[part] <= reset_part(part);
      end
    end else if (st_exec_swap) begin
      st_trk_q[A_IM] <= negate(st_trk_q[A_IM]);
      st_trk_q[B_RE] <= negate(st_trk_q[B_RE]);
    end else if (st_win_trk_we) begin
      case (st_win_element)
        M00: begin
          st_trk_q[A_RE] <= st_win_value_re;
          st_trk_q[A_IM] <= st_win_value_im;
        end
        M01: begin
          st_trk_q[B_RE] <= st_win_value_re;
          st_trk_q[B_IM] <= st_win_value_im;
        end
        M10: begin
          st_trk_q[B_RE] <= negate(st_win_value_re);
          st_trk_q[B_IM] <= st_win_value_im;
        end
        default: begin
          st_trk_q[A_RE] <= st_win_value_re;
          st_trk_q[A_IM] <= negate(st_win_value_im);
        end
      endcase
    end else if (st_trk_we) begin
      for (part = 0; part < 4; part = part + 1) begin
        st_trk_q[part] <= matrix_step(
            st_trk_q[part],
            st_trk_step[part*STEP_W+:STEP_W],
            st_trk_up[part],
            st_trk_corr[part*CORR_W+:CORR_W]
        );
      end
    end
  end

  // rotation matrix
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (part = 0; part < 4; part = part + 1) begin
        st_rot_q[part] <= reset_part(part);
      end
    end else if (st_exec_clear) begin
      for (part = 0; part < 4; part = part + 1) begin
        st_rot_q[part] <= reset_part(part);
      end
    end else if (st_win_rot_we) begin
      case (st_win_element)
        M00: begin
          st_rot_q[A_RE] <= st_win_value_re;
          st_rot_q[A_IM] <= st_win_value_im;
        end
        M01: begin
          st_rot_q[B_RE] <= st_win_value_re;
          st_rot_q[B_IM] <= st_win_value_im;
        end
        M10: begin
          st_rot_q[B_RE] <= negate(st_win_value_re);
          st_rot_q[B_IM] <= st_win_value_im;
        end
        default: begin
          st_rot_q[A_RE] <= st_win_value_re;
          st_rot_q[A_IM] <= negate(st_win_value_im);
        end
      endcase
    end else if (st_rot_we) begin
      for (part = 0; part < 4; part = part + 1) begin
        st_rot_q[part] <= matrix_step(
            st_rot_q[part],
            st_rot_step[part*STEP_W+:STEP_W],
            st_rot_up[part],
            st_rot_corr[part*CORR_W+:CORR_W]
        );
      end
    end
  end

  // 16-bit views
  genvar slot;
  generate
    for (slot = 0; slot < COEFS; slot = slot + 1) begin : g_taps_bus
      assign st_taps_re[slot*TAP_W+:TAP_W] = st_tap_re_q[slot][ACC_W-1:FRAC];
      assign st_taps_im[slot*TAP_W+:TAP_W] = st_tap_im_q[slot][ACC_W-1:FRAC];
    end
    for (slot = 0; slot < 4; slot = slot + 1) begin : g_views
      assign st_trk_view[slot*TAP_W+:TAP_W] = st_trk_q[slot][ACC_W-1:FRAC];
      assign st_rot_view[slot*TAP_W+:TAP_W] = st_rot_q[slot][ACC_W-1:FRAC];
    end
  endgenerate

  // elements [a b; -conj(b) conj(a)] built from the views
  assign st_trk_re = {
    st_trk_view[A_RE*TAP_W+:TAP_W],
    negate_view(st_trk_view[B_RE*TAP_W+:TAP_W]),
    st_trk_view[B_RE*TAP_W+:TAP_W],
    st_trk_view[A_RE*TAP_W+:TAP_W]
  };
  assign st_trk_im = {
    negate_view(st_trk_view[A_IM*TAP_W+:TAP_W]),
    st_trk_view[B_IM*TAP_W+:TAP_W],
    st_trk_view[B_IM*TAP_W+:TAP_W],
    st_trk_view[A_IM*TAP_W+:TAP_W]
  };
  assign st_rot_re = {
    st_rot_view[A_RE*TAP_W+:TAP_W],
    negate_view(st_rot_view[B_RE*TAP_W+:TAP_W]),
    st_rot_view[B_RE*TAP_W+:TAP_W],
    st_rot_view[A_RE*TAP_W+:TAP_W]
  };
  assign st_rot_im = {
    negate_view(st_rot_view[A_IM*TAP_W+:TAP_W]),
    st_rot_view[B_IM*TAP_W+:TAP_W],
    st_rot_view[B_IM*TAP_W+:TAP_W],
    st_rot_view[A_IM*TAP_W+:TAP_W]
  };

  // start taps of every tap active, for reset
  function [ACC_W-1:0] reset_tap;
    input integer slot_index;
    begin
      reset_tap = restart_tap(slot_index, {NTAPS{1'b1}});
    end
  endfunction

  // unit tap up to P = 8, low-pass taps of the active count above
  function [ACC_W-1:0] restart_tap;
    input integer slot_index;
    input [NTAPS-1:0] mask;
    integer filter;
    integer distance;
    integer half;
    integer side;
    begin
      filter = slot_index / NTAPS;
      distance = slot_index % NTAPS - CENTRE;
      distance = (distance < 0) ? -distance : distance;
      half = 0;
      for (side = 1; side <= CENTRE; side = side + 1) begin
        if (mask[CENTRE+side]) begin
          half = side;
        end
      end
      if (filter != FILTER_XX && filter != FILTER_YY) begin
        restart_tap = {ACC_W{1'b0}};
      end else if (P > 8) begin
        restart_tap = {zm_start_row_tap(2 * half + 1, distance), {FRAC{1'b0}}};
      end else if (distance == 0) begin
        restart_tap = ACC_ONE;
      end else begin
        restart_tap = {ACC_W{1'b0}};
      end
    end
  endfunction

  function [ACC_W-1:0] reset_part;
    input integer part_index;
    begin
      reset_part = (part_index == A_RE) ? ACC_ONE : {ACC_W{1'b0}};
    end
  endfunction

  function [TAP_W-1:0] negate_view;
    input [TAP_W-1:0] value;
    begin
      negate_view = (value == {1'b1, {(TAP_W - 1) {1'b0}}}) ? {1'b0, {(TAP_W - 1) {1'b1}}} :
          (~value + 1'b1);
    end
  endfunction

  function [ACC_W-1:0] negate;
    input [ACC_W-1:0] value;
    begin
      negate = (value == ACC_MIN) ? ACC_MAX : (~value + 1'b1);
    end
  endfunction

  function [ACC_W-1:0] shifted;
    input [YSTEP_W-1:0] step;
    input integer filter;
    input integer index;
    input imaginary;
    integer source;
    begin
      source = index + 2 * $signed({{(32 - YSTEP_W) {step[YSTEP_W-1]}}, step});
      if (source < 0 || source >= NTAPS) begin
        shifted = {ACC_W{1'b0}};
      end else if (imaginary) begin
        shifted = st_tap_im_q[filter*NTAPS+source];
      end else begin
        shifted = st_tap_re_q[filter*NTAPS+source];
      end
    end
  endfunction

  // acc - floor(acc / 2^L) + delta, saturated
  function [ACC_W-1:0] fir_step;
    input [ACC_W-1:0] acc;
    input [BLK_W-1:0] delta;
    reg signed [ACC_W-1:0] leak;
    reg signed [ WIDE-1:0] sum;
    begin
      leak = (st_fir_leak == 4'd0) ? $signed({ACC_W{1'b0}}) : ($signed(acc) >>> st_fir_leak);
      sum = $signed({{(WIDE - ACC_W) {acc[ACC_W-1]}}, acc}) -
          $signed({{(WIDE - ACC_W) {leak[ACC_W-1]}}, leak}) +
          $signed({{(WIDE - BLK_W) {delta[BLK_W-1]}}, delta});
      fir_step = saturate(sum);
    end
  endfunction

  // acc + rne(step) + correction, saturated
  function [ACC_W-1:0] matrix_step;
    input [ACC_W-1:0] acc;
    input [STEP_W-1:0] step;
    input up;
    input [CORR_W-1:0] correction;
    reg signed [WIDE-1:0] sum;
    begin
      sum = $signed({{(WIDE - ACC_W) {acc[ACC_W-1]}}, acc}) +
          $signed({{(WIDE - STEP_W) {step[STEP_W-1]}}, step}) +
          $signed({{(WIDE - CORR_W) {correction[CORR_W-1]}}, correction}) +
          $signed({{(WIDE - 1) {1'b0}}, up});
      matrix_step = saturate(sum);
    end
  endfunction

  function [ACC_W-1:0] saturate;
    input signed [WIDE-1:0] value;
    begin
      if (value > $signed({{(WIDE - ACC_W) {1'b0}}, ACC_MAX})) begin
        saturate = ACC_MAX;
      end else if (value < $signed({{(WIDE - ACC_W) {1'b1}}, ACC_MIN})) begin
        saturate = ACC_MIN;
      end else begin
        saturate = value[ACC_W-1:0];
      end
    end
  endfunction

endmodule
