// Polarization equalizer

module zm_mimo #(
    parameter P = 64,
    parameter NTAPS = 15
) (
    input wire clk,
    input wire rst_n,

    input wire              tr_valid,
    input wire [2*P*12-1:0] tr_xi,
    input wire [2*P*12-1:0] tr_xq,
    input wire [2*P*12-1:0] tr_yi,
    input wire [2*P*12-1:0] tr_yq,
    input wire [       7:0] tr_sb,

    input wire [4:0] cm_pend_taps,

    input wire [(P>1?$clog2(P) : 1)-1:0] sy_shift,
    input wire                           sy_shift_req,

    input wire [4*NTAPS*16-1:0] ad_taps_re,
    input wire [4*NTAPS*16-1:0] ad_taps_im,
    input wire                  ad_taps_load,
    input wire                  ad_taps_mark,
    input wire [      4*16-1:0] ad_rot_re,
    input wire [      4*16-1:0] ad_rot_im,
    input wire                  ad_rot_load,
    input wire [      4*16-1:0] ad_trk_re,
    input wire [      4*16-1:0] ad_trk_im,
    input wire                  ad_trk_load,

    output wire                                mi_valid,
    output wire [                    P*12-1:0] mi_xi,
    output wire [                    P*12-1:0] mi_xq,
    output wire [                    P*12-1:0] mi_yi,
    output wire [                    P*12-1:0] mi_yq,
    output wire [                  36+4*P-1:0] mi_tag,
    output reg  [     (P>1?$clog2(P) : 1)-1:0] mi_shift,
    output wire                                mi_reg_valid,
    output wire [((P<16)?P : 16)*NTAPS*12-1:0] mi_reg_xi,
    output wire [((P<16)?P : 16)*NTAPS*12-1:0] mi_reg_xq,
    output wire [((P<16)?P : 16)*NTAPS*12-1:0] mi_reg_yi,
    output wire [((P<16)?P : 16)*NTAPS*12-1:0] mi_reg_yq
);

  `include "zm_params.vh"
  `include "zm_regs.vh"
  `include "zm_start_taps.vh"

  // lane groups and pipeline depths
  localparam GROUP_LANES = (P < 8) ? P : 8;
  localparam GROUPS = P / GROUP_LANES;
  localparam CENTRE = (NTAPS - 1) / 2;
  localparam ELEM_W = 4 * ZM_SW;
  localparam WINDOW_SAMPLES = 2 * P - 1 + 2 * CENTRE;
  localparam MAT_W = 4 * ZM_TAP_W;
  localparam SET_W = 4 * NTAPS * ZM_TAP_W;
  localparam TRIPLE_W = ZM_TAP_W + 2;
  localparam MAT3_W = 4 * TRIPLE_W;
  localparam SET3_W = 4 * NTAPS * TRIPLE_W;
  localparam [TRIPLE_W-1:0] TAP_THREE = 3 * ZM_TAP_ONE;
  localparam ROT_LAT = 5;
  localparam FIR_LAT = 7;
  localparam TRK_LAT = 5;
  localparam TAIL_LAT = FIR_LAT + TRK_LAT;
  localparam SHIFT_W = ZM_LANE_W;
  localparam MASK_LAT = 1;

  // reset values of the taps and matrices
  localparam [MAT_W-1:0] IDENTITY_RE = {
    ZM_TAP_ONE[ZM_TAP_W-1:0], {2 * ZM_TAP_W{1'b0}}, ZM_TAP_ONE[ZM_TAP_W-1:0]
  };
  localparam [SET_W-1:0] UNIT_TAP = {{SET_W - ZM_TAP_W{1'b0}}, ZM_TAP_ONE[ZM_TAP_W-1:0]} << (CENTRE * ZM_TAP_W);
  localparam [SET_W-1:0] UNIT_TAPS_RE = UNIT_TAP | (UNIT_TAP << (3 * NTAPS * ZM_TAP_W));
  localparam [MAT3_W-1:0] IDENTITY3_RE = {TAP_THREE, {2 * TRIPLE_W{1'b0}}, TAP_THREE};
  localparam [SET3_W-1:0] UNIT_TAP3 = {{SET3_W - TRIPLE_W{1'b0}}, TAP_THREE} << (CENTRE * TRIPLE_W);
  localparam [SET3_W-1:0] UNIT_TAPS3_RE = UNIT_TAP3 | (UNIT_TAP3 << (3 * NTAPS * TRIPLE_W));
  localparam [SET_W-1:0] LOWPASS_TAPS_RE = lowpass_taps(NTAPS);
  localparam [SET3_W-1:0] LOWPASS_TAPS3_RE = lowpass_taps3(NTAPS);
  localparam [SET_W-1:0] RESET_TAPS_RE = (P > 8) ? LOWPASS_TAPS_RE : UNIT_TAPS_RE;
  localparam [SET3_W-1:0] RESET_TAPS3_RE = (P > 8) ? LOWPASS_TAPS3_RE : UNIT_TAPS3_RE;

  // triples of the loaded coefficients
  wire [SET3_W-1:0] mi_ad_taps3_re;
  wire [SET3_W-1:0] mi_ad_taps3_im;
  wire [MAT3_W-1:0] mi_ad_rot3_re;
  wire [MAT3_W-1:0] mi_ad_rot3_im;
  wire [MAT3_W-1:0] mi_ad_trk3_re;
  wire [MAT3_W-1:0] mi_ad_trk3_im;

  // rotation pipeline sideband
  reg [ROT_LAT-1:0] mi_rot_valid_q;
  reg [ZM_SB_W-1:0] mi_rot_sb_q[0:ROT_LAT-1];
  wire [2*P*ELEM_W-1:0] mi_rot_beat_s5;

  // aligned window
  wire mi_al_valid_s6;
  wire [WINDOW_SAMPLES*ELEM_W-1:0] mi_window_s6;
  wire mi_al_tok_s6;
  wire mi_al_moved_s6;
  wire mi_al_slip_s6;
  wire mi_al_mark_s6;
  wire [SHIFT_W-1:0] mi_al_shift_s6;

  // FIR and tracker tail
  reg mi_taps_mark_pend_q;
  wire mi_mark_s6;
  reg [TAIL_LAT-1:0] mi_tail_valid_q;
  reg [TAIL_LAT-1:0] mi_tail_tok_q;
  reg [TAIL_LAT-1:0] mi_tail_moved_q;
  reg [TAIL_LAT-1:0] mi_tail_slip_q;
  reg [TAIL_LAT-1:0] mi_tail_mark_q;
  reg [SHIFT_W-1:0] mi_tail_shift_q[0:TAIL_LAT-2];
  wire [NTAPS-1:0] mi_pend_mask;
  wire [P*ZM_SW-1:0] mi_fir_xi_s13;
  wire [P*ZM_SW-1:0] mi_fir_xq_s13;
  wire [P*ZM_SW-1:0] mi_fir_yi_s13;
  wire [P*ZM_SW-1:0] mi_fir_yq_s13;

  // decode the pending tap count into an active tap mask
  genvar tap;
  generate
    for (tap = 0; tap < NTAPS; tap = tap + 1) begin : g_mask
      localparam integer DISTANCE = (tap > CENTRE) ? tap - CENTRE : CENTRE - tap;
      if (DISTANCE == 0) begin : g_centre
        assign mi_pend_mask[tap] = 1'b1;
      end else begin : g_outer
        assign mi_pend_mask[tap] = (cm_pend_taps[ZM_TAPS_W-1:1] >= DISTANCE[ZM_TAPS_W-2:0]);
      end
    end
  endgenerate

  // triple every coefficient as it is loaded, for the radix-8 multiples
  genvar element;
  generate
    for (element = 0; element < 4 * NTAPS; element = element + 1) begin : g_taps3
      assign mi_ad_taps3_re[element*TRIPLE_W+:TRIPLE_W] = triple(
          ad_taps_re[element*ZM_TAP_W+:ZM_TAP_W]
      );
      assign mi_ad_taps3_im[element*TRIPLE_W+:TRIPLE_W] = triple(
          ad_taps_im[element*ZM_TAP_W+:ZM_TAP_W]
      );
    end
    for (element = 0; element < 4; element = element + 1) begin : g_mat3
      assign mi_ad_rot3_re[element*TRIPLE_W+:TRIPLE_W] = triple(
          ad_rot_re[element*ZM_TAP_W+:ZM_TAP_W]
      );
      assign mi_ad_rot3_im[element*TRIPLE_W+:TRIPLE_W] = triple(
          ad_rot_im[element*ZM_TAP_W+:ZM_TAP_W]
      );
      assign mi_ad_trk3_re[element*TRIPLE_W+:TRIPLE_W] = triple(
          ad_trk_re[element*ZM_TAP_W+:ZM_TAP_W]
      );
      assign mi_ad_trk3_im[element*TRIPLE_W+:TRIPLE_W] = triple(
          ad_trk_im[element*ZM_TAP_W+:ZM_TAP_W]
      );
    end
  endgenerate

  // delay the beat qualifiers through the rotation stage
  integer stage;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mi_rot_valid_q <= {ROT_LAT{1'b0}};
      for (stage = 0; stage < ROT_LAT; stage = stage + 1) begin
        mi_rot_sb_q[stage] <= {ZM_SB_W{1'b0}};
      end
    end else begin
      mi_rot_valid_q <= {mi_rot_valid_q[ROT_LAT-2:0], tr_valid};
      mi_rot_sb_q[0] <= tr_valid ? tr_sb : {ZM_SB_W{1'b0}};
      for (stage = 1; stage < ROT_LAT; stage = stage + 1) begin
        mi_rot_sb_q[stage] <= mi_rot_sb_q[stage-1];
      end
    end
  end

  genvar group;
  genvar lane;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      reg [SET_W-1:0] mi_taps_re_q;
      reg [SET_W-1:0] mi_taps_im_q;
      reg [MAT_W-1:0] mi_trk_re_q;
      reg [MAT_W-1:0] mi_trk_im_q;
      reg [SET3_W-1:0] mi_taps3_re_q;
      reg [SET3_W-1:0] mi_taps3_im_q;
      reg [MAT3_W-1:0] mi_trk3_re_q;
      reg [MAT3_W-1:0] mi_trk3_im_q;
      wire [NTAPS*(MASK_LAT+1)-1:0] mi_mask_slices;

      // group copies of the broadcast sets
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mi_taps_re_q  <= RESET_TAPS_RE;
          mi_taps_im_q  <= {SET_W{1'b0}};
          mi_trk_re_q   <= IDENTITY_RE;
          mi_trk_im_q   <= {MAT_W{1'b0}};
          mi_taps3_re_q <= RESET_TAPS3_RE;
          mi_taps3_im_q <= {SET3_W{1'b0}};
          mi_trk3_re_q  <= IDENTITY3_RE;
          mi_trk3_im_q  <= {MAT3_W{1'b0}};
        end else begin
          if (ad_taps_load) begin
            mi_taps_re_q  <= ad_taps_re;
            mi_taps_im_q  <= ad_taps_im;
            mi_taps3_re_q <= mi_ad_taps3_re;
            mi_taps3_im_q <= mi_ad_taps3_im;
          end
          if (ad_trk_load) begin
            mi_trk_re_q  <= ad_trk_re;
            mi_trk_im_q  <= ad_trk_im;
            mi_trk3_re_q <= mi_ad_trk3_re;
            mi_trk3_im_q <= mi_ad_trk3_im;
          end
        end
      end

      // active tap count, switched by the aligned token
      zm_commit_stage #(
          .WIDTH      (NTAPS),
          .LAT        (MASK_LAT),
          .RESET_VALUE({NTAPS{1'b1}})
      ) u_taps_commit (
          .clk     (clk),
          .rst_n   (rst_n),
          .cs_valid(mi_al_valid_s6),
          .cs_tok  (mi_al_tok_s6),
          .cs_pend (mi_pend_mask),
          .cs_value(mi_mask_slices)
      );

      // rotate the group's input samples
      for (
          lane = 2 * GROUP_LANES * group; lane < 2 * GROUP_LANES * (group + 1); lane = lane + 1
      ) begin : g_rot
        reg [ MAT_W-1:0] mi_rot_re_q;
        reg [ MAT_W-1:0] mi_rot_im_q;
        reg [MAT3_W-1:0] mi_rot3_re_q;
        reg [MAT3_W-1:0] mi_rot3_im_q;

        // Load a copy of the rotation matrix for every matrix instance, so that
        // each copy drives only its own products. The keep stops Yosys from
        // merging the identical copies back into one register.
        (* keep *)
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            mi_rot_re_q  <= IDENTITY_RE;
            mi_rot_im_q  <= {MAT_W{1'b0}};
            mi_rot3_re_q <= IDENTITY3_RE;
            mi_rot3_im_q <= {MAT3_W{1'b0}};
          end else begin
            if (ad_rot_load) begin
              mi_rot_re_q  <= ad_rot_re;
              mi_rot_im_q  <= ad_rot_im;
              mi_rot3_re_q <= mi_ad_rot3_re;
              mi_rot3_im_q <= mi_ad_rot3_im;
            end
          end
        end

        zm_mimo_mat u_rot (
            .clk        (clk),
            .mt_mat_re  (mi_rot_re_q),
            .mt_mat_im  (mi_rot_im_q),
            .mt_mat3_re (mi_rot3_re_q),
            .mt_mat3_im (mi_rot3_im_q),
            .mt_x_re    (tr_xi[lane*ZM_SW+:ZM_SW]),
            .mt_x_im    (tr_xq[lane*ZM_SW+:ZM_SW]),
            .mt_y_re    (tr_yi[lane*ZM_SW+:ZM_SW]),
            .mt_y_im    (tr_yq[lane*ZM_SW+:ZM_SW]),
            .mt_out_x_re(mi_rot_beat_s5[lane*ELEM_W+:ZM_SW]),
            .mt_out_x_im(mi_rot_beat_s5[lane*ELEM_W+ZM_SW+:ZM_SW]),
            .mt_out_y_re(mi_rot_beat_s5[lane*ELEM_W+2*ZM_SW+:ZM_SW]),
            .mt_out_y_im(mi_rot_beat_s5[lane*ELEM_W+3*ZM_SW+:ZM_SW])
        );
      end

      // FIR and tracker per output lane
      for (
          lane = GROUP_LANES * group; lane < GROUP_LANES * (group + 1); lane = lane + 1
      ) begin : g_lane
        wire [NTAPS*ZM_SW-1:0] mi_tap_xi_s6;
        wire [NTAPS*ZM_SW-1:0] mi_tap_xq_s6;
        wire [NTAPS*ZM_SW-1:0] mi_tap_yi_s6;
        wire [NTAPS*ZM_SW-1:0] mi_tap_yq_s6;

        // tap n takes window sample 2k + 2C - n
        for (tap = 0; tap < NTAPS; tap = tap + 1) begin : g_tap
          localparam SAMPLE = 2 * lane + 2 * CENTRE - tap;
          assign mi_tap_xi_s6[tap*ZM_SW+:ZM_SW] = mi_window_s6[SAMPLE*ELEM_W+:ZM_SW];
          assign mi_tap_xq_s6[tap*ZM_SW+:ZM_SW] = mi_window_s6[SAMPLE*ELEM_W+ZM_SW+:ZM_SW];
          assign mi_tap_yi_s6[tap*ZM_SW+:ZM_SW] = mi_window_s6[SAMPLE*ELEM_W+2*ZM_SW+:ZM_SW];
          assign mi_tap_yq_s6[tap*ZM_SW+:ZM_SW] = mi_window_s6[SAMPLE*ELEM_W+3*ZM_SW+:ZM_SW];
        end

        zm_mimo_lane #(
            .NTAPS(NTAPS)
        ) u_lane (
            .clk        (clk),
            .fl_x_re    (mi_tap_xi_s6),
            .fl_x_im    (mi_tap_xq_s6),
            .fl_y_re    (mi_tap_yi_s6),
            .fl_y_im    (mi_tap_yq_s6),
            .fl_taps_re (mi_taps_re_q),
            .fl_taps_im (mi_taps_im_q),
            .fl_taps3_re(mi_taps3_re_q),
            .fl_taps3_im(mi_taps3_im_q),
            .fl_mask_s1 (mi_mask_slices[MASK_LAT*NTAPS+:NTAPS]),
            .fl_out_x_re(mi_fir_xi_s13[lane*ZM_SW+:ZM_SW]),
            .fl_out_x_im(mi_fir_xq_s13[lane*ZM_SW+:ZM_SW]),
            .fl_out_y_re(mi_fir_yi_s13[lane*ZM_SW+:ZM_SW]),
            .fl_out_y_im(mi_fir_yq_s13[lane*ZM_SW+:ZM_SW])
        );

        zm_mimo_mat u_trk (
            .clk        (clk),
            .mt_mat_re  (mi_trk_re_q),
            .mt_mat_im  (mi_trk_im_q),
            .mt_mat3_re (mi_trk3_re_q),
            .mt_mat3_im (mi_trk3_im_q),
            .mt_x_re    (mi_fir_xi_s13[lane*ZM_SW+:ZM_SW]),
            .mt_x_im    (mi_fir_xq_s13[lane*ZM_SW+:ZM_SW]),
            .mt_y_re    (mi_fir_yi_s13[lane*ZM_SW+:ZM_SW]),
            .mt_y_im    (mi_fir_yq_s13[lane*ZM_SW+:ZM_SW]),
            .mt_out_x_re(mi_xi[lane*ZM_SW+:ZM_SW]),
            .mt_out_x_im(mi_xq[lane*ZM_SW+:ZM_SW]),
            .mt_out_y_re(mi_yi[lane*ZM_SW+:ZM_SW]),
            .mt_out_y_im(mi_yq[lane*ZM_SW+:ZM_SW])
        );
      end
    end
  endgenerate

  // shift the window into frame alignment
  zm_mimo_align #(
      .P    (P),
      .NTAPS(NTAPS)
  ) u_align (
      .clk         (clk),
      .rst_n       (rst_n),
      .al_in_valid (mi_rot_valid_q[ROT_LAT-1]),
      .al_in_beat  (mi_rot_beat_s5),
      .al_in_sb    (mi_rot_sb_q[ROT_LAT-1]),
      .al_shift_new(sy_shift),
      .al_shift_req(sy_shift_req),
      .al_valid_q  (mi_al_valid_s6),
      .al_window_q (mi_window_s6),
      .al_tok_q    (mi_al_tok_s6),
      .al_moved_q  (mi_al_moved_s6),
      .al_slip_q   (mi_al_slip_s6),
      .al_mark_q   (mi_al_mark_s6),
      .al_shift_q  (mi_al_shift_s6)
  );

  // mark the first beat that uses a marked tap set
  assign mi_mark_s6 = mi_al_valid_s6 && (mi_al_mark_s6 || mi_taps_mark_pend_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mi_taps_mark_pend_q <= 1'b0;
    end else begin
      mi_taps_mark_pend_q <= (ad_taps_load && ad_taps_mark) ||
          (mi_taps_mark_pend_q && !mi_al_valid_s6);
    end
  end

  // carry the beat qualifiers to the output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mi_tail_valid_q <= {TAIL_LAT{1'b0}};
      mi_tail_tok_q   <= {TAIL_LAT{1'b0}};
      mi_tail_moved_q <= {TAIL_LAT{1'b0}};
      mi_tail_slip_q  <= {TAIL_LAT{1'b0}};
      mi_tail_mark_q  <= {TAIL_LAT{1'b0}};
      for (stage = 0; stage < TAIL_LAT - 1; stage = stage + 1) begin
        mi_tail_shift_q[stage] <= {SHIFT_W{1'b0}};
      end
    end else begin
      mi_tail_valid_q <= {mi_tail_valid_q[TAIL_LAT-2:0], mi_al_valid_s6};
      mi_tail_tok_q <= {mi_tail_tok_q[TAIL_LAT-2:0], mi_al_tok_s6};
      mi_tail_moved_q <= {mi_tail_moved_q[TAIL_LAT-2:0], mi_al_moved_s6};
      mi_tail_slip_q <= {mi_tail_slip_q[TAIL_LAT-2:0], mi_al_slip_s6};
      mi_tail_mark_q <= {mi_tail_mark_q[TAIL_LAT-2:0], mi_mark_s6};
      mi_tail_shift_q[0] <= mi_al_shift_s6;
      for (stage = 1; stage < TAIL_LAT - 1; stage = stage + 1) begin
        mi_tail_shift_q[stage] <= mi_tail_shift_q[stage-1];
      end
    end
  end

  // hold the shift of the last output beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mi_shift <= {SHIFT_W{1'b0}};
    end else begin
      if (mi_tail_valid_q[TAIL_LAT-2]) begin
        mi_shift <= mi_tail_shift_q[TAIL_LAT-2];
      end
    end
  end

  assign mi_valid = mi_tail_valid_q[TAIL_LAT-1];
  assign mi_tag[ZM_TAG_TOK] = mi_tail_tok_q[TAIL_LAT-1];
  assign mi_tag[ZM_TAG_SLIP] = mi_tail_slip_q[TAIL_LAT-1];
  assign mi_tag[ZM_TAG_MARK] = mi_tail_mark_q[TAIL_LAT-1];
  assign mi_tag[ZM_TAG_TRN] = 1'b0;
  assign mi_tag[ZM_TAG_PLT] = 1'b0;
  assign mi_tag[ZM_TAG_SOF] = 1'b0;
  assign mi_tag[ZM_TAG_MOVED] = mi_tail_moved_q[TAIL_LAT-1];
  assign mi_tag[ZM_TAG_W-1:ZM_TAG_MOVED+1] = {ZM_TAG_W - ZM_TAG_MOVED - 1{1'b0}};

  // regressors of the adaptation lanes
  assign mi_reg_valid = mi_al_valid_s6;

  genvar reg_lane;
  generate
    for (reg_lane = 0; reg_lane < ZM_NADAPT; reg_lane = reg_lane + 1) begin : g_reg_lane
      for (tap = 0; tap < NTAPS; tap = tap + 1) begin : g_reg_tap
        localparam SAMPLE = 2 * reg_lane + 2 * CENTRE - tap;
        localparam SLOT = (reg_lane * NTAPS + tap) * ZM_SW;
        assign mi_reg_xi[SLOT+:ZM_SW] = mi_window_s6[SAMPLE*ELEM_W+:ZM_SW];
        assign mi_reg_xq[SLOT+:ZM_SW] = mi_window_s6[SAMPLE*ELEM_W+ZM_SW+:ZM_SW];
        assign mi_reg_yi[SLOT+:ZM_SW] = mi_window_s6[SAMPLE*ELEM_W+2*ZM_SW+:ZM_SW];
        assign mi_reg_yq[SLOT+:ZM_SW] = mi_window_s6[SAMPLE*ELEM_W+3*ZM_SW+:ZM_SW];
      end
    end
  endgenerate

  // hxx and hyy of the low-pass start taps, and their triples
  function [SET_W-1:0] lowpass_taps;
    input integer count;
    integer index;
    integer distance;
    reg [ZM_TAP_W-1:0] value;
    begin
      lowpass_taps = {SET_W{1'b0}};
      for (index = 0; index < count; index = index + 1) begin
        distance = (index > CENTRE) ? index - CENTRE : CENTRE - index;
        value = zm_start_tap(distance);
        lowpass_taps[index*ZM_TAP_W+:ZM_TAP_W] = value;
        lowpass_taps[(3*count+index)*ZM_TAP_W+:ZM_TAP_W] = value;
      end
    end
  endfunction

  function [SET3_W-1:0] lowpass_taps3;
    input integer count;
    integer index;
    integer distance;
    reg [TRIPLE_W-1:0] value;
    begin
      lowpass_taps3 = {SET3_W{1'b0}};
      for (index = 0; index < count; index = index + 1) begin
        distance = (index > CENTRE) ? index - CENTRE : CENTRE - index;
        value = triple(zm_start_tap(distance));
        lowpass_taps3[index*TRIPLE_W+:TRIPLE_W] = value;
        lowpass_taps3[(3*count+index)*TRIPLE_W+:TRIPLE_W] = value;
      end
    end
  endfunction

  function [TRIPLE_W-1:0] triple;
    input [ZM_TAP_W-1:0] value;
    begin
      triple = {{2{value[ZM_TAP_W-1]}}, value} + {value[ZM_TAP_W-1], value, 1'b0};
    end
  endfunction

endmodule
