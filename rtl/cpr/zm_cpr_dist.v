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

  reg [ZM_CMUL_LAT-1:0] ds_format_q;

  // follow the format through the multiplier
  always @(posedge clk) begin
    ds_format_q <= {ds_format_q[ZM_CMUL_LAT-2:0], ds_format};
  end

  // Each lane and test phase is its own module, so that synthesis maps one
  // module per test phase and not one module for the whole grid.
  genvar phase;
  genvar lane;
  generate
    for (phase = 0; phase < NPHASES; phase = phase + 1) begin : g_phase
      for (lane = 0; lane < P; lane = lane + 1) begin : g_lane
        zm_cpr_dist_lane #(
            .TEST_PHASE(phase * PHASE_STEP)
        ) u_lane (
            .clk(clk),
            .ds_i(ds_i[lane*ZM_SW+:ZM_SW]),
            .ds_q(ds_q[lane*ZM_SW+:ZM_SW]),
            .ds_format(ds_format_q[ZM_CMUL_LAT-1]),
            .ds_dist(ds_dist[(lane*NPHASES+phase)*DIST_W+:DIST_W])
        );
      end
    end
  endgenerate

endmodule
