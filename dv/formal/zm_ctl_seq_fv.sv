// Sequencer progress proof

module zm_ctl_seq_fv #(
    parameter P = 4,
    parameter TO_W = 2,
    parameter TO_COUNT = 7,
    parameter VARY = 0
) (
    input wire clk,
    input wire rst_n,

    input wire                     sq_enable,
    input wire                     sq_restart,
    input wire [TO_COUNT*TO_W-1:0] sq_timeouts,
    input wire                     sq_fmt_16qam,

    input wire mo_los,
    input wire mo_watchdog,
    input wire mo_lol,
    input wire tr_lock,
    input wire ad_converged,
    input wire ad_singular,
    input wire ad_reseed_done,
    input wire sy_found,
    input wire sy_slip,
    input wire fo_coarse_done,
    input wire fo_lock,
    input wire cp_lock,
    input wire mo_lol_miss,
    input wire mo_lol_slip,
    input wire mo_evm_valid
);

  `include "zm_params.vh"

  localparam DWELL_W = TO_W + 8;

  wire [  ZM_SEQ_W-1:0] seq_state;
  wire                  seq_clear;
  wire                  seq_reseed;
  wire                  sq_cause_valid;
  wire [ZM_CAUSE_W-1:0] sq_cause;
  wire [  ZM_SEQ_W-1:0] sq_cause_state;
  wire                  sq_locked_enter;

  zm_ctl_seq #(
      .P       (P),
      .SEQ_W   (ZM_SEQ_W),
      .CAUSE_W (ZM_CAUSE_W),
      .TO_W    (TO_W),
      .TO_COUNT(TO_COUNT)
  ) u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .sq_enable      (sq_enable),
      .sq_restart     (sq_restart),
      .sq_timeouts    (sq_timeouts),
      .sq_fmt_16qam   (sq_fmt_16qam),
      .mo_los         (mo_los),
      .mo_watchdog    (mo_watchdog),
      .mo_lol         (mo_lol),
      .tr_lock        (tr_lock),
      .ad_converged   (ad_converged),
      .ad_singular    (ad_singular),
      .ad_reseed_done (ad_reseed_done),
      .sy_found       (sy_found),
      .sy_slip        (sy_slip),
      .fo_coarse_done (fo_coarse_done),
      .fo_lock        (fo_lock),
      .cp_lock        (cp_lock),
      .mo_lol_miss    (mo_lol_miss),
      .mo_lol_slip    (mo_lol_slip),
      .mo_evm_valid   (mo_evm_valid),
      .seq_state      (seq_state),
      .seq_clear      (seq_clear),
      .seq_reseed     (seq_reseed),
      .sq_cause_valid (sq_cause_valid),
      .sq_cause       (sq_cause),
      .sq_cause_state (sq_cause_state),
      .sq_locked_enter(sq_locked_enter)
  );

`ifdef FORMAL
  reg                      fv_init_q = 1'b1;
  reg  [TO_COUNT*TO_W-1:0] fv_timeouts_q;
  reg  [     ZM_SEQ_W-1:0] fv_state_q;
  reg  [      DWELL_W-1:0] fv_dwell_q;
  reg                      fv_watchdog_q;
  reg                      fv_enable_q;
  reg                      fv_stop_q;
  reg                      fv_live_q;
  reg  [         TO_W-1:0] fv_timeout_prev_q;
  wire                     fv_entry;
  wire                     fv_forward;
  wire [         TO_W-1:0] fv_timeout;
  wire [      DWELL_W-1:0] fv_bound;

  // start in reset with fixed, enabled timeouts
  always @(posedge clk) begin
    fv_init_q <= 1'b0;
    fv_timeouts_q <= sq_timeouts;
  end

  always @(*) begin
    if (fv_init_q) begin
      assume (!rst_n);
    end else if (VARY == 0) begin
      assume (sq_timeouts == fv_timeouts_q);
    end
  end

  genvar state;
  generate
    for (state = 0; state < TO_COUNT; state = state + 1) begin : g_timeout
      always @(*) begin
        assume (sq_timeouts[state*TO_W+:TO_W] != {TO_W{1'b0}});
      end
    end
  endgenerate

  // find state entries, including a restart into the same state
  assign fv_entry = fv_live_q && ((seq_state != fv_state_q) || seq_clear || seq_reseed);

  assign fv_forward = (seq_state == ZM_SEQ_IDLE) ||
      (fv_state_q == ZM_SEQ_IDLE && seq_state == ZM_SEQ_WAIT) ||
      (fv_state_q == ZM_SEQ_WAIT && seq_state == ZM_SEQ_CMA) ||
      (fv_state_q == ZM_SEQ_CMA && seq_state == ZM_SEQ_FRAME) ||
      (fv_state_q == ZM_SEQ_FRAME && seq_state == ZM_SEQ_FOE) ||
      (fv_state_q == ZM_SEQ_FOE && seq_state == ZM_SEQ_CPR) ||
      (fv_state_q == ZM_SEQ_CPR && seq_state == ZM_SEQ_RDE) ||
      (fv_state_q == ZM_SEQ_CPR && seq_state == ZM_SEQ_DD) ||
      (fv_state_q == ZM_SEQ_RDE && seq_state == ZM_SEQ_DD) ||
      (fv_state_q == ZM_SEQ_DD && seq_state == ZM_SEQ_LOCKED);

  // count clocks in the current state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_state_q        <= ZM_SEQ_IDLE;
      fv_dwell_q        <= {DWELL_W{1'b0}};
      fv_watchdog_q     <= 1'b0;
      fv_enable_q       <= 1'b0;
      fv_stop_q         <= 1'b0;
      fv_live_q         <= 1'b0;
      fv_timeout_prev_q <= {TO_W{1'b0}};
    end else begin
      fv_state_q <= seq_state;
      fv_watchdog_q <= mo_watchdog;
      fv_enable_q <= sq_enable;
      fv_stop_q <= fv_watchdog_q && (seq_state != ZM_SEQ_IDLE) && (seq_state != ZM_SEQ_WAIT);
      fv_live_q <= 1'b1;
      fv_timeout_prev_q <= fv_timeout;
      if (fv_entry || !fv_live_q) begin
        fv_dwell_q <= {{(DWELL_W - 1) {1'b0}}, 1'b1};
      end else if (fv_dwell_q != {DWELL_W{1'b1}}) begin
        fv_dwell_q <= fv_dwell_q + 1'b1;
      end
    end
  end

  // bound of the current state, 256 clocks per timeout unit
  assign fv_timeout = (seq_state >= ZM_SEQ_WAIT && seq_state <= ZM_SEQ_DD) ?
      sq_timeouts[(seq_state-ZM_SEQ_WAIT)*TO_W+:TO_W] : {TO_W{1'b0}};
  assign fv_bound = {fv_timeout, 8'd0};

  // Tie the clock count to the prescaler and unit counter of the sequencer
  // so that induction does not have to unroll 256 x TO clocks.
  always @(*) begin
    if (rst_n && !fv_init_q) begin
      assert (u_seq.sq_watchdog_q == fv_watchdog_q);
      if (fv_live_q) begin
        assert (u_seq.sq_state_q == seq_state);
      end
      if (fv_live_q && !fv_entry && seq_state >= ZM_SEQ_WAIT && seq_state <= ZM_SEQ_DD) begin
        assert (u_seq.sq_timeout_q == fv_timeout_prev_q);
        assert ({u_seq.sq_units_q, u_seq.sq_prescale_q} == fv_dwell_q + 1'b1);
      end
    end
  end

  always @(*) begin
    if (rst_n && !fv_init_q && fv_live_q) begin
      // a timed state lasts at most 256 x TO clocks, or 256 x the largest TO
      // when the timeouts change while it runs
      if (seq_state >= ZM_SEQ_WAIT && seq_state <= ZM_SEQ_DD && !fv_entry) begin
        if (VARY == 0) begin
          assert (fv_dwell_q < fv_bound);
        end else begin
          assert (fv_dwell_q < {{TO_W{1'b1}}, 8'd0});
        end
      end

      // the watchdog ends any state after WAIT two clocks after it rises
      if (fv_stop_q) begin
        assert (seq_state == ZM_SEQ_WAIT || seq_state == ZM_SEQ_IDLE);
      end

      // IDLE is left one clock after the enable
      if (fv_enable_q && fv_state_q == ZM_SEQ_IDLE && !fv_entry) begin
        assert (seq_state != ZM_SEQ_IDLE);
      end

      // every restart records a cause that matches its target state
      if (fv_entry) begin
        assert (sq_cause_valid == !fv_forward);
      end else begin
        assert (!sq_cause_valid);
      end
      if (sq_cause_valid) begin
        assert (sq_cause_state == fv_state_q);
        case (sq_cause)
          ZM_CAUSE_LOS, ZM_CAUSE_WATCHDOG, ZM_CAUSE_TIMEOUT, ZM_CAUSE_HOST:
          assert (seq_state == ZM_SEQ_WAIT);
          ZM_CAUSE_SINGULAR: assert (seq_state == ZM_SEQ_CMA);
          ZM_CAUSE_SLIP, ZM_CAUSE_FRAME, ZM_CAUSE_EVM: assert (seq_state == ZM_SEQ_FRAME);
          default: assert (1'b0);
        endcase
      end
    end
  end

  // reach restarts from early and late states
  always @(*) begin
    if (rst_n && !fv_init_q) begin
      cover (sq_cause_valid && sq_cause == ZM_CAUSE_WATCHDOG && fv_state_q == ZM_SEQ_CMA);
      cover (sq_cause_valid && sq_cause == ZM_CAUSE_FRAME && fv_state_q == ZM_SEQ_FOE);
      cover (sq_cause_valid && sq_cause == ZM_CAUSE_WATCHDOG && fv_state_q == ZM_SEQ_LOCKED);
    end
  end
`endif

endmodule
