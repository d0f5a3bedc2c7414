// Commit engine proof

module zm_ctl_commit_fv #(
    parameter P = 4,
    parameter SF_W = 4,
    parameter BEAT_W = 12,
    parameter FLIGHT_W = 3,
    parameter DEPTH = 3
) (
    input wire clk,
    input wire rst_n,

    input wire            cm_commit_req,
    input wire [SF_W-1:0] cm_commit_sf,
    input wire            cm_cancel_req,
    input wire            cm_locked,

    input wire                   adc_valid,
    input wire                   sy_valid,
    input wire                   fv_jump,
    input wire [SF_W+BEAT_W-1:0] fv_jump_pos,
    input wire                   mi_valid,
    input wire                   mi_tok_any,
    input wire                   mi_moved,
    input wire                   fv_return,
    input wire                   fv_move
);

  `include "zm_params.vh"

  localparam BEAT_BITS = $clog2(ZM_BEATS_SF);
  localparam POS_W = SF_W + BEAT_BITS;
  localparam COUNT_W = $clog2(DEPTH + 1);

  // beats in flight from the ADC input to the sync output
  reg  [   DEPTH-1:0] fv_fifo_tok_q;
  reg  [ COUNT_W-1:0] fv_count_q;
  reg  [   POS_W-1:0] fv_next_pos_q;
  reg                 fv_post_q;
  wire [   POS_W-1:0] fv_sy_pos;
  wire                fv_rebase;
  wire [   DEPTH-1:0] fv_valid_mask;
  wire                fv_moved;
  wire                sy_tok;
  wire                mi_tok;
  wire                dm_tok;
  wire [    SF_W-1:0] sy_sf;
  wire [  BEAT_W-1:0] sy_beat;

  // engine outputs
  wire                cm_busy;
  wire                cm_cancel_block;
  wire                cm_tok;
  wire                cm_accept;
  wire                cm_done;
  wire                cm_defer;
  wire                cm_refuse;
  wire                cm_armed;
  wire                cm_inflight;
  wire                cm_flag_done;
  wire                cm_flag_deferred;
  wire                cm_flag_refused;
  wire                cm_flag_unlocked;
  wire                cm_flag_offbound;
  wire                cm_flag_cancelled;
  wire [    SF_W-1:0] cm_target_sf;
  wire [FLIGHT_W-1:0] cm_flight;

  // twin engine that never sees a refused request
  wire                ref_busy;
  wire                ref_cancel_block;
  wire                ref_tok;
  wire                ref_accept;
  wire                ref_done;
  wire                ref_defer;
  wire                ref_refuse;
  wire                ref_armed;
  wire                ref_inflight;
  wire                ref_flag_done;
  wire                ref_flag_deferred;
  wire                ref_flag_refused;
  wire                ref_flag_unlocked;
  wire                ref_flag_offbound;
  wire                ref_flag_cancelled;
  wire [    SF_W-1:0] ref_target_sf;
  wire [FLIGHT_W-1:0] ref_flight;

  // label the beat leaving sync, jumping on a rebase
  assign fv_sy_pos = fv_jump ? fv_jump_pos[POS_W-1:0] : fv_next_pos_q;
  assign fv_rebase = sy_valid && (fv_sy_pos != fv_next_pos_q);
  assign sy_sf = fv_sy_pos[POS_W-1:BEAT_BITS];
  assign sy_beat = fv_sy_pos[BEAT_BITS-1:0];

  // return the token along the chain
  assign sy_tok = sy_valid && fv_fifo_tok_q[0];
  assign mi_tok = mi_tok_any && (|fv_fifo_tok_q);
  assign dm_tok = fv_return && fv_post_q;

  // move the token to the next beat in flight, as zm_mimo does after a new alignment
  assign fv_valid_mask = ~({DEPTH{1'b1}} << fv_count_q);
  assign fv_moved = fv_move && !sy_valid && !adc_valid &&
      (((fv_fifo_tok_q << 1) & fv_valid_mask) != {DEPTH{1'b0}});

  zm_ctl_commit #(
      .P       (P),
      .SF_W    (SF_W),
      .BEAT_W  (BEAT_W),
      .FLIGHT_W(FLIGHT_W)
  ) u_commit (
      .clk              (clk),
      .rst_n            (rst_n),
      .cm_commit_req    (cm_commit_req),
      .cm_commit_sf     (cm_commit_sf),
      .cm_cancel_req    (cm_cancel_req),
      .cm_busy          (cm_busy),
      .cm_cancel_block  (cm_cancel_block),
      .adc_valid        (adc_valid),
      .sy_valid         (sy_valid),
      .sy_sf            (sy_sf),
      .sy_beat          (sy_beat),
      .sy_tok           (sy_tok),
      .mi_valid         (mi_valid),
      .mi_tok           (mi_tok),
      .mi_moved         (mi_moved),
      .dm_tok           (dm_tok),
      .cm_locked        (cm_locked),
      .cm_tok           (cm_tok),
      .cm_accept        (cm_accept),
      .cm_done          (cm_done),
      .cm_defer         (cm_defer),
      .cm_refuse        (cm_refuse),
      .cm_armed         (cm_armed),
      .cm_inflight      (cm_inflight),
      .cm_flag_done     (cm_flag_done),
      .cm_flag_deferred (cm_flag_deferred),
      .cm_flag_refused  (cm_flag_refused),
      .cm_flag_unlocked (cm_flag_unlocked),
      .cm_flag_offbound (cm_flag_offbound),
      .cm_flag_cancelled(cm_flag_cancelled),
      .cm_target_sf     (cm_target_sf),
      .cm_flight        (cm_flight)
  );

  zm_ctl_commit #(
      .P       (P),
      .SF_W    (SF_W),
      .BEAT_W  (BEAT_W),
      .FLIGHT_W(FLIGHT_W)
  ) u_twin (
      .clk              (clk),
      .rst_n            (rst_n),
      .cm_commit_req    (cm_commit_req && !ref_busy),
      .cm_commit_sf     (cm_commit_sf),
      .cm_cancel_req    (cm_cancel_req),
      .cm_busy          (ref_busy),
      .cm_cancel_block  (ref_cancel_block),
      .adc_valid        (adc_valid),
      .sy_valid         (sy_valid),
      .sy_sf            (sy_sf),
      .sy_beat          (sy_beat),
      .sy_tok           (sy_tok),
      .mi_valid         (mi_valid),
      .mi_tok           (mi_tok),
      .mi_moved         (mi_moved),
      .dm_tok           (dm_tok),
      .cm_locked        (cm_locked),
      .cm_tok           (ref_tok),
      .cm_accept        (ref_accept),
      .cm_done          (ref_done),
      .cm_defer         (ref_defer),
      .cm_refuse        (ref_refuse),
      .cm_armed         (ref_armed),
      .cm_inflight      (ref_inflight),
      .cm_flag_done     (ref_flag_done),
      .cm_flag_deferred (ref_flag_deferred),
      .cm_flag_refused  (ref_flag_refused),
      .cm_flag_unlocked (ref_flag_unlocked),
      .cm_flag_offbound (ref_flag_offbound),
      .cm_flag_cancelled(ref_flag_cancelled),
      .cm_target_sf     (ref_target_sf),
      .cm_flight        (ref_flight)
  );

  // move beats through the chain model
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_fifo_tok_q <= {DEPTH{1'b0}};
      fv_count_q    <= {COUNT_W{1'b0}};
      fv_next_pos_q <= {POS_W{1'b0}};
      fv_post_q     <= 1'b0;
    end else begin
      fv_count_q <= fv_count_q + adc_valid - sy_valid;
      if (sy_valid) begin
        fv_fifo_tok_q <= (fv_fifo_tok_q >> 1) |
            ({{(DEPTH - 1) {1'b0}}, cm_tok && adc_valid} << (fv_count_q - 1'b1));
        fv_next_pos_q <= fv_sy_pos + 1'b1;
      end else if (fv_moved) begin
        fv_fifo_tok_q <= fv_fifo_tok_q << 1;
      end else begin
        fv_fifo_tok_q <= fv_fifo_tok_q | ({{(DEPTH - 1) {1'b0}}, cm_tok && adc_valid} << fv_count_q);
      end
      if (sy_tok) begin
        fv_post_q <= 1'b1;
      end else if (dm_tok) begin
        fv_post_q <= 1'b0;
      end
    end
  end

`ifdef FORMAL
  reg                 fv_init_q = 1'b1;
  reg                 fv_open_q;
  reg                 fv_seen_q;
  reg                 fv_track_q;
  reg                 fv_clean_q;
  reg                 fv_rebase_q;
  reg                 fv_moved_seen_q;
  reg     [POS_W-1:0] fv_tok_pos_q;
  wire                fv_cancel;
  wire    [      1:0] fv_tokens;
  integer             entry;
  reg     [      1:0] fv_fifo_tokens;

  // start in reset
  always @(posedge clk) begin
    fv_init_q <= 1'b0;
  end

  // keep the chain and the register file legal
  always @(*) begin
    if (fv_init_q) begin
      assume (!rst_n);
    end
    assume (!(cm_commit_req && cm_cancel_req));
    if (sy_valid) begin
      assume (fv_count_q != {COUNT_W{1'b0}});
    end
    if (adc_valid && !sy_valid) begin
      assume (fv_count_q != DEPTH[COUNT_W-1:0]);
    end
  end

  // count the tokens between injection and demap
  always @(*) begin
    fv_fifo_tokens = 2'd0;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (fv_fifo_tok_q[entry]) begin
        fv_fifo_tokens = fv_fifo_tokens + 2'd1;
      end
    end
  end

  assign fv_tokens = fv_fifo_tokens + {1'b0, fv_post_q};
  assign fv_cancel = cm_cancel_req && cm_armed && !cm_tok;

  // follow each commit and its token
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_open_q    <= 1'b0;
      fv_seen_q    <= 1'b0;
      fv_track_q   <= 1'b0;
      fv_clean_q   <= 1'b0;
      fv_rebase_q  <= 1'b0;
      fv_moved_seen_q <= 1'b0;
      fv_tok_pos_q <= {POS_W{1'b0}};
    end else begin
      fv_rebase_q <= fv_rebase;
      if (cm_tok) begin
        fv_moved_seen_q <= 1'b0;
      end else if (fv_moved) begin
        fv_moved_seen_q <= 1'b1;
      end
      if (cm_accept) begin
        fv_open_q <= 1'b1;
        fv_seen_q <= 1'b1;
      end else if (cm_done || fv_cancel) begin
        fv_open_q <= 1'b0;
      end
      if (cm_tok) begin
        fv_track_q   <= 1'b1;
        fv_clean_q   <= 1'b1;
        fv_tok_pos_q <= {cm_target_sf, {BEAT_BITS{1'b0}}};
      end else if (sy_tok) begin
        fv_track_q <= 1'b0;
      end else if (fv_rebase || fv_moved) begin
        fv_clean_q <= 1'b0;
      end
    end
  end

  always @(*) begin
    if (rst_n && !fv_init_q) begin
      // at most one token, and only while the engine is in flight
      assert (fv_tokens <= 2'd1);
      assert (cm_inflight == (fv_tokens == 2'd1));
      assert (fv_track_q == (fv_fifo_tokens == 2'd1));

      // inject only while armed and with an ADC beat
      if (cm_tok) begin
        assert (cm_armed && adc_valid);
        assert (fv_tokens == 2'd0);
      end

      // one outcome per accepted commit, and the lock spans it
      assert (cm_busy == fv_open_q);
      assert (cm_busy == (cm_armed || cm_inflight));
      if (cm_accept) begin
        assert (!fv_open_q);
      end
      if (cm_done) begin
        assert (fv_open_q && cm_inflight && !fv_cancel);
      end
      if (fv_cancel) begin
        assert (fv_open_q && !cm_inflight);
      end
      if (fv_seen_q && !fv_open_q) begin
        assert (cm_flag_done != cm_flag_cancelled);
      end

      // a refused commit changes nothing else
      if (cm_commit_req && cm_busy) begin
        assert (cm_refuse && !cm_accept);
      end
      assert (cm_busy == ref_busy);
      assert (cm_tok == ref_tok);
      assert (cm_accept == ref_accept);
      assert (cm_done == ref_done);
      assert (cm_defer == ref_defer);
      assert (cm_armed == ref_armed);
      assert (cm_inflight == ref_inflight);
      assert (cm_cancel_block == ref_cancel_block);
      assert (cm_flag_done == ref_flag_done);
      assert (cm_flag_deferred == ref_flag_deferred);
      assert (cm_flag_unlocked == ref_flag_unlocked);
      assert (cm_flag_offbound == ref_flag_offbound);
      assert (cm_flag_cancelled == ref_flag_cancelled);
      assert (cm_target_sf == ref_target_sf);
      assert (cm_flight == ref_flight);

      // with no rebase since injection the token leaves sync on its target
      if (sy_tok && fv_clean_q && !fv_rebase) begin
        assert (fv_sy_pos == fv_tok_pos_q);
      end
    end
  end

  // reach every outcome
  always @(*) begin
    if (rst_n && !fv_init_q) begin
      cover (cm_done && !cm_flag_offbound && cm_flag_deferred);
      cover (cm_done && cm_flag_offbound);
      cover (sy_tok && fv_moved_seen_q);
      cover (sy_tok && fv_clean_q && !fv_rebase);
      cover (fv_cancel);
      cover (cm_refuse && cm_inflight);
      cover (cm_defer && fv_rebase_q);
    end
  end
`endif

endmodule
