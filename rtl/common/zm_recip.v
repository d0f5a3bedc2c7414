// Multicycle reciprocal

module zm_recip #(
    parameter IN_W  = 24,
    parameter OUT_W = 16,
    parameter FRAC  = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             rc_start,
    input  wire [ IN_W-1:0] rc_din,
    output reg              rc_busy,
    output reg              rc_done,
    output reg  [OUT_W-1:0] rc_dout
);

  localparam QUOT_W = FRAC + 1;
  localparam COUNT_W = $clog2(QUOT_W + 1);

  reg [IN_W-1:0] rc_divisor_q;
  reg [IN_W:0] rc_rem_q;
  reg [QUOT_W-2:0] rc_quot_q;
  reg [COUNT_W-1:0] rc_count_q;
  reg rc_first_q;

  wire [IN_W+1:0] rc_trial;
  wire [IN_W:0] rc_less;
  wire rc_fits;
  wire [QUOT_W-1:0] rc_quot_next;

  // shift in the next dividend bit: one, then zeros
  assign rc_trial = {rc_rem_q, rc_first_q};
  assign rc_fits = rc_trial >= {2'b00, rc_divisor_q};
  assign rc_less = rc_trial[IN_W:0] - {1'b0, rc_divisor_q};
  assign rc_quot_next = {rc_quot_q[QUOT_W-2:0], rc_fits};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_divisor_q <= {IN_W{1'b0}};
      rc_rem_q <= {(IN_W + 1) {1'b0}};
      rc_quot_q <= {(QUOT_W - 1) {1'b0}};
      rc_count_q <= {COUNT_W{1'b0}};
      rc_first_q <= 1'b0;
      rc_busy <= 1'b0;
      rc_done <= 1'b0;
      rc_dout <= {OUT_W{1'b0}};
    end else begin
      rc_done <= 1'b0;

      // accept a new divisor
      if (rc_start && !rc_busy) begin
        rc_divisor_q <= rc_din;
        rc_rem_q <= {(IN_W + 1) {1'b0}};
        rc_quot_q <= {(QUOT_W - 1) {1'b0}};
        rc_count_q <= QUOT_W[COUNT_W-1:0];
        rc_first_q <= 1'b1;
        rc_busy <= 1'b1;
      end else if (rc_busy) begin
        // one restoring step
        rc_rem_q   <= rc_fits ? rc_less[IN_W:0] : rc_trial[IN_W:0];
        rc_quot_q  <= rc_quot_next[QUOT_W-2:0];
        rc_count_q <= rc_count_q - 1'b1;
        rc_first_q <= 1'b0;

        // saturate and finish on the last step
        if (rc_count_q == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
          rc_busy <= 1'b0;
          rc_done <= 1'b1;
          rc_dout <= (|(rc_quot_next >> OUT_W)) ? {OUT_W{1'b1}} : rc_quot_next[OUT_W-1:0];
        end
      end
    end
  end

endmodule
