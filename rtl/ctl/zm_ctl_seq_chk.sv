// Sequencer checker

module zm_ctl_seq_chk #(
    parameter int SEQ_W = 4,
    parameter int TO_W  = 16
) (
    input logic             clk,
    input logic             rst_n,
    input logic             sq_enable,
    input logic             sq_enter,
    input logic [ TO_W-1:0] sq_timeout_q,
    input logic [SEQ_W-1:0] seq_state,
    input logic             seq_clear,
    input logic             seq_reseed,
    input logic             sq_locked_enter,
    input logic             sq_watchdog_q,
    input logic             sq_cause_valid,
    input logic [      3:0] sq_cause
);

  localparam logic [SEQ_W-1:0] IDLE = 0;
  localparam logic [SEQ_W-1:0] WAIT = 1;
  localparam logic [SEQ_W-1:0] CMA = 2;
  localparam logic [SEQ_W-1:0] FRAME = 3;
  localparam logic [SEQ_W-1:0] FOE = 4;
  localparam logic [SEQ_W-1:0] CPR = 5;
  localparam logic [SEQ_W-1:0] RDE = 6;
  localparam logic [SEQ_W-1:0] DD = 7;
  localparam logic [SEQ_W-1:0] LOCKED = 8;

  // legal encodings and pulses
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) seq_state <= LOCKED);

  a_clear_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n) seq_clear |-> seq_state == WAIT);

  a_reseed_in_cma :
  assert property (@(posedge clk) disable iff (!rst_n) seq_reseed |-> seq_state == CMA);

  a_locked_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_locked_enter |-> seq_state == LOCKED && $past(
      seq_state
  ) == DD);

  a_idle_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !sq_enable |=> seq_state == IDLE);

  // every change is an allowed step or a restart
  a_step_legal :
  assert property (@(posedge clk) disable iff (!rst_n) seq_state != $past(
      seq_state
  ) |-> (seq_state == IDLE) || (seq_state == WAIT) || (seq_state == CMA && ($past(
      seq_state
  ) == WAIT || seq_reseed)) || (seq_state == FRAME && $past(
      seq_state
  ) >= CMA) || (seq_state == FOE && $past(
      seq_state
  ) == FRAME) || (seq_state == CPR && $past(
      seq_state
  ) == FOE) || (seq_state == RDE && $past(
      seq_state
  ) == CPR) || (seq_state == DD && ($past(
      seq_state
  ) == CPR || $past(
      seq_state
  ) == RDE)) || (seq_state == LOCKED && $past(
      seq_state
  ) == DD));

  // clocks in the current state and whether its timeout moved
  int unsigned dwell_q;
  logic moved_q;
  logic [TO_W-1:0] entry_to_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dwell_q <= 0;
      moved_q <= 1'b1;
      entry_to_q <= '0;
    end else if (sq_enter) begin
      dwell_q <= 0;
      moved_q <= 1'b0;
      entry_to_q <= '0;
    end else begin
      dwell_q <= dwell_q + 1;
      if (dwell_q == 1) entry_to_q <= sq_timeout_q;
      else if (dwell_q > 1 && sq_timeout_q != entry_to_q) moved_q <= 1'b1;
    end
  end

  // progress bound of every timed state
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_state >= WAIT && seq_state <= DD && !moved_q && dwell_q > 1 && entry_to_q != '0 |->
      dwell_q < 256 * entry_to_q);

  // watchdog ends any state after WAIT
  a_watchdog_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_watchdog_q && seq_state > WAIT |=> seq_state == WAIT || seq_state == IDLE);

  // every restart records a cause that matches its target
  a_restart_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) (seq_clear && $past(
      seq_state
  ) != IDLE) || seq_reseed || (seq_state == FRAME && $past(
      seq_state
  ) > FRAME) |-> sq_cause_valid);

  a_cause_matches_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      sq_cause_valid |-> ((sq_cause inside {4'd1, 4'd2, 4'd7, 4'd8}) && seq_state == WAIT) ||
      (sq_cause == 4'd6 && seq_state == CMA) ||
      ((sq_cause inside {4'd3, 4'd4, 4'd5}) && seq_state == FRAME));

  c_locked :
  cover property (@(posedge clk) disable iff (!rst_n) sq_locked_enter);
  c_reseed :
  cover property (@(posedge clk) disable iff (!rst_n) seq_reseed);

endmodule

bind zm_ctl_seq zm_ctl_seq_chk #(
    .SEQ_W(SEQ_W),
    .TO_W (TO_W)
) u_seq_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .sq_enable      (sq_enable),
    .sq_enter       (sq_enter),
    .sq_timeout_q   (sq_timeout_q),
    .seq_state      (seq_state),
    .seq_clear      (seq_clear),
    .seq_reseed     (seq_reseed),
    .sq_locked_enter(sq_locked_enter),
    .sq_watchdog_q  (sq_watchdog_q),
    .sq_cause_valid (sq_cause_valid),
    .sq_cause       (sq_cause)
);
