// Quarter-turn rotation

module zm_foe_quarter #(
    parameter ZM_SW = 12
) (
    qt_in_i,
    qt_in_q,
    qt_turns,
    qt_out_i,
    qt_out_q
);

  localparam [ZM_SW-1:0] MOST_NEGATIVE = {1'b1, {(ZM_SW - 1) {1'b0}}};
  localparam [ZM_SW-1:0] MOST_POSITIVE = {1'b0, {(ZM_SW - 1) {1'b1}}};

  input wire [ZM_SW-1:0] qt_in_i;
  input wire [ZM_SW-1:0] qt_in_q;
  input wire [1:0] qt_turns;
  output reg [ZM_SW-1:0] qt_out_i;
  output reg [ZM_SW-1:0] qt_out_q;

  wire [ZM_SW-1:0] qt_neg_i;
  wire [ZM_SW-1:0] qt_neg_q;

  // negate with saturation
  assign qt_neg_i = (qt_in_i == MOST_NEGATIVE) ? MOST_POSITIVE : (~qt_in_i + 1'b1);
  assign qt_neg_q = (qt_in_q == MOST_NEGATIVE) ? MOST_POSITIVE : (~qt_in_q + 1'b1);

  // multiply by (-j)^turns
  always @(*) begin
    case (qt_turns)
      2'd1: begin
        qt_out_i = qt_in_q;
        qt_out_q = qt_neg_i;
      end
      2'd2: begin
        qt_out_i = qt_neg_i;
        qt_out_q = qt_neg_q;
      end
      2'd3: begin
        qt_out_i = qt_neg_q;
        qt_out_q = qt_in_i;
      end
      default: begin
        qt_out_i = qt_in_i;
        qt_out_q = qt_in_q;
      end
    endcase
  end

endmodule
