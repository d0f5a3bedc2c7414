// Multicycle integer square root

module zm_mon_sqrt #(
    parameter RAD_W = 38,
    parameter OUT_W = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             sq_start,
    input  wire [RAD_W-1:0] sq_din,
    output reg              sq_busy,
    output reg              sq_done,
    output reg  [OUT_W-1:0] sq_dout
);

  localparam ROOT_W = RAD_W / 2;
  localparam REM_W = ROOT_W + 2;
  localparam HELD_W = ROOT_W;
  localparam COUNT_W = $clog2(ROOT_W + 1);

  reg [RAD_W-1:0] sq_rad_q;
  reg [HELD_W-1:0] sq_rem_q;
  reg [ROOT_W-1:0] sq_root_q;
  reg [COUNT_W-1:0] sq_count_q;

  wire [REM_W-1:0] sq_shifted;
  wire [REM_W-1:0] sq_trial;
  wire sq_fits;
  wire [ROOT_W-1:0] sq_root_next;
  wire [REM_W-1:0] sq_rem_next;

  // bring down the next two radicand bits and try the next root bit
  assign sq_shifted = {sq_rem_q, sq_rad_q[RAD_W-1:RAD_W-2]};
  assign sq_trial = {sq_root_q, 2'b01};
  assign sq_fits = (sq_shifted >= sq_trial);
  assign sq_root_next = {sq_root_q[ROOT_W-2:0], sq_fits};
  assign sq_rem_next = sq_fits ? (sq_shifted - sq_trial) : sq_shifted;

  // Before the last step the remainder is at most twice the partial root,
  // so it fits in ROOT_W bits. The last remainder is not kept.
  wire sq_rem_unused = ^sq_rem_next[REM_W-1:HELD_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_rad_q <= {RAD_W{1'b0}};
      sq_rem_q <= {HELD_W{1'b0}};
      sq_root_q <= {ROOT_W{1'b0}};
      sq_count_q <= {COUNT_W{1'b0}};
      sq_busy <= 1'b0;
      sq_done <= 1'b0;
      sq_dout <= {OUT_W{1'b0}};
    end else begin
      sq_done <= 1'b0;

      // accept a new radicand
      if (sq_start && !sq_busy) begin
        sq_rad_q <= sq_din;
        sq_rem_q <= {HELD_W{1'b0}};
        sq_root_q <= {ROOT_W{1'b0}};
        sq_count_q <= ROOT_W[COUNT_W-1:0];
        sq_busy <= 1'b1;
      end else if (sq_busy) begin
        // one restoring step
        sq_rad_q   <= {sq_rad_q[RAD_W-3:0], 2'b00};
        sq_rem_q   <= sq_rem_next[HELD_W-1:0];
        sq_root_q  <= sq_root_next;
        sq_count_q <= sq_count_q - 1'b1;

        // saturate and finish on the last step
        if (sq_count_q == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
          sq_busy <= 1'b0;
          sq_done <= 1'b1;
          sq_dout <= (|(sq_root_next >> OUT_W)) ? {OUT_W{1'b1}} : sq_root_next[OUT_W-1:0];
        end
      end
    end
  end

endmodule
