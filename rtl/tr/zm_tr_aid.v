// Timing frequency aid

module zm_tr_aid #(
    parameter P = 64,
    parameter SLOTS = 2,
    parameter ENTRY_W = 42
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            ai_run,
    input  wire                            ai_enable,
    input  wire        [              3:0] ai_rounds_max,
    input  wire        [              7:0] ai_threshold,
    input  wire                            ai_valid,
    input  wire signed [           40-1:0] ai_level,
    input  wire signed [           40-1:0] ai_err,
    output wire        [SLOTS*ENTRY_W-1:0] ai_ring,
    output reg         [              3:0] ai_rounds
);

  `include "zm_tr.vh"

  localparam SLOT_W = ZM_TR_AID_SLOT_W;
  localparam COUNT_W = ZM_TR_AID_COUNT_W;
  localparam DELTA_W = ZM_TR_AID_DELTA_W;
  localparam UNWRAP_W = 22;
  localparam ACC_W = 28;
  localparam PROD_W = 40;
  localparam integer SLOT_LAST_INT = ZM_TR_AID_SLOTS - 1;
  localparam integer LEN_LAST_INT = ZM_TR_AID_LEN - 1;
  localparam integer HALF_INT = ZM_TR_AID_LEN / 2;
  localparam integer SKIP_INT = ZM_TR_AID_SKIP;
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_LAST_INT[SLOT_W-1:0];
  localparam [COUNT_W-1:0] LEN_LAST = LEN_LAST_INT[COUNT_W-1:0];
  localparam [COUNT_W-1:0] HALF = HALF_INT[COUNT_W-1:0];
  localparam [COUNT_W-1:0] SKIP_LEN = SKIP_INT[COUNT_W-1:0];
  localparam integer PRESET_INT = ZM_TR_DELAY;
  localparam [COUNT_W-1:0] PRESET_AT = PRESET_INT[COUNT_W-1:0];
  localparam signed [PROD_W-1:0] SCALE = ZM_TR_AID_SCALE;

  localparam [1:0] MODE_MEASURE = 2'd0;
  localparam [1:0] MODE_SKIP = 2'd1;
  localparam [1:0] MODE_DONE = 2'd2;

  // take the phasor angle of every block
  wire ai_angle_valid;
  wire [15:0] ai_angle;

  zm_tr_angle #(
      .P(P)
  ) u_angle (
      .clk           (clk),
      .rst_n         (rst_n),
      .an_run        (ai_run),
      .an_valid      (ai_valid),
      .an_level      (ai_level),
      .an_err        (ai_err),
      .an_angle_valid(ai_angle_valid),
      .an_angle      (ai_angle)
  );

  // track the measure, skip and done modes
  reg [1:0] ai_mode_q;
  reg [COUNT_W-1:0] ai_count_q;
  reg ai_last_q;
  reg [15:0] ai_previous_q;
  reg [SLOT_W-1:0] ai_slot_q;

  reg ai_valid_a1;
  reg ai_measure_a1;
  reg ai_first_a1;
  reg ai_upper_a1;
  reg ai_active_a1;
  reg ai_load_a1;
  reg ai_full_a1;
  reg ai_preset_a1;
  reg [15:0] ai_angle_a1;
  reg [SLOT_W-1:0] ai_slot_a1;
  reg signed [15:0] ai_diff_a1;

  wire ai_measure;
  wire ai_close;
  wire [3:0] ai_rounds_next;

  assign ai_measure = ai_mode_q == MODE_MEASURE;
  assign ai_close = ai_measure && ai_count_q == LEN_LAST;
  assign ai_rounds_next = ai_rounds + 4'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ai_mode_q <= MODE_MEASURE;
      ai_count_q <= {COUNT_W{1'b0}};
      ai_rounds <= 4'd0;
      ai_previous_q <= 16'd0;
      ai_slot_q <= {SLOT_W{1'b0}};
      ai_valid_a1 <= 1'b0;
      ai_measure_a1 <= 1'b0;
      ai_first_a1 <= 1'b0;
      ai_upper_a1 <= 1'b0;
      ai_active_a1 <= 1'b0;
      ai_load_a1 <= 1'b0;
      ai_full_a1 <= 1'b0;
      ai_preset_a1 <= 1'b0;
      ai_angle_a1 <= 16'd0;
      ai_slot_a1 <= {SLOT_W{1'b0}};
      ai_diff_a1 <= 16'sd0;
    end else if (!ai_run) begin
      ai_mode_q <= MODE_MEASURE;
      ai_count_q <= {COUNT_W{1'b0}};
      ai_rounds <= 4'd0;
      ai_previous_q <= 16'd0;
      ai_slot_q <= {SLOT_W{1'b0}};
      ai_valid_a1 <= 1'b0;
      ai_measure_a1 <= 1'b0;
    end else begin
      ai_valid_a1 <= ai_angle_valid;
      if (ai_angle_valid) begin
        ai_measure_a1 <= ai_measure;
        ai_first_a1 <= ai_count_q == {COUNT_W{1'b0}};
        ai_upper_a1 <= ai_count_q >= HALF;
        ai_active_a1 <= ai_enable && ai_mode_q != MODE_DONE;
        ai_load_a1 <= ai_enable && ai_close;
        ai_full_a1 <= ai_rounds_next >= ai_rounds_max;
        ai_preset_a1 <= ai_enable && ai_mode_q == MODE_SKIP && ai_last_q && ai_count_q == PRESET_AT;
        ai_angle_a1 <= ai_angle;
        ai_slot_a1 <= ai_slot_q;
        ai_diff_a1 <= ai_angle - ai_previous_q;
        ai_slot_q <= (ai_slot_q == SLOT_LAST) ? {SLOT_W{1'b0}} : ai_slot_q + 1'b1;

        // step the mode
        case (ai_mode_q)
          MODE_MEASURE: begin
            ai_previous_q <= ai_angle;

            // Leave a cleared aid done from the first block, so it neither measures nor counts rounds.
            if (!ai_enable) begin
              ai_mode_q <= MODE_DONE;
            end else if (ai_close) begin
              ai_mode_q  <= MODE_SKIP;
              ai_count_q <= SKIP_LEN;
              ai_rounds  <= ai_rounds_next;
            end else begin
              ai_count_q <= ai_count_q + 1'b1;
            end
          end
          MODE_SKIP: begin
            ai_count_q <= ai_count_q - 1'b1;
            if (ai_count_q == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
              ai_mode_q <= ai_last_q ? MODE_DONE : MODE_MEASURE;
            end
          end
          default: begin
            ai_mode_q <= MODE_DONE;
          end
        endcase
      end
    end
  end

  // unwrap the angle across the measurement
  reg signed [UNWRAP_W-1:0] ai_unwrap_q;
  reg ai_valid_a2;
  reg ai_measure_a2;
  reg ai_first_a2;
  reg ai_upper_a2;
  reg ai_active_a2;
  reg ai_load_a2;
  reg ai_full_a2;
  reg ai_preset_a2;
  reg [15:0] ai_angle_a2;
  reg [SLOT_W-1:0] ai_slot_a2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ai_unwrap_q <= {UNWRAP_W{1'b0}};
      ai_valid_a2 <= 1'b0;
      ai_measure_a2 <= 1'b0;
      ai_first_a2 <= 1'b0;
      ai_upper_a2 <= 1'b0;
      ai_active_a2 <= 1'b0;
      ai_load_a2 <= 1'b0;
      ai_full_a2 <= 1'b0;
      ai_preset_a2 <= 1'b0;
      ai_angle_a2 <= 16'd0;
      ai_slot_a2 <= {SLOT_W{1'b0}};
    end else if (!ai_run) begin
      ai_unwrap_q   <= {UNWRAP_W{1'b0}};
      ai_valid_a2   <= 1'b0;
      ai_measure_a2 <= 1'b0;
    end else begin
      ai_valid_a2 <= ai_valid_a1;
      if (ai_valid_a1) begin
        ai_measure_a2 <= ai_measure_a1;
        ai_first_a2 <= ai_first_a1;
        ai_upper_a2 <= ai_upper_a1;
        ai_active_a2 <= ai_active_a1;
        ai_load_a2 <= ai_load_a1;
        ai_full_a2 <= ai_full_a1;
        ai_preset_a2 <= ai_preset_a1;
        ai_angle_a2 <= ai_angle_a1;
        ai_slot_a2 <= ai_slot_a1;
        if (ai_measure_a1) begin
          ai_unwrap_q <= ai_first_a1 ? {UNWRAP_W{1'b0}} : ai_unwrap_q + {{(UNWRAP_W - 16) {ai_diff_a1[15]}}, ai_diff_a1};
        end
      end
    end
  end

  // subtract the earlier half from the later half
  reg signed [ACC_W-1:0] ai_acc_q;
  reg ai_valid_a3;
  reg ai_active_a3;
  reg ai_load_a3;
  reg ai_full_a3;
  reg ai_preset_a3;
  reg [15:0] ai_angle_a3;
  reg [SLOT_W-1:0] ai_slot_a3;
  wire signed [ACC_W-1:0] ai_unwrap_wide;

  assign ai_unwrap_wide = {{(ACC_W - UNWRAP_W) {ai_unwrap_q[UNWRAP_W-1]}}, ai_unwrap_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ai_acc_q <= {ACC_W{1'b0}};
      ai_valid_a3 <= 1'b0;
      ai_active_a3 <= 1'b0;
      ai_load_a3 <= 1'b0;
      ai_full_a3 <= 1'b0;
      ai_preset_a3 <= 1'b0;
      ai_angle_a3 <= 16'd0;
      ai_slot_a3 <= {SLOT_W{1'b0}};
    end else if (!ai_run) begin
      ai_acc_q <= {ACC_W{1'b0}};
      ai_valid_a3 <= 1'b0;
    end else begin
      ai_valid_a3 <= ai_valid_a2;
      if (ai_valid_a2) begin
        ai_active_a3 <= ai_active_a2;
        ai_load_a3   <= ai_load_a2;
        ai_full_a3   <= ai_full_a2;
        ai_preset_a3 <= ai_preset_a2;
        ai_angle_a3  <= ai_angle_a2;
        ai_slot_a3   <= ai_slot_a2;
        if (ai_measure_a2) begin
          ai_acc_q <= (ai_first_a2 ? {ACC_W{1'b0}} : ai_acc_q) + (ai_upper_a2 ? ai_unwrap_wide : -ai_unwrap_wide);
        end
      end
    end
  end

  // scale the slope to a frequency correction
  reg signed [PROD_W-1:0] ai_prod_a4;
  reg ai_valid_a4;
  reg ai_active_a4;
  reg ai_load_a4;
  reg ai_full_a4;
  reg ai_preset_a4;
  reg [SLOT_W-1:0] ai_slot_a4;
  wire signed [PROD_W-1:0] ai_acc_wide;
  wire signed [PROD_W-1:0] ai_phase_wide;

  assign ai_acc_wide   = {{(PROD_W - ACC_W) {ai_acc_q[ACC_W-1]}}, ai_acc_q};
  assign ai_phase_wide = {{(PROD_W - 17) {ai_angle_a3[15]}}, ai_angle_a3, 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ai_prod_a4   <= {PROD_W{1'b0}};
      ai_valid_a4  <= 1'b0;
      ai_active_a4 <= 1'b0;
      ai_load_a4   <= 1'b0;
      ai_full_a4   <= 1'b0;
      ai_preset_a4 <= 1'b0;
      ai_slot_a4   <= {SLOT_W{1'b0}};
    end else if (!ai_run) begin
      ai_prod_a4  <= {PROD_W{1'b0}};
      ai_valid_a4 <= 1'b0;
    end else begin
      ai_valid_a4 <= ai_valid_a3;
      if (ai_valid_a3) begin
        // The preset carries twice the phasor angle, the offset in samples that turns it to zero.
        ai_prod_a4   <= ai_load_a3 ? ai_acc_wide * SCALE : ai_preset_a3 ? ai_phase_wide : {PROD_W{1'b0}};
        ai_active_a4 <= ai_active_a3;
        ai_load_a4 <= ai_load_a3;
        ai_full_a4 <= ai_full_a3;
        ai_preset_a4 <= ai_preset_a3;
        ai_slot_a4 <= ai_slot_a3;
      end
    end
  end

  // write the entry and decide the handover
  reg [ENTRY_W-1:0] ai_ring_q[0:ZM_TR_AID_SLOTS-1];
  wire signed [PROD_W-1:0] ai_limit;
  wire ai_small;
  integer slot;

  assign ai_limit = {
    {(PROD_W - 8 - ZM_TR_AID_THR_SHIFT) {1'b0}}, ai_threshold, {ZM_TR_AID_THR_SHIFT{1'b0}}
  };
  assign ai_small = (ai_prod_a4 < ai_limit) && (ai_prod_a4 > -ai_limit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ai_last_q <= 1'b0;
      for (slot = 0; slot < ZM_TR_AID_SLOTS; slot = slot + 1) begin
        ai_ring_q[slot] <= {ENTRY_W{1'b0}};
      end
    end else if (!ai_run) begin
      ai_last_q <= 1'b0;
      for (slot = 0; slot < ZM_TR_AID_SLOTS; slot = slot + 1) begin
        ai_ring_q[slot] <= {ENTRY_W{1'b0}};
      end
    end else if (ai_valid_a4) begin
      ai_ring_q[ai_slot_a4] <= {ai_active_a4, ai_load_a4, ai_preset_a4, ai_prod_a4};
      if (ai_load_a4) begin
        ai_last_q <= ai_full_a4 || ai_small;
      end
    end
  end

  genvar index;
  generate
    for (index = 0; index < ZM_TR_AID_SLOTS; index = index + 1) begin : g_ring
      assign ai_ring[index*ENTRY_W+:ENTRY_W] = ai_ring_q[index];
    end
  endgenerate

endmodule
