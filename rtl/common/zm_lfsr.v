// Parallel framing LFSR

module zm_lfsr #(
    parameter NBITS = 16
) (
    input  wire [     22:0] lfsr_state,
    output reg  [NBITS-1:0] lfsr_bits,
    output reg  [     22:0] lfsr_next
);

  localparam LFSR_MSB = 22;
  localparam LFSR_TAP = 17;

  reg [22:0] lfsr_work;
  integer step;

  // unroll x^23 + x^18 + 1, one output bit per step
  always @(*) begin
    lfsr_work = lfsr_state;
    lfsr_bits = {NBITS{1'b0}};
    for (step = 0; step < NBITS; step = step + 1) begin
      lfsr_bits[step] = lfsr_work[LFSR_MSB];
      lfsr_work = {lfsr_work[21:0], lfsr_work[LFSR_MSB] ^ lfsr_work[LFSR_TAP]};
    end
    lfsr_next = lfsr_work;
  end

endmodule
