// Test-phase distances

module zm_cpr_dist #(
    parameter P = 8,
    parameter NPHASES = 32
) (
    input  wire                    clk,
    input  wire [        P*12-1:0] ds_i,
    input  wire [        P*12-1:0] ds_q,
    input  wire                    ds_format,
    output wire [P*NPHASES*15-1:0] ds_dist
);

  `include "zm_params.vh"

  localparam DIST_W = 15;
  localparam PHASE_STEP = 256 / NPHASES;
  localparam HALF = NPHASES / 2;

  reg [ZM_CMUL_LAT-1:0] ds_format_q;

  // follow the format through the multiplier
  always @(posedge clk) begin
    ds_format_q <= {ds_format_q[ZM_CMUL_LAT-2:0], ds_format};
  end

  // Test phase i and its mirror NPHASES - i share one rotation module.
  // Phases 0 and NPHASES / 2 have no mirror on the grid, so their mirror
  // outputs go unused. Every lane and pair is its own module, so that
  // synthesis maps one module per pair and not one module for the whole
  // grid.
  genvar pair;
  genvar lane;
  generate
    for (lane = 0; lane < P; lane = lane + 1) begin : g_lane
      for (pair = 0; pair <= HALF; pair = pair + 1) begin : g_pair
        wire [ZM_SW-1:0] ds_rot_i;
        wire [ZM_SW-1:0] ds_rot_q;
        wire [ZM_SW-1:0] ds_mirror_i;
        wire [ZM_SW-1:0] ds_mirror_q;

        // rotate by phases i and NPHASES - i
        zm_cpr_dist_pair #(
            .TEST_PHASE(pair * PHASE_STEP)
        ) u_pair (
            .clk(clk),
            .ds_i(ds_i[lane*ZM_SW+:ZM_SW]),
            .ds_q(ds_q[lane*ZM_SW+:ZM_SW]),
            .ds_rot_i(ds_rot_i),
            .ds_rot_q(ds_rot_q),
            .ds_mirror_i(ds_mirror_i),
            .ds_mirror_q(ds_mirror_q)
        );

        zm_cpr_dist_lane u_dist (
            .clk(clk),
            .ds_rot_i(ds_rot_i),
            .ds_rot_q(ds_rot_q),
            .ds_format(ds_format_q[ZM_CMUL_LAT-1]),
            .ds_dist(ds_dist[(lane*NPHASES+pair)*DIST_W+:DIST_W])
        );

        if (pair > 0 && pair < HALF) begin : g_mirror
          zm_cpr_dist_lane u_mirror_dist (
              .clk(clk),
              .ds_rot_i(ds_mirror_i),
              .ds_rot_q(ds_mirror_q),
              .ds_format(ds_format_q[ZM_CMUL_LAT-1]),
              .ds_dist(ds_dist[(lane*NPHASES+NPHASES-pair)*DIST_W+:DIST_W])
          );
        end
      end
    end
  endgenerate

endmodule
