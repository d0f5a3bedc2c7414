// Superframe measurement window

module zm_mon_span #(
    parameter SHIFT_W = 4
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               sp_valid,
    input  wire               sp_sof,
    input  wire               sp_clear,
    input  wire [SHIFT_W-1:0] sp_shift,
    output wire               sp_start,
    output wire               sp_close,
    output wire               sp_add,
    output wire [SHIFT_W-1:0] sp_close_shift
);

  localparam COUNT_W = (1 << SHIFT_W) + 1;

  reg sp_open_q;
  reg [COUNT_W-1:0] sp_count_q;
  reg [SHIFT_W-1:0] sp_shift_q;
  wire sp_open;
  wire sp_edge;
  wire sp_full;

  // A clear in the clock of a beat is taken before the beat.
  assign sp_open = sp_open_q && !sp_clear;
  assign sp_edge = sp_valid && sp_sof;
  assign sp_full = (sp_count_q == ({{(COUNT_W - 1) {1'b0}}, 1'b1} << sp_shift_q));

  assign sp_close = sp_edge && sp_open && sp_full;
  assign sp_start = sp_edge && (!sp_open || sp_full);
  assign sp_add = sp_valid && (sp_start || sp_open);
  assign sp_close_shift = sp_shift_q;

  // count the superframes of the open window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_open_q  <= 1'b0;
      sp_count_q <= {COUNT_W{1'b0}};
      sp_shift_q <= {SHIFT_W{1'b0}};
    end else if (sp_start) begin
      sp_open_q  <= 1'b1;
      sp_count_q <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      sp_shift_q <= sp_shift;
    end else if (sp_edge && sp_open) begin
      sp_count_q <= sp_count_q + 1'b1;
    end else if (sp_clear) begin
      sp_open_q <= 1'b0;
    end
  end

endmodule
