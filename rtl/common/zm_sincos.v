// Table sine and cosine

module zm_sincos (
    input  wire        clk,
    input  wire [ 9:0] sc_phase,
    output reg  [11:0] sc_cos,
    output reg  [11:0] sc_sin
);

  `include "zm_sincos_table.vh"

  localparam QUARTER = 9'd256;

  wire [9:0] sc_cos_phase_s0;
  reg [10:0] sc_sin_mag_s1;
  reg [10:0] sc_cos_mag_s1;
  reg sc_sin_neg_s1;
  reg sc_cos_neg_s1;

  assign sc_cos_phase_s0 = sc_phase + 10'd256;

  // look up both magnitudes
  always @(posedge clk) begin
    sc_sin_mag_s1 <= zm_sincos_quarter(
        sc_phase[8] ? (QUARTER - {1'b0, sc_phase[7:0]}) : {1'b0, sc_phase[7:0]}
    );
    sc_cos_mag_s1 <= zm_sincos_quarter(
        sc_cos_phase_s0[8] ? (QUARTER - {1'b0, sc_cos_phase_s0[7:0]}) : {1'b0, sc_cos_phase_s0[7:0]}
    );
    sc_sin_neg_s1 <= sc_phase[9];
    sc_cos_neg_s1 <= sc_cos_phase_s0[9];
  end

  // apply the half-turn sign
  always @(posedge clk) begin
    sc_sin <= sc_sin_neg_s1 ? -{1'b0, sc_sin_mag_s1} : {1'b0, sc_sin_mag_s1};
    sc_cos <= sc_cos_neg_s1 ? -{1'b0, sc_cos_mag_s1} : {1'b0, sc_cos_mag_s1};
  end

endmodule
