// Quarter-turn rotation

module zm_cpr_quarter #(
    parameter WIDTH = 12
) (
    input  wire [WIDTH-1:0] qr_in_i,
    input  wire [WIDTH-1:0] qr_in_q,
    input  wire [      1:0] qr_turns,
    output reg  [WIDTH-1:0] qr_out_i,
    output reg  [WIDTH-1:0] qr_out_q
);

  localparam [WIDTH-1:0] MOST_NEGATIVE = {1'b1, {(WIDTH - 1) {1'b0}}};
  localparam [WIDTH-1:0] MOST_POSITIVE = {1'b0, {(WIDTH - 1) {1'b1}}};

  wire [WIDTH-1:0] qr_neg_i;
  wire [WIDTH-1:0] qr_neg_q;

  // negate with saturation
  assign qr_neg_i = (qr_in_i == MOST_NEGATIVE) ? MOST_POSITIVE : (~qr_in_i + 1'b1);
  assign qr_neg_q = (qr_in_q == MOST_NEGATIVE) ? MOST_POSITIVE : (~qr_in_q + 1'b1);

  // multiply by (-j)^turns
  always @(*) begin
    case (qr_turns)
      2'd1: begin
        qr_out_i = qr_in_q;
        qr_out_q = qr_neg_i;
      end
      2'd2: begin
        qr_out_i = qr_neg_i;
        qr_out_q = qr_neg_q;
      end
      2'd3: begin
        qr_out_i = qr_neg_q;
        qr_out_q = qr_in_i;
      end
      default: begin
        qr_out_i = qr_in_i;
        qr_out_q = qr_in_q;
      end
    endcase
  end

endmodule
