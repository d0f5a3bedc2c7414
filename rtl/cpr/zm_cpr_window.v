// Sliding window and phase decision

module zm_cpr_window #(
    parameter P = 8,
    parameter NPHASES = 32,
    parameter SIDE_W = 1
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         wn_clear,
    input  wire [                  3:0] wn_half,
    input  wire                         wn_valid,
    input  wire [     P*NPHASES*15-1:0] wn_dist_x,
    input  wire [     P*NPHASES*15-1:0] wn_dist_y,
    input  wire [                  6:0] wn_nphase,
    input  wire [           SIDE_W-1:0] wn_side,
    output wire                         wn_out_valid,
    output wire [P*$clog2(NPHASES)-1:0] wn_index_x,
    output wire [P*$clog2(NPHASES)-1:0] wn_index_y,
    output wire [           SIDE_W-1:0] wn_out_side
);

  `include "zm_params.vh"

  localparam DIST_W = 15;
  localparam SUM_W = 20;
  localparam IDX_W = $clog2(NPHASES);
  localparam NPH_W = 7;
  localparam HALF_MAX = 15;
  localparam PREFIX_LAT = (ZM_LANE_W + 1) / 2;
  localparam ARGMIN_LAT = (IDX_W + 1) / 2;
  localparam HB = (HALF_MAX + P) / P;
  localparam SLOTS = 2 * HB + 1;
  localparam BEAT_W = NPH_W + SIDE_W;
  localparam OUT_LAT = 2 + ARGMIN_LAT;
  localparam integer GRID_MASK_I = NPHASES - 1;
  localparam [NPH_W+IDX_W-1:0] GRID_MASK = GRID_MASK_I[NPH_W+IDX_W-1:0];

  reg [3:0] wn_half_q;
  reg [PREFIX_LAT-1:0] wn_pre_valid_q;
  reg [BEAT_W-1:0] wn_pre_beat_q[0:PREFIX_LAT-1];
  reg [SLOTS-1:0] wn_slot_beat_q;
  reg [SLOTS-1:0] wn_slot_live_q;
  reg [BEAT_W-1:0] wn_slot_side_q[0:HB];
  reg wn_shift_q;
  reg [OUT_LAT-1:0] wn_out_valid_q;
  reg [SIDE_W-1:0] wn_out_side_q[0:OUT_LAT-1];
  reg [NPHASES-1:0] wn_mask_s1;
  reg [NPHASES-1:0] wn_mask_s2;
  wire [NPH_W-1:0] wn_centre_nphase;
  integer stage;
  integer slot;

  // hold the window half-length, 0 counts as 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wn_half_q <= 4'd1;
    end else begin
      wn_half_q <= (wn_half == 4'd0) ? 4'd1 : wn_half;
    end
  end

  // follow the beat through the prefix sum
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wn_pre_valid_q <= {PREFIX_LAT{1'b0}};
    end else begin
      wn_pre_valid_q[0] <= wn_valid;
      for (stage = 1; stage < PREFIX_LAT; stage = stage + 1) begin
        wn_pre_valid_q[stage] <= wn_pre_valid_q[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    wn_pre_beat_q[0] <= {wn_nphase, wn_side};
    for (stage = 1; stage < PREFIX_LAT; stage = stage + 1) begin
      wn_pre_beat_q[stage] <= wn_pre_beat_q[stage-1];
    end
  end

  // track which history slots hold beats and which are counted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wn_slot_beat_q <= {SLOTS{1'b0}};
      wn_slot_live_q <= {SLOTS{1'b0}};
      wn_shift_q <= 1'b0;
    end else begin
      wn_shift_q <= wn_pre_valid_q[PREFIX_LAT-1];
      if (wn_pre_valid_q[PREFIX_LAT-1]) begin
        wn_slot_beat_q <= {wn_slot_beat_q[SLOTS-2:0], 1'b1};
        wn_slot_live_q <= wn_clear ? {SLOTS{1'b0}} : {wn_slot_live_q[SLOTS-2:0], 1'b1};
      end else if (wn_clear) begin
        wn_slot_live_q <= {SLOTS{1'b0}};
      end
    end
  end

  // keep the beat fields up to the centre slot
  always @(posedge clk) begin
    if (wn_pre_valid_q[PREFIX_LAT-1]) begin
      wn_slot_side_q[0] <= wn_pre_beat_q[PREFIX_LAT-1];
      for (slot = 1; slot <= HB; slot = slot + 1) begin
        wn_slot_side_q[slot] <= wn_slot_side_q[slot-1];
      end
    end
  end

  assign wn_centre_nphase = wn_slot_side_q[HB][SIDE_W+:NPH_W];

  // keep the phases of the centre beat's subset
  always @(posedge clk) begin
    wn_mask_s1 <= phase_mask(wn_centre_nphase);
    wn_mask_s2 <= wn_mask_s1;
  end

  // carry the valid and side beside the decision
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wn_out_valid_q <= {OUT_LAT{1'b0}};
    end else begin
      wn_out_valid_q <= {wn_out_valid_q[OUT_LAT-2:0], wn_shift_q & wn_slot_beat_q[HB]};
    end
  end

  always @(posedge clk) begin
    wn_out_side_q[0] <= wn_slot_side_q[HB][SIDE_W-1:0];
    for (stage = 1; stage < OUT_LAT; stage = stage + 1) begin
      wn_out_side_q[stage] <= wn_out_side_q[stage-1];
    end
  end

  assign wn_out_valid = wn_out_valid_q[OUT_LAT-1];
  assign wn_out_side  = wn_out_side_q[OUT_LAT-1];

  genvar pol;
  genvar phase;
  genvar lane;
  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
      wire [P*NPHASES*DIST_W-1:0] wn_dist = (pol == 0) ? wn_dist_x : wn_dist_y;
      wire [ P*NPHASES*SUM_W-1:0] wn_window_s2;

      for (phase = 0; phase < NPHASES; phase = phase + 1) begin : g_phase
        wire [P*DIST_W-1:0] wn_lanes;
        wire [ P*SUM_W-1:0] wn_window;

        for (lane = 0; lane < P; lane = lane + 1) begin : g_gather
          assign wn_lanes[lane*DIST_W+:DIST_W] = wn_dist[(lane*NPHASES+phase)*DIST_W+:DIST_W];
          assign wn_window_s2[(lane*NPHASES+phase)*SUM_W+:SUM_W] = wn_window[lane*SUM_W+:SUM_W];
        end

        // window sum of every lane
        zm_cpr_window_phase #(
            .P (P),
            .HB(HB)
        ) u_phase (
            .clk(clk),
            .rst_n(rst_n),
            .wn_clear(wn_clear),
            .wn_shift(wn_pre_valid_q[PREFIX_LAT-1]),
            .wn_half(wn_half_q),
            .wn_live(wn_slot_live_q),
            .wn_dist(wn_lanes),
            .wn_window(wn_window)
        );
      end

      for (lane = 0; lane < P; lane = lane + 1) begin : g_decide
        wire [IDX_W-1:0] wn_index;

        // smallest window sum of the subset
        zm_cpr_argmin #(
            .NPHASES(NPHASES),
            .WIDTH  (SUM_W)
        ) u_argmin (
            .clk(clk),
            .am_sum(wn_window_s2[lane*NPHASES*SUM_W+:NPHASES*SUM_W]),
            .am_mask(wn_mask_s2),
            .am_index(wn_index)
        );

        if (pol == 0) begin : g_x
          assign wn_index_x[lane*IDX_W+:IDX_W] = wn_index;
        end else begin : g_y
          assign wn_index_y[lane*IDX_W+:IDX_W] = wn_index;
        end
      end
    end
  endgenerate

  function automatic [NPHASES-1:0] phase_mask;
    input [NPH_W-1:0] count;
    integer i;
    reg [NPH_W+IDX_W-1:0] product;
    begin
      for (i = 0; i < NPHASES; i = i + 1) begin
        product = i[IDX_W-1:0] * count;
        phase_mask[i] = ((product & GRID_MASK) == {(NPH_W + IDX_W) {1'b0}});
      end
    end
  endfunction

endmodule
