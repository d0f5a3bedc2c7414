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
  localparam SPAN = SLOTS * P;
  localparam CENTRE = HB * P;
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
  genvar hslot;
  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
      wire [P*NPHASES*DIST_W-1:0] wn_dist = (pol == 0) ? wn_dist_x : wn_dist_y;
      wire [ P*NPHASES*SUM_W-1:0] wn_window_s2;

      for (phase = 0; phase < NPHASES; phase = phase + 1) begin : g_phase
        wire [P*SUM_W-1:0] wn_lanes;
        wire [P*SUM_W-1:0] wn_prefix;
        wire [SUM_W-1:0] wn_total;
        reg [SUM_W-1:0] wn_acc_q;
        reg [P*SUM_W-1:0] wn_hist_q[0:SLOTS-1];
        wire [SPAN*SUM_W-1:0] wn_span;

        for (lane = 0; lane < P; lane = lane + 1) begin : g_gather
          assign wn_lanes[lane*SUM_W+:SUM_W] = {
            {(SUM_W - DIST_W) {1'b0}}, wn_dist[(lane*NPHASES+phase)*DIST_W+:DIST_W]
          };
        end

        // prefix over the lanes of the beat
        zm_cpr_prefix #(
            .P(P),
            .WIDTH(SUM_W)
        ) u_prefix (
            .clk(clk),
            .pf_in(wn_lanes),
            .pf_out(wn_prefix)
        );

        assign wn_total = wn_prefix[(P-1)*SUM_W+:SUM_W];

        // running sum carried across beats, modulo 2^20
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            wn_acc_q <= {SUM_W{1'b0}};
          end else if (wn_clear) begin
            wn_acc_q <= {SUM_W{1'b0}};
          end else if (wn_pre_valid_q[PREFIX_LAT-1]) begin
            wn_acc_q <= wn_acc_q + wn_total;
          end
        end

        // shift the cumulative sums into the history
        always @(posedge clk) begin
          if (wn_pre_valid_q[PREFIX_LAT-1]) begin
            wn_hist_q[0] <= add_base(wn_prefix, wn_acc_q);
            for (slot = 1; slot < SLOTS; slot = slot + 1) begin
              wn_hist_q[slot] <= wn_hist_q[slot-1];
            end
          end
        end

        // lay the history out oldest first, zero where not counted
        for (hslot = 0; hslot < SLOTS; hslot = hslot + 1) begin : g_span
          assign wn_span[(SLOTS-1-hslot)*P*SUM_W+:P*SUM_W] =
              wn_slot_live_q[hslot] ? wn_hist_q[hslot] : {P * SUM_W{1'b0}};
        end

        for (lane = 0; lane < P; lane = lane + 1) begin : g_lane
          reg [SUM_W-1:0] wn_high_s1;
          reg [SUM_W-1:0] wn_low_s1;
          reg [SUM_W-1:0] wn_window_q;
          integer half;

          // pick the window ends for this lane
          // Each half-length is a constant slice, so the pick is a 15-way
          // word mux and not a shifter over the whole span.
          always @(posedge clk) begin
            wn_high_s1 <= wn_span[(CENTRE+lane+1)*SUM_W+:SUM_W];
            wn_low_s1  <= wn_span[(CENTRE+lane-2)*SUM_W+:SUM_W];
            for (half = 2; half <= HALF_MAX; half = half + 1) begin
              if (wn_half_q == half[3:0]) begin
                wn_high_s1 <= wn_span[(CENTRE+lane+half)*SUM_W+:SUM_W];
                wn_low_s1  <= wn_span[(CENTRE+lane-half-1)*SUM_W+:SUM_W];
              end
            end
          end

          // difference of the cumulative sums
          always @(posedge clk) begin
            wn_window_q <= wn_high_s1 - wn_low_s1;
          end

          assign wn_window_s2[(lane*NPHASES+phase)*SUM_W+:SUM_W] = wn_window_q;
        end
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

  function automatic [P*SUM_W-1:0] add_base;
    input [P*SUM_W-1:0] prefix;
    input [SUM_W-1:0] base;
    integer k;
    begin
      for (k = 0; k < P; k = k + 1) begin
        add_base[k*SUM_W+:SUM_W] = prefix[k*SUM_W+:SUM_W] + base;
      end
    end
  endfunction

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
