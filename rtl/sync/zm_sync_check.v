// Training check at the phase recovery output

module zm_sync_check #(
    parameter P = 64
) (
    clk,
    rst_n,
    ck_clear,
    ck_valid,
    ck_xi,
    ck_xq,
    ck_yi,
    ck_yq,
    ck_tag,
    ck_agree,
    ck_found,
    ck_rebase,
    ck_ok,
    ck_miss,
    ck_quad_valid,
    ck_quad_x,
    ck_quad_y,
    ck_quad_done
);

  `include "zm_params.vh"
  `include "zm_regs.vh"
  `include "zm_sync_defs.vh"

  localparam BEAT_W = $clog2(ZM_BEATS_SF);
  localparam TRN_BEATS = ZM_TRN_LEN / P;
  localparam COUNT_W = 8;
  localparam ROTATIONS = 4;
  localparam SUM_LAT = 3;
  localparam TRN_LAST = TRN_BEATS - 1;
  localparam [BEAT_W-1:0] LAST_TRN_BEAT = TRN_LAST[BEAT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire ck_clear;
  input wire ck_valid;
  input wire [ZM_SYM_BUS-1:0] ck_xi;
  input wire [ZM_SYM_BUS-1:0] ck_xq;
  input wire [ZM_SYM_BUS-1:0] ck_yi;
  input wire [ZM_SYM_BUS-1:0] ck_yq;
  input wire [ZM_TAG_W-1:0] ck_tag;
  input wire [ZM_SYNC_AGREE_W-1:0] ck_agree;
  input wire ck_found;
  input wire ck_rebase;
  output reg ck_ok;
  output reg ck_miss;
  output reg ck_quad_valid;
  output reg [1:0] ck_quad_x;
  output reg [1:0] ck_quad_y;
  output reg ck_quad_done;

  wire ck_trn;
  wire ck_sof;
  wire [BEAT_W-1:0] ck_beat;
  reg ck_open;
  reg [BEAT_W-1:0] ck_expect;
  wire ck_take;

  // rotation hits per lane
  reg [1:0] ck_rot[0:1][0:P-1];
  reg [2*64-1:0] ck_hit_k1[0:1][0:ROTATIONS-1];
  wire [COUNT_W-1:0] ck_beat_count[0:1][0:ROTATIONS-1];

  // beat flags beside the adder trees
  reg [SUM_LAT:0] ck_take_pipe;
  reg [SUM_LAT:0] ck_first_pipe;
  reg [SUM_LAT:0] ck_close_pipe;
  reg [SUM_LAT:0] ck_found_pipe;

  reg [COUNT_W-1:0] ck_acc[0:1][0:ROTATIONS-1];
  reg ck_eval;
  reg ck_eval_found;
  reg ck_decide_found;
  reg [1:0] ck_best[0:1];
  reg [COUNT_W-1:0] ck_best_count[0:1];
  reg [1:0] ck_pick_low[0:1];
  reg [1:0] ck_pick_high[0:1];
  reg [1:0] ck_pick[0:1];
  reg ck_decide;
  reg ck_quad_pending;

  integer pol;
  integer lane;
  integer rot;

  // quadrant of a symbol from its sign bits, Q sign first
  function [1:0] quadrant;
    input [1:0] signs;
    begin
      quadrant = {signs[1], signs[1] ^ signs[0]};
    end
  endfunction

  assign ck_trn = ck_tag[ZM_TAG_TRN];
  assign ck_sof = ck_tag[ZM_TAG_SOF];
  assign ck_beat = ck_tag[ZM_TAG_BEAT+:BEAT_W];
  assign ck_take = ck_valid && ck_trn && ((ck_sof && ck_beat == {BEAT_W{1'b0}}) ||
                                           (ck_open && ck_beat == ck_expect));

  // follow the training beats of one superframe
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_open   <= 1'b0;
      ck_expect <= {BEAT_W{1'b0}};
    end else if (ck_clear) begin
      ck_open   <= 1'b0;
      ck_expect <= {BEAT_W{1'b0}};
    end else if (ck_valid) begin
      ck_open   <= ck_take && ck_beat != LAST_TRN_BEAT;
      ck_expect <= ck_beat + 1'b1;
    end
  end

  // compare each symbol quadrant with its reference
  always @(*) begin
    for (lane = 0; lane < P; lane = lane + 1) begin
      ck_rot[0][lane] = quadrant({ck_xq[lane*ZM_SW+ZM_SW-1], ck_xi[lane*ZM_SW+ZM_SW-1]}) -
          quadrant(ck_tag[ZM_TAG_REFX+2*lane+:2]);
      ck_rot[1][lane] = quadrant({ck_yq[lane*ZM_SW+ZM_SW-1], ck_yi[lane*ZM_SW+ZM_SW-1]}) -
          quadrant(ck_tag[ZM_TAG_REFY+2*lane+:2]);
    end
  end

  always @(posedge clk) begin
    for (pol = 0; pol < 2; pol = pol + 1) begin
      for (rot = 0; rot < ROTATIONS; rot = rot + 1) begin
        ck_hit_k1[pol][rot] <= {2 * 64{1'b0}};
        for (lane = 0; lane < P; lane = lane + 1) begin
          ck_hit_k1[pol][rot][2*lane] <= ck_rot[pol][lane] == rot[1:0];
        end
      end
    end
  end

  // count the hits of each rotation
  genvar gp;
  genvar gr;
  generate
    for (gp = 0; gp < 2; gp = gp + 1) begin : g_pol
      for (gr = 0; gr < ROTATIONS; gr = gr + 1) begin : g_rot
        zm_sync_sum #(
            .IN_W (2),
            .OUT_W(COUNT_W)
        ) u_count (
            .clk(clk),
            .sum_enable(1'b1),
            .sum_in(ck_hit_k1[gp][gr]),
            .sum_out(ck_beat_count[gp][gr])
        );
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_take_pipe  <= {(SUM_LAT + 1) {1'b0}};
      ck_first_pipe <= {(SUM_LAT + 1) {1'b0}};
      ck_close_pipe <= {(SUM_LAT + 1) {1'b0}};
      ck_found_pipe <= {(SUM_LAT + 1) {1'b0}};
    end else if (ck_clear) begin
      ck_take_pipe  <= {(SUM_LAT + 1) {1'b0}};
      ck_first_pipe <= {(SUM_LAT + 1) {1'b0}};
      ck_close_pipe <= {(SUM_LAT + 1) {1'b0}};
      ck_found_pipe <= {(SUM_LAT + 1) {1'b0}};
    end else begin
      ck_take_pipe  <= {ck_take_pipe[SUM_LAT-1:0], ck_take};
      ck_first_pipe <= {ck_first_pipe[SUM_LAT-1:0], ck_take && ck_sof};
      ck_close_pipe <= {ck_close_pipe[SUM_LAT-1:0], ck_take && ck_beat == LAST_TRN_BEAT};
      ck_found_pipe <= {ck_found_pipe[SUM_LAT-1:0], ck_found};
    end
  end

  // accumulate over the training beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (pol = 0; pol < 2; pol = pol + 1) begin
        for (rot = 0; rot < ROTATIONS; rot = rot + 1) begin
          ck_acc[pol][rot] <= {COUNT_W{1'b0}};
        end
      end
      ck_eval <= 1'b0;
      ck_eval_found <= 1'b0;
    end else begin
      for (pol = 0; pol < 2; pol = pol + 1) begin
        for (rot = 0; rot < ROTATIONS; rot = rot + 1) begin
          if (ck_take_pipe[SUM_LAT]) begin
            ck_acc[pol][rot] <= (ck_first_pipe[SUM_LAT] ? {COUNT_W{1'b0}} : ck_acc[pol][rot]) +
                ck_beat_count[pol][rot];
          end
        end
      end
      ck_eval <= ck_close_pipe[SUM_LAT] && !ck_clear;
      ck_eval_found <= ck_found_pipe[SUM_LAT];
    end
  end

  // pick the best rotation, the lower one on a tie
  always @(*) begin
    for (pol = 0; pol < 2; pol = pol + 1) begin
      ck_pick_low[pol] = (ck_acc[pol][1] > ck_acc[pol][0]) ? 2'd1 : 2'd0;
      ck_pick_high[pol] = (ck_acc[pol][3] > ck_acc[pol][2]) ? 2'd3 : 2'd2;
      ck_pick[pol] = (ck_acc[pol][ck_pick_high[pol]] > ck_acc[pol][ck_pick_low[pol]]) ?
          ck_pick_high[pol] : ck_pick_low[pol];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_decide <= 1'b0;
      ck_decide_found <= 1'b0;
      for (pol = 0; pol < 2; pol = pol + 1) begin
        ck_best[pol] <= 2'd0;
        ck_best_count[pol] <= {COUNT_W{1'b0}};
      end
    end else begin
      ck_decide <= ck_eval && !ck_clear;
      ck_decide_found <= ck_eval_found;
      if (ck_eval) begin
        for (pol = 0; pol < 2; pol = pol + 1) begin
          ck_best[pol] <= ck_pick[pol];
          ck_best_count[pol] <= ck_acc[pol][ck_pick[pol]];
        end
      end
    end
  end

  // report the result while the frame is found
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_ok <= 1'b0;
      ck_miss <= 1'b0;
      ck_quad_valid <= 1'b0;
      ck_quad_x <= 2'd0;
      ck_quad_y <= 2'd0;
      ck_quad_done <= 1'b0;
      ck_quad_pending <= 1'b0;
    end else if (ck_clear) begin
      ck_ok <= 1'b0;
      ck_miss <= 1'b0;
      ck_quad_valid <= 1'b0;
      ck_quad_done <= 1'b0;
      ck_quad_pending <= 1'b0;
    end else begin
      ck_ok <= 1'b0;
      ck_miss <= 1'b0;
      ck_quad_valid <= 1'b0;
      // Use the found flag seen with the last training beat, so a check
      // that closed before the rebase gives no result.
      if (ck_decide && ck_decide_found) begin
        if (ck_best_count[0] >= {1'b0, ck_agree} && ck_best_count[1] >= {1'b0, ck_agree}) begin
          // Report the quadrants of every passing check. zm_cpr takes them
          // only in its reference states, so a check that passes while the
          // sequencer is still in FOE must not use up the only report.
          ck_ok <= 1'b1;
          ck_quad_valid <= 1'b1;
          ck_quad_x <= ck_best[0];
          ck_quad_y <= ck_best[1];
        end else begin
          ck_miss <= 1'b1;
        end
      end

      // track the first passing check after each rebase
      if (ck_rebase) begin
        ck_quad_pending <= 1'b1;
        ck_quad_done <= 1'b0;
      end else if (ck_decide && ck_decide_found && ck_quad_pending &&
                   ck_best_count[0] >= {1'b0, ck_agree} && ck_best_count[1] >= {1'b0, ck_agree}) begin
        ck_quad_pending <= 1'b0;
        ck_quad_done <= 1'b1;
      end
    end
  end

endmodule
