// Two-block hold with slip correction

module zm_cpr_hold #(
    parameter P = 8,
    parameter NPHASES = 32,
    parameter SIDE_W = 1
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             ho_clear,
    input  wire                             ho_valid,
    input  wire                             ho_next_valid,
    input  wire [                 P*12-1:0] ho_xi,
    input  wire [                 P*12-1:0] ho_xq,
    input  wire [                 P*12-1:0] ho_yi,
    input  wire [                 P*12-1:0] ho_yq,
    input  wire [                  P*2-1:0] ho_quarter_x,
    input  wire [                  P*2-1:0] ho_quarter_y,
    input  wire [P*($clog2(NPHASES)+2)-1:0] ho_phase_x,
    input  wire [P*($clog2(NPHASES)+2)-1:0] ho_phase_y,
    input  wire [P*($clog2(NPHASES)+2)-1:0] ho_next_phase_x,
    input  wire [P*($clog2(NPHASES)+2)-1:0] ho_next_phase_y,
    input  wire                             ho_ref_x,
    input  wire                             ho_ref_y,
    input  wire                             ho_ref_last,
    input  wire                             ho_next_ref_last,
    input  wire [                      1:0] ho_qref_x,
    input  wire [                      1:0] ho_qref_y,
    input  wire [                      1:0] ho_off_x,
    input  wire [                      1:0] ho_off_y,
    input  wire [                      1:0] ho_quad_x,
    input  wire [                      1:0] ho_quad_y,
    input  wire                             ho_corr_x,
    input  wire                             ho_corr_y,
    input  wire [               SIDE_W-1:0] ho_side,
    output wire [                      1:0] ho_err_x,
    output wire [                      1:0] ho_err_y,
    output wire                             ho_usable_x,
    output wire                             ho_usable_y,
    output wire [                  P*2-1:0] ho_entry_t_x,
    output wire [                  P*2-1:0] ho_entry_t_y,
    output reg                              ho_out_valid,
    output reg  [                 P*12-1:0] ho_out_xi,
    output reg  [                 P*12-1:0] ho_out_xq,
    output reg  [                 P*12-1:0] ho_out_yi,
    output reg  [                 P*12-1:0] ho_out_yq,
    output reg  [                  P*2-1:0] ho_out_t_x,
    output reg  [                  P*2-1:0] ho_out_t_y,
    output reg  [               SIDE_W-1:0] ho_out_side
);

  `include "zm_params.vh"

  // Hold two blocks, so the first pilot after a training still finds every
  // symbol after the last pilot before it.
  localparam SLOTS = 2 * ZM_BLK_LEN / P;
  localparam SYM_W = 4 * ZM_SYM_BUS;
  localparam TOTAL = (SLOTS + 1) * P;
  localparam V_W = $clog2(NPHASES) + 2;
  localparam RECENT = 2 * P;
  localparam BASE = TOTAL - RECENT;

  reg [SLOTS-1:0] ho_slot_beat_q;
  reg [SYM_W-1:0] ho_slot_sym_q[0:SLOTS-1];
  reg [SIDE_W-1:0] ho_slot_side_q[0:SLOTS-1];
  reg [P*2-1:0] ho_slot_t_q[0:1][0:SLOTS-1];
  reg [P-1:0] ho_slot_open_q[0:1][0:SLOTS-1];
  reg [P*2-1:0] ho_slot_t[0:1][0:SLOTS-1];
  reg [P-1:0] ho_slot_open[0:1][0:SLOTS-1];
  reg [P*V_W-1:0] ho_slot_v_q[0:1][0:SLOTS-1];
  reg [V_W-1:0] ho_anchor_q[0:1];
  reg [P*2-1:0] ho_in_t[0:1];
  reg [P-1:0] ho_in_open[0:1];
  reg [P-1:0] ho_held_near[0:1][0:SLOTS-1];
  reg [P-1:0] ho_entry_near[0:1];
  reg [TOTAL-1:0] ho_kept_near[0:1];
  reg [TOTAL-1:0] ho_kept_keep[0:1];
  reg [RECENT-1:0] ho_moved_near[0:1];
  reg [RECENT-1:0] ho_moved_keep[0:1];
  reg [TOTAL-1:0] ho_keep_q[0:1];
  reg [RECENT-1:0] ho_moved_keep_q[0:1];
  reg [1:0] ho_moved_q;
  reg ho_shift_q;
  reg [TOTAL-1:0] ho_keep[0:1];
  wire [P*2-1:0] ho_quarter[0:1];
  wire [P*V_W-1:0] ho_phase[0:1];
  wire [P*V_W-1:0] ho_next_phase[0:1];
  wire [V_W-1:0] ho_r1[0:1];
  wire [V_W-1:0] ho_next_r1[0:1];
  wire [V_W-1:0] ho_moved_anchor[0:1];
  wire signed [V_W-1:0] ho_kept_span[0:1];
  wire signed [V_W-1:0] ho_moved_span[0:1];
  wire [1:0] ho_off[0:1];
  wire [1:0] ho_quad[0:1];
  wire [1:0] ho_qref[0:1];
  wire ho_corr[0:1];
  wire ho_ref[0:1];
  wire [1:0] ho_err[0:1];
  wire ho_usable[0:1];
  wire [P*12-1:0] ho_ref_i[0:1];
  wire [P*12-1:0] ho_ref_q[0:1];
  integer pol;
  integer slot;
  integer lane;
  integer position;
  integer level;

  assign ho_quarter[0] = ho_quarter_x;
  assign ho_quarter[1] = ho_quarter_y;
  assign ho_phase[0] = ho_phase_x;
  assign ho_phase[1] = ho_phase_y;
  assign ho_next_phase[0] = ho_next_phase_x;
  assign ho_next_phase[1] = ho_next_phase_y;
  assign ho_off[0] = ho_off_x;
  assign ho_off[1] = ho_off_y;
  assign ho_quad[0] = ho_quad_x;
  assign ho_quad[1] = ho_quad_y;
  assign ho_qref[0] = ho_qref_x;
  assign ho_qref[1] = ho_qref_y;
  assign ho_ref[0] = ho_ref_x;
  assign ho_ref[1] = ho_ref_y;
  assign ho_corr[0] = ho_corr_x;
  assign ho_corr[1] = ho_corr_y;
  assign ho_ref_i[0] = ho_xi;
  assign ho_ref_q[0] = ho_xq;
  assign ho_ref_i[1] = ho_yi;
  assign ho_ref_q[1] = ho_yq;

  genvar gpol;
  genvar glane;
  generate
    for (gpol = 0; gpol < 2; gpol = gpol + 1) begin : g_err
      wire [P*2-1:0] ho_t_in;
      wire [1:0] ho_ref_t;
      wire ho_sign_i;
      wire ho_sign_q;
      wire [11:0] ho_lane_i;
      wire [11:0] ho_lane_q;
      wire [11:0] ho_abs_i;
      wire [11:0] ho_abs_q;
      wire [13:0] ho_small;
      wire [13:0] ho_large;

      // quarter count of every entering symbol
      for (glane = 0; glane < P; glane = glane + 1) begin : g_lane
        assign ho_t_in[glane*2+:2] = ho_quarter[gpol][glane*2+:2] + ho_off[gpol] + ho_quad[gpol];
      end

      // unwrapped phase of the reference lane
      assign ho_r1[gpol] = ho_ref_last ? ho_phase[gpol][(P-1)*V_W+:V_W] : ho_phase[gpol][V_W-1:0];

      // span of the next beat from either anchor it can meet
      assign ho_next_r1[gpol] = ho_next_ref_last ?
          ho_next_phase[gpol][(P-1)*V_W+:V_W] : ho_next_phase[gpol][V_W-1:0];
      assign ho_moved_anchor[gpol] = ho_clear ? {V_W{1'b0}} : ho_r1[gpol];
      assign ho_kept_span[gpol] = ho_next_r1[gpol] - ho_anchor_q[gpol];
      assign ho_moved_span[gpol] = ho_next_r1[gpol] - ho_moved_anchor[gpol];

      // quadrant error of the reference lane
      assign ho_ref_t = ho_ref_last ? ho_t_in[(P-1)*2+:2] : ho_t_in[1:0];
      assign ho_sign_i = ho_ref_last ? ho_ref_i[gpol][P*12-1] : ho_ref_i[gpol][11];
      assign ho_sign_q = ho_ref_last ? ho_ref_q[gpol][P*12-1] : ho_ref_q[gpol][11];
      assign ho_err[gpol] = {ho_sign_q, ho_sign_i ^ ho_sign_q} - ho_ref_t - ho_qref[gpol];

      // a reference more than about 31 degrees off its diagonal is not used
      assign ho_lane_i = ho_ref_last ? ho_ref_i[gpol][(P-1)*12+:12] : ho_ref_i[gpol][11:0];
      assign ho_lane_q = ho_ref_last ? ho_ref_q[gpol][(P-1)*12+:12] : ho_ref_q[gpol][11:0];
      assign ho_abs_i = ho_lane_i[11] ? (~ho_lane_i + 1'b1) : ho_lane_i;
      assign ho_abs_q = ho_lane_q[11] ? (~ho_lane_q + 1'b1) : ho_lane_q;
      assign ho_small = {2'b00, (ho_abs_i < ho_abs_q) ? ho_abs_i : ho_abs_q};
      assign ho_large = {2'b00, (ho_abs_i < ho_abs_q) ? ho_abs_q : ho_abs_i};
      assign ho_usable[gpol] = (ho_small << 2) >= ho_large;
    end
  endgenerate

  assign ho_err_x = ho_err[0];
  assign ho_err_y = ho_err[1];
  assign ho_usable_x = ho_usable[0];
  assign ho_usable_y = ho_usable[1];
  assign ho_entry_t_x = g_err[0].ho_t_in;
  assign ho_entry_t_y = g_err[1].ho_t_in;

  // Search one clock ahead of the beat that uses the result, once against
  // the anchor as it stands and once against the anchor that a reference or
  // a clear in this clock sets. The open bits are left out of the search
  // because the open symbols are always the newest ones in the hold.
  always @(*) begin
    for (pol = 0; pol < 2; pol = pol + 1) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        for (lane = 0; lane < P; lane = lane + 1) begin
          ho_held_near[pol][slot][lane] =
              is_near(ho_slot_v_q[pol][slot][lane*V_W+:V_W], ho_anchor_q[pol], ho_kept_span[pol]);
        end
      end
      for (lane = 0; lane < P; lane = lane + 1) begin
        ho_entry_near[pol][lane] =
            is_near(ho_phase[pol][lane*V_W+:V_W], ho_anchor_q[pol], ho_kept_span[pol]);
        ho_kept_near[pol][SLOTS*P+lane] = ho_next_ref_last &&
            is_near(ho_next_phase[pol][lane*V_W+:V_W], ho_anchor_q[pol], ho_kept_span[pol]);
        ho_moved_near[pol][lane] =
            is_near(ho_phase[pol][lane*V_W+:V_W], ho_moved_anchor[pol], ho_moved_span[pol]);
        ho_moved_near[pol][P+lane] = ho_next_ref_last &&
            is_near(ho_next_phase[pol][lane*V_W+:V_W], ho_moved_anchor[pol], ho_moved_span[pol]);
      end

      // place the held symbols as they sit in the next clock
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        for (lane = 0; lane < P; lane = lane + 1) begin
          if (!ho_shift_q) begin
            ho_kept_near[pol][(SLOTS-1-slot)*P+lane] = ho_held_near[pol][slot][lane];
          end else if (slot == 0) begin
            ho_kept_near[pol][(SLOTS-1-slot)*P+lane] = ho_entry_near[pol][lane];
          end else begin
            ho_kept_near[pol][(SLOTS-1-slot)*P+lane] = ho_held_near[pol][slot-1][lane];
          end
        end
      end

      // keep every symbol up to the last near one, doubling the reach each level
      ho_kept_keep[pol]  = ho_kept_near[pol];
      ho_moved_keep[pol] = ho_moved_near[pol];
      for (level = 1; level < TOTAL; level = level * 2) begin
        ho_kept_keep[pol]  = ho_kept_keep[pol] | (ho_kept_keep[pol] >> level);
        ho_moved_keep[pol] = ho_moved_keep[pol] | (ho_moved_keep[pol] >> level);
      end
    end
  end

  // register both searches and whether the anchor moves
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ho_moved_q <= 2'b00;
    end else begin
      for (pol = 0; pol < 2; pol = pol + 1) begin
        ho_moved_q[pol] <= ho_clear | ho_ref[pol];
      end
    end
  end

  // The search takes the shift from its own copy of the entry valid, which
  // keeps it off the enable tree of the hold registers.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ho_shift_q <= 1'b0;
    end else begin
      ho_shift_q <= ho_next_valid;
    end
  end

  always @(posedge clk) begin
    for (pol = 0; pol < 2; pol = pol + 1) begin
      ho_keep_q[pol] <= ho_kept_keep[pol];
      ho_moved_keep_q[pol] <= ho_moved_keep[pol];
    end
  end

  // take the search that matches the anchor
  always @(*) begin
    for (pol = 0; pol < 2; pol = pol + 1) begin
      for (position = 0; position < BASE; position = position + 1) begin
        ho_keep[pol][position] = ho_moved_q[pol] | ho_keep_q[pol][position];
      end
      for (position = BASE; position < TOTAL; position = position + 1) begin
        ho_keep[pol][position] = ho_moved_q[pol] ?
            ho_moved_keep_q[pol][position-BASE] : ho_keep_q[pol][position];
      end
    end
  end

  // correct and close the open symbols
  always @(*) begin
    for (pol = 0; pol < 2; pol = pol + 1) begin
      for (lane = 0; lane < P; lane = lane + 1) begin
        ho_in_open[pol][lane]   = 1'b1;
        ho_in_t[pol][lane*2+:2] = ho_quarter[pol][lane*2+:2] + ho_off[pol] + ho_quad[pol];
        if (ho_ref[pol] && ho_corr[pol] && !(ho_ref_last && ho_keep[pol][SLOTS*P+lane])) begin
          ho_in_t[pol][lane*2+:2] = ho_in_t[pol][lane*2+:2] + ho_err[pol];
        end
      end
      if (ho_ref[pol]) begin
        if (ho_ref_last) begin
          ho_in_open[pol] = {P{1'b0}};
        end else begin
          ho_in_open[pol][0] = 1'b0;
        end
      end
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        for (lane = 0; lane < P; lane = lane + 1) begin
          ho_slot_t[pol][slot][lane*2+:2] = ho_slot_t_q[pol][slot][lane*2+:2] + ho_quad[pol];
          if (ho_ref[pol] && ho_corr[pol] && ho_slot_open_q[pol][slot][lane] &&
              !ho_keep[pol][(SLOTS-1-slot)*P+lane]) begin
            ho_slot_t[pol][slot][lane*2+:2] = ho_slot_t[pol][slot][lane*2+:2] + ho_err[pol];
          end
        end
        ho_slot_open[pol][slot] = ho_ref[pol] ? {P{1'b0}} : ho_slot_open_q[pol][slot];
      end
    end
  end

  // move the anchor to every used reference
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ho_anchor_q[0] <= {V_W{1'b0}};
      ho_anchor_q[1] <= {V_W{1'b0}};
    end else begin
      for (pol = 0; pol < 2; pol = pol + 1) begin
        if (ho_clear) begin
          ho_anchor_q[pol] <= {V_W{1'b0}};
        end else if (ho_ref[pol]) begin
          ho_anchor_q[pol] <= ho_r1[pol];
        end
      end
    end
  end

  // shift on every entering beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ho_slot_beat_q <= {SLOTS{1'b0}};
      ho_out_valid   <= 1'b0;
      for (pol = 0; pol < 2; pol = pol + 1) begin
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          ho_slot_open_q[pol][slot] <= {P{1'b0}};
          ho_slot_t_q[pol][slot] <= {2 * P{1'b0}};
        end
      end
    end else begin
      ho_out_valid <= ho_valid & ho_slot_beat_q[SLOTS-1];
      if (ho_valid) begin
        ho_slot_beat_q[0] <= 1'b1;
        for (slot = 1; slot < SLOTS; slot = slot + 1) begin
          ho_slot_beat_q[slot] <= ho_slot_beat_q[slot-1];
        end
        for (pol = 0; pol < 2; pol = pol + 1) begin
          ho_slot_t_q[pol][0] <= ho_in_t[pol];
          ho_slot_open_q[pol][0] <= ho_clear ? {P{1'b0}} : ho_in_open[pol];
          for (slot = 1; slot < SLOTS; slot = slot + 1) begin
            ho_slot_t_q[pol][slot] <= ho_slot_t[pol][slot-1];
            ho_slot_open_q[pol][slot] <= ho_clear ? {P{1'b0}} : ho_slot_open[pol][slot-1];
          end
        end
      end else if (ho_clear) begin
        for (pol = 0; pol < 2; pol = pol + 1) begin
          for (slot = 0; slot < SLOTS; slot = slot + 1) begin
            ho_slot_open_q[pol][slot] <= {P{1'b0}};
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (ho_valid) begin
      ho_slot_sym_q[0]  <= {ho_yq, ho_yi, ho_xq, ho_xi};
      ho_slot_side_q[0] <= ho_side;
      ho_slot_v_q[0][0] <= ho_phase_x;
      ho_slot_v_q[1][0] <= ho_phase_y;
      for (slot = 1; slot < SLOTS; slot = slot + 1) begin
        ho_slot_sym_q[slot]  <= ho_slot_sym_q[slot-1];
        ho_slot_side_q[slot] <= ho_slot_side_q[slot-1];
        ho_slot_v_q[0][slot] <= ho_slot_v_q[0][slot-1];
        ho_slot_v_q[1][slot] <= ho_slot_v_q[1][slot-1];
      end
      {ho_out_yq, ho_out_yi, ho_out_xq, ho_out_xi} <= ho_slot_sym_q[SLOTS-1];
      ho_out_side <= ho_slot_side_q[SLOTS-1];
      ho_out_t_x <= ho_slot_t[0][SLOTS-1];
      ho_out_t_y <= ho_slot_t[1][SLOTS-1];
    end
  end

  // true when the symbol lies on the anchor side of the midpoint
  function automatic is_near;
    input [V_W-1:0] phase;
    input [V_W-1:0] anchor;
    input signed [V_W-1:0] span;
    reg signed [V_W-1:0] offset;
    reg signed [V_W+1:0] side;
    begin
      offset  = phase - anchor;
      side    = $signed({offset[V_W-1], offset, 1'b0}) - $signed({{2{span[V_W-1]}}, span});
      is_near = ((span > 0) && (side < 0)) || ((span < 0) && (side > 0));
    end
  endfunction

endmodule
