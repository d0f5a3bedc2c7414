// Phase recovery token proof

module zm_cpr_token_fv #(
    parameter P = 4,
    parameter NPHASES = 16
) (
    input wire clk,
    input wire rst_n,

    input wire fo_valid,
    input wire [P*12-1:0] fo_xi,
    input wire [P*12-1:0] fo_xq,
    input wire [P*12-1:0] fo_yi,
    input wire [P*12-1:0] fo_yq,
    input wire [36+4*P-1:0] fo_tag,
    input wire cm_pend_format,
    input wire [6:0] cm_pend_nphase,
    input wire [1:0] sy_quad_x,
    input wire [1:0] sy_quad_y,
    input wire sy_quad_valid,
    input wire [31:0] cfg_cpr_ctrl,
    input wire [3:0] seq_state,
    input wire seq_clear
);

  localparam PREFIX_LAT = ($clog2(P) + 1) / 2;
  localparam ARGMIN_LAT = ($clog2(NPHASES) + 1) / 2;
  localparam WINDOW_HELD = (16 + P - 1) / P;
  localparam HOLD_HELD = 128 / P;
  localparam WINDOW_IN_LAT = 7 + PREFIX_LAT;
  localparam WINDOW_LAT = 9 + ARGMIN_LAT;
  localparam SYM_W = 4 * P * 12;
  localparam HOLD_LAT = 2;
  localparam TAG_TOK = 0;
  localparam TAG_MOVED = 6;

  wire cp_valid;
  wire [P*12-1:0] cp_xi;
  wire [P*12-1:0] cp_xq;
  wire [P*12-1:0] cp_yi;
  wire [P*12-1:0] cp_yq;
  wire [36+4*P-1:0] cp_tag;
  wire cp_lock;
  wire cp_uncorrectable;
  wire [31:0] cp_status;
  wire cp_pre_valid;
  wire [P*12-1:0] cp_pre_xi;
  wire [P*12-1:0] cp_pre_xq;
  wire [P*12-1:0] cp_pre_yi;
  wire [P*12-1:0] cp_pre_yq;
  wire [P*10-1:0] cp_pre_phase_x;
  wire [P*10-1:0] cp_pre_phase_y;
  wire [36+4*P-1:0] cp_pre_tag;

  zm_cpr #(
      .P(P),
      .NPHASES(NPHASES)
  ) u_cpr (
      .clk             (clk),
      .rst_n           (rst_n),
      .fo_valid        (fo_valid),
      .fo_xi           (fo_xi),
      .fo_xq           (fo_xq),
      .fo_yi           (fo_yi),
      .fo_yq           (fo_yq),
      .fo_tag          (fo_tag),
      .cm_pend_format  (cm_pend_format),
      .cm_pend_nphase  (cm_pend_nphase),
      .sy_quad_x       (sy_quad_x),
      .sy_quad_y       (sy_quad_y),
      .sy_quad_valid   (sy_quad_valid),
      .cfg_cpr_ctrl    (cfg_cpr_ctrl),
      .seq_state       (seq_state),
      .seq_clear       (seq_clear),
      .cp_valid        (cp_valid),
      .cp_xi           (cp_xi),
      .cp_xq           (cp_xq),
      .cp_yi           (cp_yi),
      .cp_yq           (cp_yq),
      .cp_tag          (cp_tag),
      .cp_lock         (cp_lock),
      .cp_uncorrectable(cp_uncorrectable),
      .cp_status       (cp_status),
      .cp_pre_valid    (cp_pre_valid),
      .cp_pre_xi       (cp_pre_xi),
      .cp_pre_xq       (cp_pre_xq),
      .cp_pre_yi       (cp_pre_yi),
      .cp_pre_yq       (cp_pre_yq),
      .cp_pre_phase_x  (cp_pre_phase_x),
      .cp_pre_phase_y  (cp_pre_phase_y),
      .cp_pre_tag      (cp_pre_tag)
  );

