// Window sums of one test phase

module zm_cpr_window_phase #(
    parameter P  = 8,
    parameter HB = 2
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            wn_clear,
    input  wire            wn_shift,
    input  wire [     3:0] wn_half,
    input  wire [  2*HB:0] wn_live,
    input  wire [P*15-1:0] wn_dist,
    output wire [P*20-1:0] wn_window
);

  `include "zm_params.vh"

  localparam DIST_W = 15;
  localparam SUM_W = 20;
  localparam HALF_MAX = 15;
  localparam SLOTS = 2 * HB + 1;
  localparam SPAN = SLOTS * P;
  localparam CENTRE = HB * P;

  wire [P*SUM_W-1:0] wn_lanes;
  wire [P*SUM_W-1:0] wn_prefix;
  wire [SUM_W-1:0] wn_total;
  reg [SUM_W-1:0] wn_acc_q;
  reg [P*SUM_W-1:0] wn_hist_q[0:SLOTS-1];
  wire [SPAN*SUM_W-1:0] wn_span;
  integer slot;

  genvar lane;
  genvar hslot;
  generate
    for (lane = 0; lane < P; lane = lane + 1) begin : g_gather
      assign wn_lanes[lane*SUM_W+:SUM_W] = {
        {(SUM_W - DIST_W) {1'b0}}, wn_dist[lane*DIST_W+:DIST_W]
      };
    end
  endgenerate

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
    end else if (wn_shift) begin
      wn_acc_q <= wn_acc_q + wn_total;
    end
  end

  // shift the cumulative sums into the history
  always @(posedge clk) begin
    if (wn_shift) begin
      wn_hist_q[0] <= add_base(wn_prefix, wn_acc_q);
      for (slot = 1; slot < SLOTS; slot = slot + 1) begin
        wn_hist_q[slot] <= wn_hist_q[slot-1];
      end
    end
  end

  // lay the history out oldest first, zero where not counted
  generate
    for (hslot = 0; hslot < SLOTS; hslot = hslot + 1) begin : g_span
      assign wn_span[(SLOTS-1-hslot)*P*SUM_W+:P*SUM_W] =
          wn_live[hslot] ? wn_hist_q[hslot] : {P * SUM_W{1'b0}};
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
          if (wn_half == half[3:0]) begin
            wn_high_s1 <= wn_span[(CENTRE+lane+half)*SUM_W+:SUM_W];
            wn_low_s1  <= wn_span[(CENTRE+lane-half-1)*SUM_W+:SUM_W];
          end
        end
      end

      // difference of the cumulative sums
      always @(posedge clk) begin
        wn_window_q <= wn_high_s1 - wn_low_s1;
      end

      assign wn_window[lane*SUM_W+:SUM_W] = wn_window_q;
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

endmodule
