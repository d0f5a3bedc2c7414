// Coefficient accumulators

module zm_adapt_store #(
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
    input wire [4*34-1:0] st_trk_step_re,
    input wire [4*34-1:0] st_trk_step_im,
    input wire [     4:0] st_trk_shift,
    input wire            st_rot_we,
    input wire [4*34-1:0] st_rot_step_re,
    input wire [4*34-1:0] st_rot_step_im,
    input wire [     4:0] st_rot_shift,

    output wire [4*NTAPS*16-1:0] st_taps_re,
    output wire [4*NTAPS*16-1:0] st_taps_im,
    output wire [      4*16-1:0] st_trk_re,
    output wire [      4*16-1:0] st_trk_im,
    output wire [      4*16-1:0] st_rot_re,
    output wire [      4*16-1:0] st_rot_im
);

  localparam CENTRE = (NTAPS - 1) / 2;
  localparam COEFS = 4 * NTAPS;
  localparam SLOT_W = $clog2(COEFS);
  localparam TAP_W = 16;
  localparam ACC_W = 24;
  localparam FRAC = ACC_W - TAP_W;
  localparam STEP_W = 34;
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
  localparam [ACC_W-1:0] ACC_ONE = 24'h40_0000;
  localparam [ACC_W-1:0] ACC_MAX = {1'b0, {ACC_W - 1{1'b1}}};
  localparam [ACC_W-1:0] ACC_MIN = {1'b1, {ACC_W - 1{1'b0}}};

  reg [ACC_W-1:0] st_tap_re_q[0:COEFS-1];
  reg [ACC_W-1:0] st_tap_im_q[0:COEFS-1];
  reg [ACC_W-1:0] st_trk_re_q[0:3];
  reg [ACC_W-1:0] st_trk_im_q[0:3];
  reg [ACC_W-1:0] st_rot_re_q[0:3];
  reg [ACC_W-1:0] st_rot_im_q[0:3];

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
        st_tap_re_q[tap] <= reset_tap(tap);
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
  integer element;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (element = 0; element < 4; element = element + 1) begin
        st_trk_re_q[element] <= reset_element(element);
        st_trk_im_q[element] <= {ACC_W{1'b0}};
      end
    end else if (st_exec_clear) begin
      for (element = 0; element < 4; element = element + 1) begin
        st_trk_re_q[element] <= reset_element(element);
        st_trk_im_q[element] <= {ACC_W{1'b0}};
      end
    end else if (st_exec_reseed) begin
      st_trk_re_q[M10] <= negate(st_trk_re_q[M01]);
      st_trk_im_q[M10] <= st_trk_im_q[M01];
      st_trk_re_q[M11] <= st_trk_re_q[M00];
      st_trk_im_q[M11] <= negate(st_trk_im_q[M00]);
    end else if (st_exec_swap) begin
      for (element = 0; element < 4; element = element + 1) begin
        st_trk_re_q[element] <= st_trk_re_q[3-element];
        st_trk_im_q[element] <= st_trk_im_q[3-element];
      end
    end else if (st_win_trk_we) begin
      st_trk_re_q[st_win_element] <= st_win_value_re;
      st_trk_im_q[st_win_element] <= st_win_value_im;
    end else if (st_trk_we) begin
      for (element = 0; element < 4; element = element + 1) begin
        st_trk_re_q[element] <= matrix_step(
            st_trk_re_q[element], st_trk_step_re[element*STEP_W+:STEP_W], st_trk_shift
        );
        st_trk_im_q[element] <= matrix_step(
            st_trk_im_q[element], st_trk_step_im[element*STEP_W+:STEP_W], st_trk_shift
        );
      end
    end
  end

  // rotation matrix
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (element = 0; element < 4; element = element + 1) begin
        st_rot_re_q[element] <= reset_element(element);
        st_rot_im_q[element] <= {ACC_W{1'b0}};
      end
    end else if (st_exec_clear) begin
      for (element = 0; element < 4; element = element + 1) begin
        st_rot_re_q[element] <= reset_element(element);
        st_rot_im_q[element] <= {ACC_W{1'b0}};
      end
    end else if (st_win_rot_we) begin
      st_rot_re_q[st_win_element] <= st_win_value_re;
      st_rot_im_q[st_win_element] <= st_win_value_im;
    end else if (st_rot_we) begin
      for (element = 0; element < 4; element = element + 1) begin
        st_rot_re_q[element] <= matrix_step(
            st_rot_re_q[element], st_rot_step_re[element*STEP_W+:STEP_W], st_rot_shift
        );
        st_rot_im_q[element] <= matrix_step(
            st_rot_im_q[element], st_rot_step_im[element*STEP_W+:STEP_W], st_rot_shift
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
    for (slot = 0; slot < 4; slot = slot + 1) begin : g_mat_bus
      assign st_trk_re[slot*TAP_W+:TAP_W] = st_trk_re_q[slot][ACC_W-1:FRAC];
      assign st_trk_im[slot*TAP_W+:TAP_W] = st_trk_im_q[slot][ACC_W-1:FRAC];
      assign st_rot_re[slot*TAP_W+:TAP_W] = st_rot_re_q[slot][ACC_W-1:FRAC];
      assign st_rot_im[slot*TAP_W+:TAP_W] = st_rot_im_q[slot][ACC_W-1:FRAC];
    end
  endgenerate

  function [ACC_W-1:0] reset_tap;
    input integer slot_index;
    begin
      if (slot_index == FILTER_XX * NTAPS + CENTRE || slot_index == FILTER_YY * NTAPS + CENTRE) begin
        reset_tap = ACC_ONE;
      end else begin
        reset_tap = {ACC_W{1'b0}};
      end
    end
  endfunction

  function [ACC_W-1:0] reset_element;
    input integer element_index;
    begin
      reset_element = (element_index == M00 || element_index == M11) ? ACC_ONE : {ACC_W{1'b0}};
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

  // acc + rnd_s(step), saturated
  function [ACC_W-1:0] matrix_step;
    input [ACC_W-1:0] acc;
    input [STEP_W-1:0] step;
    input [4:0] shift;
    reg signed [STEP_W-1:0] scaled;
    reg signed [STEP_W-1:0] half;
    reg signed [  WIDE-1:0] sum;
    begin
      half = (shift == 5'd0) ?
          {STEP_W{1'b0}} : (($signed(step) >>> (shift - 5'd1)) & {{(STEP_W - 1) {1'b0}}, 1'b1});
      scaled = ($signed(step) >>> shift) + half;
      sum = $signed({{(WIDE - ACC_W) {acc[ACC_W-1]}}, acc}) +
          $signed({{(WIDE - STEP_W) {scaled[STEP_W-1]}}, scaled});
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
