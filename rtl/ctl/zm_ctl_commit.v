// Commit engine

module zm_ctl_commit #(
    parameter P = 64,
    parameter SF_W = 16,
    parameter BEAT_W = 12,
    parameter FLIGHT_W = 9
) (
    input wire clk,
    input wire rst_n,

    input  wire            cm_commit_req,
    input  wire [SF_W-1:0] cm_commit_sf,
    input  wire            cm_cancel_req,
    output wire            cm_busy,
    output wire            cm_cancel_block,

    input wire              adc_valid,
    input wire              sy_valid,
    input wire [  SF_W-1:0] sy_sf,
    input wire [BEAT_W-1:0] sy_beat,
    input wire              sy_tok,
    input wire              mi_valid,
    input wire              mi_tok,
    input wire              mi_moved,
    input wire              dm_tok,
    input wire              cm_locked,

    output wire                cm_tok,
    output wire                cm_accept,
    output wire                cm_done,
    output wire                cm_defer,
    output wire                cm_refuse,
    output wire                cm_armed,
    output wire                cm_inflight,
    output wire                cm_flag_done,
    output wire                cm_flag_deferred,
    output wire                cm_flag_refused,
    output wire                cm_flag_unlocked,
    output wire                cm_flag_offbound,
    output wire                cm_flag_cancelled,
    output wire [    SF_W-1:0] cm_target_sf,
    output wire [FLIGHT_W-1:0] cm_flight
);

  `include "zm_params.vh"

  localparam BEAT_BITS = $clog2(ZM_BEATS_SF);
  localparam POS_W = SF_W + BEAT_BITS;
  localparam [31:0] BEAT_LAST_WORD = ZM_BEATS_SF - 1;
  localparam [BEAT_W-1:0] BEAT_LAST = BEAT_LAST_WORD[BEAT_W-1:0];

  // engine states
  localparam CM_STATE_W = 2;
  localparam [CM_STATE_W-1:0] CM_IDLE = 2'd0;
  localparam [CM_STATE_W-1:0] CM_ARMED = 2'd1;
  localparam [CM_STATE_W-1:0] CM_INFLIGHT = 2'd2;

  reg  [CM_STATE_W-1:0] cm_state_q;
  reg                   cm_busy_q;
  reg  [      SF_W-1:0] cm_target_sf_q;
  reg  [     POS_W-1:0] cm_in_pos_q;
  reg  [     POS_W-1:0] cm_out_pos_q;
  reg  [  FLIGHT_W-1:0] cm_flight_q;
  reg                   cm_done_q;
  reg                   cm_deferred_q;
  reg                   cm_refused_q;
  reg                   cm_unlocked_q;
  reg                   cm_offbound_q;
  reg                   cm_cancelled_q;

  wire [     POS_W-1:0] cm_sy_pos;
  wire [     POS_W-1:0] cm_target_pos;
  wire [     POS_W-1:0] cm_ahead;
  wire                  cm_rebase;
  wire                  cm_hit;
  wire                  cm_passed;
  wire                  cm_cancel_ok;
  wire                  cm_sy_off;
  wire                  cm_mi_moved;
  wire                  cm_beat_high;
  wire [      SF_W-1:0] cm_in_sf;

  // join superframe and beat into a position
  assign cm_sy_pos = {sy_sf, sy_beat[BEAT_BITS-1:0]};
  assign cm_target_pos = {cm_target_sf_q, {BEAT_BITS{1'b0}}};
  assign cm_in_sf = cm_in_pos_q[POS_W-1:BEAT_BITS];

  // A rebased beat at the sync output means the input position is stale for
  // this clock, so neither a token nor a deferral is decided in it. A target
  // that the jump skips is deferred on the next clock.
  assign cm_beat_high = |(sy_beat & ~BEAT_LAST);
  assign cm_rebase = sy_valid && (cm_beat_high || (cm_sy_pos != cm_out_pos_q));

  // compare the next ADC beat with the target
  assign cm_ahead = cm_target_pos - cm_in_pos_q;
  assign cm_hit = (cm_in_pos_q == cm_target_pos);
  assign cm_passed = cm_ahead[POS_W-1];

  // inject on the target beat
  assign cm_tok = (cm_state_q == CM_ARMED) && adc_valid && !cm_rebase && cm_hit;

  // check requests against the engine state
  assign cm_busy = cm_busy_q;
  assign cm_accept = cm_commit_req && !cm_busy;
  assign cm_refuse = cm_commit_req && cm_busy;
  assign cm_cancel_ok = cm_cancel_req && (cm_state_q == CM_ARMED) && !cm_tok;
  assign cm_cancel_block = (cm_state_q == CM_INFLIGHT) || cm_tok;
  assign cm_defer = (cm_state_q == CM_ARMED) && !cm_tok && !cm_cancel_req && !cm_rebase &&
      cm_passed;
  assign cm_done = (cm_state_q == CM_INFLIGHT) && dm_tok;

  // watch where the token lands
  assign cm_mi_moved = mi_valid && mi_tok && mi_moved;
  assign cm_sy_off = sy_valid && sy_tok && (cm_sy_pos != cm_target_pos);

  // track beats in flight and the input position
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_flight_q  <= {FLIGHT_W{1'b0}};
      cm_in_pos_q  <= {POS_W{1'b0}};
      cm_out_pos_q <= {POS_W{1'b0}};
    end else begin
      cm_flight_q <= cm_flight_q + {{(FLIGHT_W - 1) {1'b0}}, adc_valid} -
          {{(FLIGHT_W - 1) {1'b0}}, sy_valid};
      if (sy_valid) begin
        cm_in_pos_q <= cm_sy_pos + {{(POS_W - FLIGHT_W) {1'b0}}, cm_flight_q} +
            {{(POS_W - 1) {1'b0}}, adc_valid};
        cm_out_pos_q <= cm_sy_pos + {{(POS_W - 1) {1'b0}}, 1'b1};
      end else begin
        cm_in_pos_q <= cm_in_pos_q + {{(POS_W - 1) {1'b0}}, adc_valid};
      end
    end
  end

  // update the engine state and flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_state_q <= CM_IDLE;
      cm_busy_q <= 1'b0;
      cm_target_sf_q <= {SF_W{1'b0}};
      cm_done_q <= 1'b0;
      cm_deferred_q <= 1'b0;
      cm_refused_q <= 1'b0;
      cm_unlocked_q <= 1'b0;
      cm_offbound_q <= 1'b0;
      cm_cancelled_q <= 1'b0;
    end else begin
      case (cm_state_q)
        CM_IDLE: begin
          if (cm_accept) begin
            cm_target_sf_q <= cm_commit_sf;
            cm_done_q <= 1'b0;
            cm_deferred_q <= 1'b0;
            cm_refused_q <= 1'b0;
            cm_unlocked_q <= 1'b0;
            cm_offbound_q <= 1'b0;
            cm_cancelled_q <= 1'b0;
            cm_busy_q <= 1'b1;
            cm_state_q <= CM_ARMED;
          end
        end
        CM_ARMED: begin
          if (cm_refuse) begin
            cm_refused_q <= 1'b1;
          end
          if (cm_tok) begin
            cm_unlocked_q <= !cm_locked;
            cm_state_q <= CM_INFLIGHT;
          end else if (cm_cancel_ok) begin
            cm_cancelled_q <= 1'b1;
            cm_busy_q <= 1'b0;
            cm_state_q <= CM_IDLE;
          end else if (cm_defer) begin
            cm_target_sf_q <= cm_in_sf + {{(SF_W - 1) {1'b0}}, 1'b1};
            cm_deferred_q  <= 1'b1;
          end
        end
        CM_INFLIGHT: begin
          if (cm_refuse) begin
            cm_refused_q <= 1'b1;
          end
          if (!cm_locked) begin
            cm_unlocked_q <= 1'b1;
          end
          if (cm_mi_moved || cm_sy_off) begin
            cm_offbound_q <= 1'b1;
          end
          if (dm_tok) begin
            cm_done_q  <= 1'b1;
            cm_busy_q  <= 1'b0;
            cm_state_q <= CM_IDLE;
          end
        end
        default: begin
          cm_busy_q  <= 1'b0;
          cm_state_q <= CM_IDLE;
        end
      endcase
    end
  end

  assign cm_armed = (cm_state_q == CM_ARMED);
  assign cm_inflight = (cm_state_q == CM_INFLIGHT);
  assign cm_flag_done = cm_done_q;
  assign cm_flag_deferred = cm_deferred_q;
  assign cm_flag_refused = cm_refused_q;
  assign cm_flag_unlocked = cm_unlocked_q;
  assign cm_flag_offbound = cm_offbound_q;
  assign cm_flag_cancelled = cm_cancelled_q;
  assign cm_target_sf = cm_target_sf_q;
  assign cm_flight = cm_flight_q;

endmodule
