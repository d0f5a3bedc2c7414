// Acquisition sequencer

module zm_ctl_seq #(
    parameter P = 64,
    parameter SEQ_W = 4,
    parameter CAUSE_W = 4,
    parameter TO_W = 16,
    parameter TO_COUNT = 7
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
    input wire mo_evm_valid,

    output wire [  SEQ_W-1:0] seq_state,
    output wire               seq_clear,
    output wire               seq_reseed,
    output wire               sq_cause_valid,
    output wire [CAUSE_W-1:0] sq_cause,
    output wire [  SEQ_W-1:0] sq_cause_state,
    output wire               sq_locked_enter
);

  `include "zm_params.vh"
  `include "zm_regs.vh"

  localparam UNIT_W = ZM_SEQ_TO_UNIT_W;
  localparam [UNIT_W-1:0] UNIT_LAST = {UNIT_W{1'b1}};
  localparam [UNIT_W-1:0] UNIT_FIRST = {{(UNIT_W - 1) {1'b0}}, 1'b1};
  localparam [UNIT_W-1:0] SETTLE_LAST = ZM_SEQ_SETTLE - 1;
  localparam [TO_W-1:0] TO_SAT = {TO_W{1'b1}};

  reg  [  SEQ_W-1:0] sq_state_q;
  reg                sq_clear_q;
  reg                sq_reseed_q;
  reg                sq_cause_valid_q;
  reg  [CAUSE_W-1:0] sq_cause_q;
  reg  [  SEQ_W-1:0] sq_cause_state_q;
  reg                sq_locked_enter_q;
  reg                sq_reseed_pend_q;

  // registered status inputs
  reg                sq_los_q;
  reg                sq_watchdog_q;
  reg                sq_lol_q;
  reg                sq_tr_lock_q;
  reg                sq_converged_q;
  reg                sq_singular_q;
  reg                sq_reseed_done_q;
  reg                sq_found_q;
  reg                sq_slip_q;
  reg                sq_coarse_q;
  reg                sq_fo_lock_q;
  reg                sq_cp_lock_q;
  reg                sq_lol_miss_q;
  reg                sq_lol_slip_q;
  reg                sq_evm_valid_q;
  reg                sq_restart_q;

  // time in state
  reg  [ UNIT_W-1:0] sq_prescale_q;
  reg  [   TO_W-1:0] sq_units_q;
  reg                sq_settled_q;
  reg  [   TO_W-1:0] sq_timeout_q;

  reg  [  SEQ_W-1:0] sq_next;
  reg                sq_enter;
  reg                sq_cause_set;
  reg  [CAUSE_W-1:0] sq_cause_next;
  reg                sq_reseed_set;
  reg                sq_exit;
  reg  [  SEQ_W-1:0] sq_exit_state;
  reg  [   TO_W-1:0] sq_timeout_sel;
  wire               sq_timeout_hit;
  wire               sq_framed;
  wire [CAUSE_W-1:0] sq_lol_cause;

  // register the status inputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_los_q <= 1'b0;
      sq_watchdog_q <= 1'b0;
      sq_lol_q <= 1'b0;
      sq_tr_lock_q <= 1'b0;
      sq_converged_q <= 1'b0;
      sq_singular_q <= 1'b0;
      sq_reseed_done_q <= 1'b0;
      sq_found_q <= 1'b0;
      sq_slip_q <= 1'b0;
      sq_coarse_q <= 1'b0;
      sq_fo_lock_q <= 1'b0;
      sq_cp_lock_q <= 1'b0;
      sq_lol_miss_q <= 1'b0;
      sq_lol_slip_q <= 1'b0;
      sq_evm_valid_q <= 1'b0;
      sq_restart_q <= 1'b0;
    end else begin
      sq_los_q <= mo_los;
      sq_watchdog_q <= mo_watchdog;
      sq_lol_q <= mo_lol;
      sq_tr_lock_q <= tr_lock;
      sq_converged_q <= ad_converged;
      sq_singular_q <= ad_singular;
      sq_reseed_done_q <= ad_reseed_done;
      sq_found_q <= sy_found;
      sq_slip_q <= sy_slip;
      sq_coarse_q <= fo_coarse_done;
      sq_fo_lock_q <= fo_lock;
      sq_cp_lock_q <= cp_lock;
      sq_lol_miss_q <= mo_lol_miss;
      sq_lol_slip_q <= mo_lol_slip;
      sq_evm_valid_q <= mo_evm_valid;
      sq_restart_q <= sq_restart;
    end
  end

  // select the timeout of the current state
  always @(*) begin
    sq_timeout_sel = {TO_W{1'b0}};
    if (sq_state_q >= ZM_SEQ_WAIT && sq_state_q <= ZM_SEQ_DD) begin
      sq_timeout_sel = sq_timeouts[(sq_state_q-ZM_SEQ_WAIT)*TO_W+:TO_W];
    end
  end

  // The prescaler restarts at one so that a state with timeout TO is left
  // exactly 256 x TO clocks after it was entered.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_prescale_q <= UNIT_FIRST;
      sq_units_q <= {TO_W{1'b0}};
      sq_settled_q <= 1'b0;
      sq_timeout_q <= {TO_W{1'b0}};
    end else begin
      sq_timeout_q <= sq_timeout_sel;
      if (sq_enter) begin
        sq_prescale_q <= UNIT_FIRST;
        sq_units_q <= {TO_W{1'b0}};
        sq_settled_q <= 1'b0;
      end else begin
        sq_prescale_q <= sq_prescale_q + UNIT_FIRST;
        if (sq_prescale_q == UNIT_LAST && sq_units_q != TO_SAT) begin
          sq_units_q <= sq_units_q + {{(TO_W - 1) {1'b0}}, 1'b1};
        end
        if (sq_prescale_q == SETTLE_LAST) begin
          sq_settled_q <= 1'b1;
        end
      end
    end
  end

  assign sq_timeout_hit = (sq_timeout_q != {TO_W{1'b0}}) && (sq_units_q >= sq_timeout_q);

  // flag the states that hold the frame
  assign sq_framed = (sq_state_q == ZM_SEQ_FOE) || (sq_state_q == ZM_SEQ_CPR) ||
      (sq_state_q == ZM_SEQ_RDE) || (sq_state_q == ZM_SEQ_DD) || (sq_state_q == ZM_SEQ_LOCKED);

  // classify a loss of lock
  assign sq_lol_cause = sq_lol_miss_q ? ZM_CAUSE_FRAME :
      sq_lol_slip_q ? ZM_CAUSE_SLIP : ZM_CAUSE_EVM;

  // find the normal exit of each state
  always @(*) begin
    sq_exit = 1'b0;
    sq_exit_state = sq_state_q;
    case (sq_state_q)
      ZM_SEQ_WAIT: begin
        sq_exit = !sq_los_q && !sq_watchdog_q;
        sq_exit_state = ZM_SEQ_CMA;
      end
      ZM_SEQ_CMA: begin
        sq_exit = sq_tr_lock_q && sq_converged_q && !sq_reseed_pend_q;
        sq_exit_state = ZM_SEQ_FRAME;
      end
      ZM_SEQ_FRAME: begin
        sq_exit = sq_found_q;
        sq_exit_state = ZM_SEQ_FOE;
      end
      ZM_SEQ_FOE: begin
        sq_exit = sq_coarse_q && sq_fo_lock_q;
        sq_exit_state = ZM_SEQ_CPR;
      end
      ZM_SEQ_CPR: begin
        sq_exit = sq_cp_lock_q;
        sq_exit_state = sq_fmt_16qam ? ZM_SEQ_RDE : ZM_SEQ_DD;
      end
      ZM_SEQ_RDE: begin
        sq_exit = sq_converged_q;
        sq_exit_state = ZM_SEQ_DD;
      end
      ZM_SEQ_DD: begin
        sq_exit = sq_converged_q && sq_cp_lock_q && sq_fo_lock_q && sq_evm_valid_q && !sq_lol_q;
        sq_exit_state = ZM_SEQ_LOCKED;
      end
      default: begin
        sq_exit = 1'b0;
        sq_exit_state = sq_state_q;
      end
    endcase
  end

  // choose the next state, restarts first
  always @(*) begin
    sq_next = sq_state_q;
    sq_enter = 1'b0;
    sq_cause_set = 1'b0;
    sq_cause_next = ZM_CAUSE_NONE;
    sq_reseed_set = 1'b0;
    if (!sq_enable) begin
      if (sq_state_q != ZM_SEQ_IDLE) begin
        sq_next  = ZM_SEQ_IDLE;
        sq_enter = 1'b1;
      end
    end else if (sq_state_q == ZM_SEQ_IDLE) begin
      sq_next  = ZM_SEQ_WAIT;
      sq_enter = 1'b1;
    end else if (sq_restart_q) begin
      sq_next = ZM_SEQ_WAIT;
      sq_enter = 1'b1;
      sq_cause_set = 1'b1;
      sq_cause_next = ZM_CAUSE_HOST;
    end else if (sq_state_q != ZM_SEQ_WAIT && sq_los_q) begin
      sq_next = ZM_SEQ_WAIT;
      sq_enter = 1'b1;
      sq_cause_set = 1'b1;
      sq_cause_next = ZM_CAUSE_LOS;
    end else if (sq_state_q != ZM_SEQ_WAIT && sq_watchdog_q) begin
      sq_next = ZM_SEQ_WAIT;
      sq_enter = 1'b1;
      sq_cause_set = 1'b1;
      sq_cause_next = ZM_CAUSE_WATCHDOG;
    end else if (sq_state_q != ZM_SEQ_WAIT && sq_singular_q) begin
      sq_next = ZM_SEQ_CMA;
      sq_enter = 1'b1;
      sq_cause_set = 1'b1;
      sq_cause_next = ZM_CAUSE_SINGULAR;
      sq_reseed_set = 1'b1;
    end else if (sq_state_q == ZM_SEQ_LOCKED && sq_slip_q) begin
      sq_next = ZM_SEQ_FRAME;
      sq_enter = 1'b1;
      sq_cause_set = 1'b1;
      sq_cause_next = ZM_CAUSE_SLIP;
    end else if (sq_framed && sq_settled_q && !sq_found_q) begin
      sq_next = ZM_SEQ_FRAME;
      sq_enter = 1'b1;
      sq_cause_set = 1'b1;
      sq_cause_next = ZM_CAUSE_FRAME;
    end else if (sq_state_q == ZM_SEQ_LOCKED && sq_lol_q) begin
      sq_next = ZM_SEQ_FRAME;
      sq_enter = 1'b1;
      sq_cause_set = 1'b1;
      sq_cause_next = sq_lol_cause;
    end else if (sq_state_q == ZM_SEQ_DD && sq_settled_q && sq_lol_q &&
                 (sq_lol_miss_q || sq_lol_slip_q)) begin
      // zm_mon holds the miss and slip causes until the state changes and
      // DD only exits without mo_lol, so leave DD rather than wait for its
      // timeout
      sq_next = ZM_SEQ_FRAME;
      sq_enter = 1'b1;
      sq_cause_set = 1'b1;
      sq_cause_next = sq_lol_miss_q ? ZM_CAUSE_FRAME : ZM_CAUSE_SLIP;
    end else if (sq_timeout_hit) begin
      sq_next = ZM_SEQ_WAIT;
      sq_enter = 1'b1;
      sq_cause_set = 1'b1;
      sq_cause_next = ZM_CAUSE_TIMEOUT;
    end else if (sq_settled_q && sq_exit) begin
      sq_next  = sq_exit_state;
      sq_enter = 1'b1;
    end
  end

  // register the state and output pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_state_q <= ZM_SEQ_IDLE;
      sq_clear_q <= 1'b0;
      sq_reseed_q <= 1'b0;
      sq_cause_valid_q <= 1'b0;
      sq_cause_q <= ZM_CAUSE_NONE;
      sq_cause_state_q <= ZM_SEQ_IDLE;
      sq_locked_enter_q <= 1'b0;
    end else begin
      sq_state_q <= sq_next;
      sq_clear_q <= sq_enter && (sq_next == ZM_SEQ_WAIT);
      sq_reseed_q <= sq_reseed_set;
      sq_cause_valid_q <= sq_cause_set;
      sq_locked_enter_q <= sq_enter && (sq_next == ZM_SEQ_LOCKED);
      if (sq_cause_set) begin
        sq_cause_q <= sq_cause_next;
        sq_cause_state_q <= sq_state_q;
      end
    end
  end

  // hold a re-seed until adapt has pushed the set
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_reseed_pend_q <= 1'b0;
    end else if (sq_reseed_set) begin
      sq_reseed_pend_q <= 1'b1;
    end else if (sq_reseed_done_q || (sq_enter && sq_next == ZM_SEQ_WAIT) ||
                 sq_next == ZM_SEQ_IDLE) begin
      sq_reseed_pend_q <= 1'b0;
    end
  end

  assign seq_state = sq_state_q;
  assign seq_clear = sq_clear_q;
  assign seq_reseed = sq_reseed_q;
  assign sq_cause_valid = sq_cause_valid_q;
  assign sq_cause = sq_cause_q;
  assign sq_cause_state = sq_cause_state_q;
  assign sq_locked_enter = sq_locked_enter_q;

endmodule
