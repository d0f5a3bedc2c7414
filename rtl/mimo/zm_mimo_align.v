// Alignment window and token placement

module zm_mimo_align #(
    parameter P = 8,
    parameter NTAPS = 15
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           al_in_valid,
    input  wire [           2*P*12*4-1:0] al_in_beat,
    input  wire [                    7:0] al_in_sb,
    input  wire [(P>1?$clog2(P) : 1)-1:0] al_shift_new,
    input  wire                           al_shift_req,
    output reg                            al_valid_q,
    output reg  [ (2*P-1+NTAPS-1)*48-1:0] al_window_q,
    output reg                            al_tok_q,
    output reg                            al_moved_q,
    output reg                            al_slip_q,
    output reg                            al_mark_q,
    output reg  [(P>1?$clog2(P) : 1)-1:0] al_shift_q
);

  `include "zm_params.vh"

  // window geometry
  localparam ELEM_W = 4 * ZM_SW;
  localparam CENTRE = (NTAPS - 1) / 2;
  localparam BEAT_SAMPLES = 2 * P;
  localparam LOOKAHEAD = (4 * P - 4 + CENTRE) / BEAT_SAMPLES;
  localparam HIST_SAMPLES = BEAT_SAMPLES * LOOKAHEAD + CENTRE;
  localparam OUT_SAMPLES = 2 * P - 1 + 2 * CENTRE;
  localparam LEVELS = ZM_LANE_W;
  localparam SHIFT_W = ZM_LANE_W;
  localparam FILL_W = $clog2(LOOKAHEAD + 1);
  localparam [FILL_W-1:0] FILL_FULL = LOOKAHEAD[FILL_W-1:0];

  reg [HIST_SAMPLES*ELEM_W-1:0] al_hist_q;
  reg [ZM_SB_W-1:0] al_sb_hist_q[0:LOOKAHEAD-1];
  reg al_pend_q;
  reg [SHIFT_W-1:0] al_pend_shift_q;
  reg [SHIFT_W-1:0] al_shift_use_q;
  reg al_tok_carry_q;
  reg [FILL_W-1:0] al_fill_q;
  wire al_primed;

  wire al_apply;
  wire [SHIFT_W-1:0] al_shift_next;
  wire [ZM_SB_W-1:0] al_base_sb;
  wire al_base_tok;
  wire [ZM_SB_LANE_W-1:0] al_base_lane;
  wire [ZM_SB_LANE_W-1:0] al_shift_lane;
  wire al_tok_here;
  wire al_tok_later;
  wire al_tok_early;

  // pick the shift for this beat
  assign al_apply = al_shift_req || al_pend_q;
  assign al_shift_next = al_shift_req ? al_shift_new : (al_pend_q ? al_pend_shift_q : al_shift_use_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_pend_q <= 1'b0;
      al_pend_shift_q <= {SHIFT_W{1'b0}};
      al_shift_use_q <= {SHIFT_W{1'b0}};
    end else if (al_in_valid) begin
      al_pend_q <= 1'b0;
      al_shift_use_q <= al_shift_next;
    end else if (al_shift_req) begin
      al_pend_q <= 1'b1;
      al_pend_shift_q <= al_shift_new;
    end
  end

  // keep the older beats, only on valid beats
  integer beat;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (beat = 0; beat < HIST_SAMPLES; beat = beat + 1) begin
        al_hist_q[beat*ELEM_W+:ELEM_W] <= {ELEM_W{1'b0}};
      end
      for (beat = 0; beat < LOOKAHEAD; beat = beat + 1) begin
        al_sb_hist_q[beat] <= {ZM_SB_W{1'b0}};
      end
    end else if (al_in_valid) begin
      al_hist_q <= {al_in_beat, al_hist_q[HIST_SAMPLES*ELEM_W-1:BEAT_SAMPLES*ELEM_W]};
      al_sb_hist_q[0] <= al_in_sb;
      for (beat = 1; beat < LOOKAHEAD; beat = beat + 1) begin
        al_sb_hist_q[beat] <= al_sb_hist_q[beat-1];
      end
    end
  end

  // Hold back the outputs of the first look-ahead beats after reset. Their
  // lane 0 would come from the empty history, so they would be invented beats.
  assign al_primed = (al_fill_q == FILL_FULL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_fill_q <= {FILL_W{1'b0}};
    end else if (al_in_valid && !al_primed) begin
      al_fill_q <= al_fill_q + 1'b1;
    end
  end

  // place the token of the beat that holds lane 0
  assign al_base_sb = al_sb_hist_q[LOOKAHEAD-1];
  assign al_base_tok = al_base_sb[ZM_SB_TOK];
  assign al_base_lane = al_base_sb[ZM_SB_LANE+:ZM_SB_LANE_W];
  assign al_shift_lane = {{(ZM_SB_LANE_W - SHIFT_W) {1'b0}}, al_shift_next};
  assign al_tok_early = al_base_tok && (al_shift_lane > al_base_lane);
  assign al_tok_later = al_base_tok && (al_shift_lane < al_base_lane);
  assign al_tok_here = al_tok_carry_q || (al_base_tok && !al_tok_later);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_valid_q <= 1'b0;
      al_tok_q <= 1'b0;
      al_moved_q <= 1'b0;
      al_slip_q <= 1'b0;
      al_mark_q <= 1'b0;
      al_shift_q <= {SHIFT_W{1'b0}};
      al_tok_carry_q <= 1'b0;
    end else begin
      al_valid_q <= al_in_valid && al_primed;
      al_tok_q   <= al_in_valid && al_primed && al_tok_here;
      al_moved_q <= al_in_valid && al_primed && (al_tok_carry_q || al_tok_early);
      al_slip_q  <= al_in_valid && al_primed && al_base_sb[ZM_SB_SLIP];
      al_mark_q  <= al_in_valid && al_primed && al_apply;
      if (al_in_valid) begin
        al_shift_q <= al_shift_next;
        al_tok_carry_q <= al_tok_later;
      end
    end
  end

  // select the window at the shift, one mux level per shift bit
  genvar level;
  genvar sample;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam SAMPLES = OUT_SAMPLES + 2 * P - (2 << level);
      wire [SAMPLES*ELEM_W-1:0] al_level;
      for (sample = 0; sample < SAMPLES; sample = sample + 1) begin : g_sample
        if (level == 0) begin : g_first
          if (sample < HIST_SAMPLES) begin : g_hist
            assign al_level[sample*ELEM_W+:ELEM_W] = al_hist_q[sample*ELEM_W+:ELEM_W];
          end else begin : g_new
            assign al_level[sample*ELEM_W+:ELEM_W] =
                al_in_beat[(sample-HIST_SAMPLES)*ELEM_W+:ELEM_W];
          end
        end else begin : g_step
          assign al_level[sample*ELEM_W+:ELEM_W] = al_shift_next[level-1] ?
              g_level[level-1].al_level[(sample+(1<<level))*ELEM_W+:ELEM_W] :
              g_level[level-1].al_level[sample*ELEM_W+:ELEM_W];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    al_window_q <= g_level[LEVELS].al_level;
  end

endmodule
