// Reciprocal checker

module zm_recip_chk #(
    parameter int FRAC = 32
) (
    input logic clk,
    input logic rst_n,
    input logic rc_start,
    input logic rc_busy,
    input logic rc_done
);

  // done ends a busy period
  a_done_after_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rc_done |-> $past(rc_busy) && !rc_busy);

  // busy lasts the stated number of clocks
  a_busy_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rc_start && !rc_busy) |=> rc_busy [* (FRAC + 1)] ##1 rc_done);

endmodule

bind zm_recip zm_recip_chk #(
    .FRAC(FRAC)
) u_recip_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .rc_start(rc_start),
    .rc_busy (rc_busy),
    .rc_done (rc_done)
);