`ifdef FORMAL
  reg fv_init_q = 1'b1;

  // start in reset
  always @(posedge clk) begin
    fv_init_q <= 1'b0;
  end

  always @(*) begin
    if (fv_init_q) begin
      assume (!rst_n);
    end
  end

  // The window input is the unit input delayed, and the pre-hold output
  // releases a window input beat after WINDOW_HELD more, so the pre-hold
  // latency from the unit input is WINDOW_IN_LAT + WINDOW_LAT.
  wire fv_win_valid;
  wire fv_win_tok;
  wire fv_win_moved;
  wire fv_pre_valid;
  wire fv_pre_tok;
  wire fv_pre_moved;
  wire fv_win_in_valid;
  wire fv_win_in_tok;
  wire fv_win_in_moved;

  assign fv_win_in_valid = u_cpr.u_window.wn_pre_valid_q[PREFIX_LAT-1];
  assign fv_win_in_tok   = u_cpr.u_window.wn_pre_beat_q[PREFIX_LAT-1][SYM_W+TAG_TOK];
  assign fv_win_in_moved = u_cpr.u_window.wn_pre_beat_q[PREFIX_LAT-1][SYM_W+TAG_MOVED];

  zm_token_ref #(
      .LAT   (WINDOW_IN_LAT),
      .HELD  (0),
      .LANE_W(1)
  ) u_win_ref (
      .clk         (clk),
      .rst_n       (rst_n),
      .rf_in_valid (fo_valid),
      .rf_in_tok   (fo_tag[TAG_TOK]),
      .rf_in_lane  (fo_tag[TAG_MOVED]),
      .rf_out_valid(fv_win_valid),
      .rf_out_tok  (fv_win_tok),
      .rf_out_lane (fv_win_moved)
  );

  zm_token_ref #(
      .LAT   (WINDOW_LAT),
      .HELD  (WINDOW_HELD),
      .LANE_W(1)
  ) u_pre_ref (
      .clk         (clk),
      .rst_n       (rst_n),
      .rf_in_valid (fv_win_in_valid),
      .rf_in_tok   (fv_win_in_tok),
      .rf_in_lane  (fv_win_in_moved),
      .rf_out_valid(fv_pre_valid),
      .rf_out_tok  (fv_pre_tok),
      .rf_out_lane (fv_pre_moved)
  );

  // The hold input beat is the pre-hold output one clock early, so the
  // output is checked against the hold input and the two are tied below.
  wire fv_valid;
  wire fv_tok;
  wire fv_moved;
  reg  fv_entry_valid_q;
  reg  fv_entry_tok_q;
  reg  fv_entry_moved_q;

  zm_token_ref #(
      .LAT   (HOLD_LAT),
      .HELD  (HOLD_HELD),
      .LANE_W(1)
  ) u_hold_ref (
      .clk         (clk),
      .rst_n       (rst_n),
      .rf_in_valid (u_cpr.cp_valid_e),
      .rf_in_tok   (u_cpr.cp_tag_e[TAG_TOK]),
      .rf_in_lane  (u_cpr.cp_tag_e[TAG_MOVED]),
      .rf_out_valid(fv_valid),
      .rf_out_tok  (fv_tok),
      .rf_out_lane (fv_moved)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_entry_valid_q <= 1'b0;
      fv_entry_tok_q   <= 1'b0;
      fv_entry_moved_q <= 1'b0;
    end else begin
      fv_entry_valid_q <= u_cpr.cp_valid_e;
      fv_entry_tok_q   <= u_cpr.cp_tag_e[TAG_TOK];
      fv_entry_moved_q <= u_cpr.cp_tag_e[TAG_MOVED];
    end
  end

  // same beat, same token, same moved bit
  integer slot;
`ifndef CPR_HOLD
  always @(*) begin
    if (rst_n) begin
      assert (fv_win_in_valid == fv_win_valid);
      if (fv_win_in_valid) begin
        assert (fv_win_in_tok == fv_win_tok);
        assert (fv_win_in_moved == fv_win_moved);
      end

      assert (cp_pre_valid == fv_pre_valid);
      if (cp_pre_valid) begin
        assert (cp_pre_tag[TAG_TOK] == fv_pre_tok);
      end
      if (cp_pre_valid && cp_pre_tag[TAG_TOK]) begin
        assert (cp_pre_tag[TAG_MOVED] == fv_pre_moved);
      end

      assert (cp_pre_valid == fv_entry_valid_q);
      if (cp_pre_valid) begin
        assert (cp_pre_tag[TAG_TOK] == fv_entry_tok_q);
        assert (cp_pre_tag[TAG_MOVED] == fv_entry_moved_q);
      end
    end
  end

  // helpers: the window slots match the reference history
  always @(*) begin
    if (rst_n) begin
      for (slot = 0; slot < WINDOW_HELD; slot = slot + 1) begin
        assert (u_cpr.u_window.wn_slot_beat_q[slot] == (u_pre_ref.g_held.rf_seen_q > slot));
        if (u_cpr.u_window.wn_slot_beat_q[slot]) begin
          assert (u_pre_ref.g_held.rf_hist_q[slot] == {
            u_cpr.u_window.wn_slot_side_q[slot][SYM_W+TAG_MOVED],
            u_cpr.u_window.wn_slot_side_q[slot][SYM_W+TAG_TOK]
          });
        end
      end
    end
  end
`else
  always @(*) begin
    if (rst_n) begin
      assert (cp_valid == fv_valid);
      if (cp_valid) begin
        assert (cp_tag[TAG_TOK] == fv_tok);
      end
      if (cp_valid && cp_tag[TAG_TOK]) begin
        assert (cp_tag[TAG_MOVED] == fv_moved);
      end
    end
  end

  // helpers: the hold slots match the reference history
  always @(*) begin
    if (rst_n) begin
      for (slot = 0; slot < HOLD_HELD; slot = slot + 1) begin
        assert (u_cpr.u_hold.ho_slot_beat_q[slot] == (u_hold_ref.g_held.rf_seen_q > slot));
        if (u_cpr.u_hold.ho_slot_beat_q[slot]) begin
          assert (u_hold_ref.g_held.rf_hist_q[slot] == {
            u_cpr.u_hold.ho_slot_side_q[slot][TAG_MOVED], u_cpr.u_hold.ho_slot_side_q[slot][TAG_TOK]
          });
        end
      end
    end
  end
`endif
`endif

endmodule
