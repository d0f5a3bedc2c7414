// Phase recovery checker

module zm_cpr_chk #(
    parameter int P = 8,
    parameter int NPHASES = 32
) (
    input logic clk,
    input logic rst_n,
    input logic fo_valid,
    input logic fo_tok,
    input logic cp_valid,
    input logic cp_tok,
    input logic cp_pre_valid,
    input logic cp_lock,
    input logic cp_resolved,
    input logic cp_uncorrectable,
    input logic cp_apply_quad,
    input logic cp_calm,
    input logic [127/P:0] hold_beats,
    input logic hold_valid,
    input logic hold_clear,
    input logic hold_ref_last,
    input logic [1:0] hold_ref,
    input logic hold_out_valid,
    input logic [P*($clog2(NPHASES)+2)-1:0] hold_phase[2],
    input logic [$clog2(NPHASES)+1:0] hold_anchor[2],
    input logic [P*($clog2(NPHASES)+2)-1:0] hold_slot_phase[2][128/P],
    input logic [P-1:0] hold_slot_open[2][128/P],
    input logic [(128/P+1)*P-1:0] hold_keep[2]
);

  localparam int HALF_MAX = 15;
  localparam int LAT_MAX = 40;
  localparam int CAPACITY = LAT_MAX + (HALF_MAX + P) / P + 128 / P;
  localparam int SLOTS = 128 / P;
  localparam int TOTAL = (SLOTS + 1) * P;
  localparam int V_W = $clog2(NPHASES) + 2;

  int unsigned beats_in;
  int unsigned beats_out;
  int unsigned beats_pre;
  int unsigned tokens_in;
  int unsigned tokens_out;
  logic [TOTAL-1:0] open_all[2];
  logic [TOTAL-1:0] used_all[2];
  logic [TOTAL-1:0] keep_direct[2];
  logic [2*V_W-1:0] anchors;

  // count beats and tokens at both ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_in   <= 0;
      beats_out  <= 0;
      beats_pre  <= 0;
      tokens_in  <= 0;
      tokens_out <= 0;
    end else begin
      beats_in   <= beats_in + 32'(fo_valid);
      beats_out  <= beats_out + 32'(cp_valid);
      beats_pre  <= beats_pre + 32'(cp_pre_valid);
      tokens_in  <= tokens_in + 32'(fo_valid && fo_tok);
      tokens_out <= tokens_out + 32'(cp_valid && cp_tok);
    end
  end

  // no beat is invented and the unit holds a bounded number
  a_no_extra_beat :
  assert property (@(posedge clk) disable iff (!rst_n) beats_out <= beats_pre && beats_pre <= beats_in);

  a_bounded_flight :
  assert property (@(posedge clk) disable iff (!rst_n) beats_in - beats_out <= CAPACITY);

  a_token_order :
  assert property (@(posedge clk) disable iff (!rst_n) tokens_out <= tokens_in);

  // the hold fills from the input end
  a_hold_thermometer :
  assert property (@(posedge clk) disable iff (!rst_n) (hold_beats & (hold_beats + 1'b1)) == '0);

  // lock needs a resolved quadrant
  a_lock_resolved :
  assert property (@(posedge clk) disable iff (!rst_n) cp_lock |-> cp_resolved);

  // a lock taken at a reference needs both slip scores within the limit
  a_lock_calm :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      cp_lock
  ) |-> $past(
      cp_calm || cp_apply_quad
  ));

  // an uncorrectable error drops the lock
  a_uncorrectable_unlocks :
  assert property (@(posedge clk) disable iff (!rst_n) cp_uncorrectable |-> !cp_lock);

  a_uncorrectable_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cp_uncorrectable |=> !cp_uncorrectable);

  // a training beat is no reference while locked
  a_training_unused :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid && hold_ref_last && cp_lock |-> hold_ref == '0);

  // a beat leaves only from a full hold
  a_leave_full :
  assert property (@(posedge clk) disable iff (!rst_n) hold_out_valid |-> $past(
      hold_valid && (&hold_beats)
  ));

  // the anchors move only at a used reference or a clear
  assign anchors = {hold_anchor[1], hold_anchor[0]};

  a_anchor_moves :
  assert property (@(posedge clk) disable iff (!rst_n) anchors != $past(
      anchors
  ) |-> $past(
      hold_clear || (hold_ref != '0)
  ));

  // search the hold as it stands, the way the slip rule reads
  always_comb begin
    for (int pol = 0; pol < 2; pol++) begin
      logic seen;
      logic [V_W-1:0] reference;
      int span;
      logic [TOTAL-1:0] near;
      reference = hold_ref_last ? hold_phase[pol][(P-1)*V_W+:V_W] : hold_phase[pol][V_W-1:0];
      span = wrapped(reference - hold_anchor[pol]);
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int lane = 0; lane < P; lane++) begin
          open_all[pol][(SLOTS-1-slot)*P+lane] = hold_slot_open[pol][slot][lane];
          near[(SLOTS-1-slot)*P+lane] = hold_slot_open[pol][slot][lane] &&
              anchor_side(hold_slot_phase[pol][slot][lane*V_W+:V_W], hold_anchor[pol], span);
        end
      end
      for (int lane = 0; lane < P; lane++) begin
        open_all[pol][SLOTS*P+lane] = 1'b1;
        near[SLOTS*P+lane] = hold_ref_last &&
            anchor_side(hold_phase[pol][lane*V_W+:V_W], hold_anchor[pol], span);
      end
      seen = 1'b0;
      for (int position = TOTAL - 1; position >= 0; position--) begin
        seen = seen || near[position];
        keep_direct[pol][position] = seen;
      end
      used_all[pol] = open_all[pol];
      if (!(hold_valid && hold_ref_last)) begin
        used_all[pol][SLOTS*P+:P] = '0;
      end
    end
  end

  // the open symbols of a polarization are the newest in the hold
  a_open_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((~open_all[0] & (~open_all[0] + 1'b1)) == '0) && ((~open_all[1] & (~open_all[1] + 1'b1)) == '0));

  // the search a clock ahead gives the split of the hold as it stands
  a_search_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((hold_keep[0] & used_all[0]) == (keep_direct[0] & used_all[0])) &&
      ((hold_keep[1] & used_all[1]) == (keep_direct[1] & used_all[1])));

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cp_valid, cp_lock, cp_pre_valid}
  ));

  function automatic int wrapped(logic [V_W-1:0] difference);
    return int'(signed'(difference));
  endfunction

  function automatic logic anchor_side(logic [V_W-1:0] phase, logic [V_W-1:0] anchor, int span);
    int side;
    side = 2 * wrapped(phase - anchor) - span;
    return ((span > 0) && (side < 0)) || ((span < 0) && (side > 0));
  endfunction

endmodule

bind zm_cpr zm_cpr_chk #(
    .P(P),
    .NPHASES(NPHASES)
) u_cpr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fo_valid(fo_valid),
    .fo_tok(fo_tag[0]),
    .cp_valid(cp_valid),
    .cp_tok(cp_tag[0]),
    .cp_pre_valid(cp_pre_valid),
    .cp_lock(cp_lock),
    .cp_resolved(cp_resolved_q),
    .cp_uncorrectable(cp_uncorrectable),
    .cp_apply_quad(cp_apply_quad),
    .cp_calm(cp_calm_x && cp_calm_y),
    .hold_beats(u_hold.ho_slot_beat_q),
    .hold_valid(u_hold.ho_valid),
    .hold_clear(u_hold.ho_clear),
    .hold_ref_last(u_hold.ho_ref_last),
    .hold_ref({u_hold.ho_ref_y, u_hold.ho_ref_x}),
    .hold_out_valid(u_hold.ho_out_valid),
    .hold_phase(u_hold.ho_phase),
    .hold_anchor(u_hold.ho_anchor_q),
    .hold_slot_phase(u_hold.ho_slot_v_q),
    .hold_slot_open(u_hold.ho_slot_open_q),
    .hold_keep(u_hold.ho_keep)
);
