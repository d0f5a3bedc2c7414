// Demapper checker

module zm_demap_chk #(
    parameter int P = 8
) (
    input logic clk,
    input logic rst_n,
    input logic cp_valid,
    input logic cp_tok,
    input logic cp_sof,
    input logic [3:0] seq_state,
    input logic llr_valid,
    input logic llr_sof,
    input logic [2*P*4*6-1:0] llr_data,
    input logic dm_tok,
    input logic rc_start,
    input logic rc_busy_x,
    input logic rc_busy_y,
    input logic [23:0] sigma_x,
    input logic [23:0] sigma_y,
    input logic [15:0] recip_x,
    input logic [15:0] recip_y
);

  `include "zm_params.vh"

  localparam int LAT = 4;
  localparam logic [23:0] SIGMA_INIT = 24'd16384;
  localparam logic [15:0] RECIP_INIT = 16'd16384;

  logic [2:0] history;

  // the past values are defined only once LAT clocks have passed since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) history <= '0;
    else if (history != 3'(LAT)) history <= history + 1'b1;
  end

  function automatic logic any_out_of_range(logic [2*P*4*6-1:0] data);
    for (int k = 0; k < 2 * P * 4; k++) begin
      if (data[k*6+:6] == 6'b100000) return 1'b1;
    end
    return 1'b0;
  endfunction

  // output beats follow locked input beats at the stated latency
  a_valid_locked :
  assert property (@(posedge clk) disable iff (!rst_n) (history == 3'(LAT)) |-> llr_valid == $past(
      cp_valid && seq_state == ZM_SEQ_LOCKED, LAT
  ));

  a_sof :
  assert property (@(posedge clk) disable iff (!rst_n)
      (history == 3'(LAT)) |-> llr_sof == (llr_valid && $past(
      cp_sof, LAT
  )));

  a_token :
  assert property (@(posedge clk) disable iff (!rst_n) (history == 3'(LAT)) |-> dm_tok == $past(
      cp_valid && cp_tok, LAT
  ));

  // LLRs stay within +/-31
  a_llr_range :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid |-> !any_out_of_range(llr_data));

  // the reciprocal is idle at every start
  a_recip_free :
  assert property (@(posedge clk) disable iff (!rst_n) rc_start |-> !rc_busy_x && !rc_busy_y);

  // every clock outside DD and LOCKED returns the estimate to its initial value
  a_estimate_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_state != ZM_SEQ_DD && seq_state != ZM_SEQ_LOCKED |=>
      sigma_x == SIGMA_INIT && sigma_y == SIGMA_INIT && recip_x == RECIP_INIT && recip_y == RECIP_INIT);

endmodule

bind zm_demap zm_demap_chk #(
    .P(P)
) u_demap_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cp_valid(cp_valid),
    .cp_tok(cp_tag[0]),
    .cp_sof(cp_tag[5]),
    .seq_state(seq_state),
    .llr_valid(llr_valid),
    .llr_sof(llr_sof),
    .llr_data(llr_data),
    .dm_tok(dm_tok),
    .rc_start(dm_rc_start_q),
    .rc_busy_x(dm_rc_busy_x),
    .rc_busy_y(dm_rc_busy_y),
    .sigma_x(dm_sigma_x_q),
    .sigma_y(dm_sigma_y_q),
    .recip_x(dm_recip_x_q),
    .recip_y(dm_recip_y_q)
);
