// Training bit error count

module zm_mon_ber #(
    parameter P = 64
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            br_valid,
    input  wire            br_sof,
    input  wire            br_trn,
    input  wire [P*12-1:0] br_xi,
    input  wire [P*12-1:0] br_xq,
    input  wire [P*12-1:0] br_yi,
    input  wire [P*12-1:0] br_yq,
    input  wire [ P*2-1:0] br_ref_x,
    input  wire [ P*2-1:0] br_ref_y,
    input  wire            br_format,
    input  wire            seq_clear,
    input  wire [     3:0] cfg_shift,
    output reg  [    23:0] br_errors_x,
    output reg  [    23:0] br_errors_y,
    output reg  [    23:0] br_bits,
    output reg  [     7:0] br_windows,
    output reg  [     7:0] br_drops
);

  `include "zm_params.vh"
  `include "zm_regs.vh"

  localparam SHIFT_W = ZM_MON_MEAS_SHIFT_W;
  localparam COUNT_W = ZM_MON_BER_W;
  localparam LANE_ERR_W = 3;
  localparam TREE_IN_W = LANE_ERR_W + 1;
  localparam TREE_OUT_W = TREE_IN_W + ZM_LANE_W + 1;
  localparam LEVELS = (P > 1) ? $clog2(P) : 1;
  localparam TREE_LAT = (LEVELS + 1) / 2;
  localparam FLAG_LAT = 2 + TREE_LAT;
  localparam TRN_SYMBOLS = ZM_TRN_LEN;
  localparam signed [12:0] LEVEL_EDGE = 648;
  localparam [31:0] QPSK_BITS = 2 * P;
  localparam [31:0] QAM_BITS = 4 * P;
  localparam [31:0] LANES = P;
  localparam [COUNT_W-1:0] QPSK_BEAT_BITS = QPSK_BITS[COUNT_W-1:0];
  localparam [COUNT_W-1:0] QAM_BEAT_BITS = QAM_BITS[COUNT_W-1:0];
  localparam [COUNT_W-1:0] BEAT_SYMBOLS = LANES[COUNT_W-1:0];

  // window control
  wire br_start;
  wire br_close;
  wire br_add;
  wire [SHIFT_W-1:0] br_close_shift;

  // flags carried beside the decision pipeline
  reg [FLAG_LAT-1:0] br_train_q;
  reg [FLAG_LAT-1:0] br_start_q;
  reg [FLAG_LAT-1:0] br_close_q;
  reg [FLAG_LAT-1:0] br_format_q;
  reg [SHIFT_W-1:0] br_shift_q[0:FLAG_LAT-1];

  // decision pipeline
  reg [4*P*12-1:0] br_sym_s1;
  reg [4*P-1:0] br_ref_s1;
  reg br_format_s1;
  reg [P*TREE_IN_W-1:0] br_lane_x_s2;
  reg [P*TREE_IN_W-1:0] br_lane_y_s2;
  wire signed [TREE_OUT_W-1:0] br_beat_x;
  wire signed [TREE_OUT_W-1:0] br_beat_y;

  // window counts
  reg [COUNT_W-1:0] br_sum_x_q;
  reg [COUNT_W-1:0] br_sum_y_q;
  reg [COUNT_W-1:0] br_bits_q;
  reg [COUNT_W-1:0] br_symbols_q;
  wire [COUNT_W-1:0] br_term_x;
  wire [COUNT_W-1:0] br_term_y;
  wire [COUNT_W-1:0] br_term_bits;
  wire [COUNT_W-1:0] br_term_symbols;
  wire [COUNT_W-1:0] br_expected;
  wire br_train;
  integer stage;

  zm_mon_span #(
      .SHIFT_W(SHIFT_W)
  ) u_span (
      .clk(clk),
      .rst_n(rst_n),
      .sp_valid(br_valid),
      .sp_sof(br_sof),
      .sp_clear(seq_clear),
      .sp_shift(cfg_shift),
      .sp_start(br_start),
      .sp_close(br_close),
      .sp_add(br_add),
      .sp_close_shift(br_close_shift)
  );

  // carry the window flags to the counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      br_train_q  <= {FLAG_LAT{1'b0}};
      br_start_q  <= {FLAG_LAT{1'b0}};
      br_close_q  <= {FLAG_LAT{1'b0}};
      br_format_q <= {FLAG_LAT{1'b0}};
      for (stage = 0; stage < FLAG_LAT; stage = stage + 1) begin
        br_shift_q[stage] <= {SHIFT_W{1'b0}};
      end
    end else begin
      br_train_q <= {br_train_q[FLAG_LAT-2:0], br_add && br_trn};
      br_start_q <= {br_start_q[FLAG_LAT-2:0], br_start};
      br_close_q <= {br_close_q[FLAG_LAT-2:0], br_close};
      br_format_q <= {br_format_q[FLAG_LAT-2:0], br_format};
      br_shift_q[0] <= br_close_shift;
      for (stage = 1; stage < FLAG_LAT; stage = stage + 1) begin
        br_shift_q[stage] <= br_shift_q[stage-1];
      end
    end
  end

  // register the beat
  always @(posedge clk) begin
    br_sym_s1 <= {br_yq, br_yi, br_xq, br_xi};
    br_ref_s1 <= {br_ref_y, br_ref_x};
    br_format_s1 <= br_format;
  end

  // count the wrong bits of every training symbol
  genvar lane;
  generate
    for (lane = 0; lane < P; lane = lane + 1) begin : g_lane
      always @(posedge clk) begin
        br_lane_x_s2[lane*TREE_IN_W+:TREE_IN_W] <= {
          1'b0,
          symbol_errors(
              br_sym_s1[(0*P+lane)*12+:12],
              br_sym_s1[(1*P+lane)*12+:12],
              br_ref_s1[2*lane+:2],
              br_format_s1
          )
        };
        br_lane_y_s2[lane*TREE_IN_W+:TREE_IN_W] <= {
          1'b0,
          symbol_errors(
              br_sym_s1[(2*P+lane)*12+:12],
              br_sym_s1[(3*P+lane)*12+:12],
              br_ref_s1[2*P+2*lane+:2],
              br_format_s1
          )
        };
      end
    end
  endgenerate

  // add the lanes
  zm_sum_tree #(
      .N(P),
      .IN_W(TREE_IN_W),
      .OUT_W(TREE_OUT_W)
  ) u_tree_x (
      .clk(clk),
      .tree_in(br_lane_x_s2),
      .tree_sum(br_beat_x)
  );

  zm_sum_tree #(
      .N(P),
      .IN_W(TREE_IN_W),
      .OUT_W(TREE_OUT_W)
  ) u_tree_y (
      .clk(clk),
      .tree_in(br_lane_y_s2),
      .tree_sum(br_beat_y)
  );

  assign br_train = br_train_q[FLAG_LAT-1];
  assign br_term_x = br_train ? {{(COUNT_W - TREE_OUT_W) {1'b0}}, br_beat_x} : {COUNT_W{1'b0}};
  assign br_term_y = br_train ? {{(COUNT_W - TREE_OUT_W) {1'b0}}, br_beat_y} : {COUNT_W{1'b0}};
  assign br_term_bits = !br_train ? {COUNT_W{1'b0}} :
      (br_format_q[FLAG_LAT-1] == ZM_FMT_16QAM) ? QAM_BEAT_BITS : QPSK_BEAT_BITS;
  assign br_term_symbols = br_train ? BEAT_SYMBOLS : {COUNT_W{1'b0}};
  assign br_expected = TRN_SYMBOLS[COUNT_W-1:0] << br_shift_q[FLAG_LAT-1];

  // count the window and publish a closed one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      br_sum_x_q <= {COUNT_W{1'b0}};
      br_sum_y_q <= {COUNT_W{1'b0}};
      br_bits_q <= {COUNT_W{1'b0}};
      br_symbols_q <= {COUNT_W{1'b0}};
      br_errors_x <= {COUNT_W{1'b0}};
      br_errors_y <= {COUNT_W{1'b0}};
      br_bits <= {COUNT_W{1'b0}};
      br_windows <= 8'd0;
      br_drops <= 8'd0;
    end else begin
      if (br_close_q[FLAG_LAT-1]) begin
        if (br_symbols_q == br_expected) begin
          br_errors_x <= br_sum_x_q;
          br_errors_y <= br_sum_y_q;
          br_bits <= br_bits_q;
          br_windows <= br_windows + 8'd1;
        end else begin
          br_drops <= br_drops + 8'd1;
        end
      end
      if (br_start_q[FLAG_LAT-1]) begin
        br_sum_x_q <= br_term_x;
        br_sum_y_q <= br_term_y;
        br_bits_q <= br_term_bits;
        br_symbols_q <= br_term_symbols;
      end else if (br_train) begin
        br_sum_x_q <= br_sum_x_q + br_term_x;
        br_sum_y_q <= br_sum_y_q + br_term_y;
        br_bits_q <= br_bits_q + br_term_bits;
        br_symbols_q <= br_symbols_q + br_term_symbols;
      end
    end
  end

  function automatic [LANE_ERR_W-1:0] symbol_errors;
    input [11:0] value_i;
    input [11:0] value_q;
    input [1:0] negative;
    input format;
    reg sign_i;
    reg sign_q;
    reg level_i;
    reg level_q;
    begin
      sign_i = value_i[11] != negative[0];
      sign_q = value_q[11] != negative[1];
      level_i = (format == ZM_FMT_16QAM) && ($signed({value_i[11], value_i}) > -LEVEL_EDGE) &&
          ($signed({value_i[11], value_i}) < LEVEL_EDGE);
      level_q = (format == ZM_FMT_16QAM) && ($signed({value_q[11], value_q}) > -LEVEL_EDGE) &&
          ($signed({value_q[11], value_q}) < LEVEL_EDGE);
      symbol_errors = {2'b00, sign_i} + {2'b00, sign_q} + {2'b00, level_i} + {2'b00, level_q};
    end
  endfunction

endmodule
