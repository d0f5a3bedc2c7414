// Row operations, tap window and pushes

module zm_adapt_ops #(
    parameter P = 64,
    parameter NTAPS = 15
) (
    input wire clk,
    input wire rst_n,

    input wire       op_adapt_en,
    input wire       op_seq_clear,
    input wire       op_seq_reseed,
    input wire       op_swap_req,
    input wire       op_yshift_req,
    input wire [2:0] op_yshift,
    input wire       op_center_allowed,
    input wire       op_cent_late,
    input wire       op_cent_early,
    input wire       op_fir_we,
    input wire       op_trk_we,
    input wire       op_rot_we,

    input  wire        ad_win_req,
    input  wire        ad_win_we,
    input  wire [11:0] ad_win_addr,
    input  wire [31:0] ad_win_wdata,
    output reg         ad_win_ack,
    output reg  [31:0] ad_win_rdata,
    output reg         ad_win_err,

    input wire [4*NTAPS*16-1:0] ad_taps_re,
    input wire [4*NTAPS*16-1:0] ad_taps_im,
    input wire [      4*16-1:0] ad_trk_re,
    input wire [      4*16-1:0] ad_trk_im,
    input wire [      4*16-1:0] ad_rot_re,
    input wire [      4*16-1:0] ad_rot_im,

    output wire       ad_in_flight,
    output wire       ad_any_pend,
    output reg        ad_busy,
    output wire       ad_exec_clear,
    output wire       ad_exec_reseed,
    output wire       ad_exec_swap,
    output wire       ad_exec_yshift,
    output wire       ad_exec_center,
    output reg  [2:0] ad_yshift_step_q,
    output reg        ad_center_late_q,
    output wire       ad_win_write,
    output wire       ad_win_is_tap,
    output wire       ad_win_is_trk,
    output wire       ad_win_is_rot,
    output wire [1:0] ad_win_filter,
    output wire [4:0] ad_win_tap,
    output wire [1:0] ad_win_element,

    output reg  ad_taps_load,
    output wire ad_taps_mark,
    output reg  ad_rot_load,
    output reg  ad_trk_load,
    output wire ad_reseed_done,

    output reg [3:0] ad_yshift_count_q,
    output reg [3:0] ad_center_count_q
);

  `include "zm_params.vh"
  `include "zm_regs.vh"

  localparam TAP_W = ZM_TAP_W;

  // push schedule, matching the stage offsets in zm_mimo
  localparam ROT_TO_TAPS = 6;
  localparam TAPS_TO_TRK = 7;
  localparam TAPS_DELAY = 1 + ROT_TO_TAPS;
  localparam TRK_DELAY = TAPS_DELAY + TAPS_TO_TRK;
  localparam CENTER_GUARD = 16;

  // window decode
  localparam INDEX_W = ZM_WIN_AW;
  localparam TAP_INDEX_W = 5;
  localparam [INDEX_W-1:0] TRK_INDEX = ZM_TAPWIN_TRK[INDEX_W-1:0];
  localparam [INDEX_W-1:0] ROT_INDEX = ZM_TAPWIN_ROT[INDEX_W-1:0];
  localparam [TAP_INDEX_W-1:0] NTAPS_INDEX = NTAPS[TAP_INDEX_W-1:0];
  localparam [INDEX_W-1:0] PUSH_INDEX = ZM_TAPWIN_PUSH[INDEX_W-1:0];

  // Y and centering shift counts
  localparam YSTEP_W = 3;
  localparam YSHIFT_W = ZM_AD_STATUS_YSHIFT_W;
  localparam [YSHIFT_W-1:0] YSHIFT_MAX = {1'b0, {YSHIFT_W - 1{1'b1}}};
  localparam [YSHIFT_W-1:0] YSHIFT_MIN = {1'b1, {YSHIFT_W - 1{1'b0}}};

  reg ad_clear_pend_q;
  reg ad_reseed_pend_q;
  reg ad_swap_pend_q;
  reg ad_yshift_pend_q;
  reg ad_center_pend_q;
  reg [4:0] ad_center_guard_q;
  reg ad_push_rot_q;
  reg [TAPS_DELAY-1:0] ad_push_taps_q;
  reg [TAPS_DELAY-1:0] ad_push_mark_q;
  reg [TAPS_DELAY-1:0] ad_push_reseed_q;
  reg [TRK_DELAY-1:0] ad_push_trk_q;
  reg [31:0] ad_win_read;

  wire ad_exec_any;
  wire ad_center_req;
  wire ad_win_seen;
  wire ad_win_is_push;
  wire ad_win_refused;
  wire ad_push_start_rot;
  wire ad_push_start_taps;
  wire ad_push_start_trk;
  wire ad_push_start_mark;
  wire ad_clear_pend_next;
  wire ad_reseed_pend_next;
  wire ad_swap_pend_next;
  wire ad_yshift_pend_next;
  wire ad_center_pend_next;
  wire ad_in_flight_next;
  wire [YSHIFT_W:0] ad_yshift_sum;
  wire [YSHIFT_W:0] ad_center_sum;
  wire [7:0] ad_win_slot;

  // serialize row operations behind pushes in flight
  assign ad_in_flight = ad_push_rot_q || (|ad_push_taps_q) || (|ad_push_trk_q);
  assign ad_any_pend = ad_clear_pend_q || ad_reseed_pend_q || ad_swap_pend_q ||
      ad_yshift_pend_q || ad_center_pend_q;
  assign ad_exec_clear = !ad_in_flight && ad_clear_pend_q;
  assign ad_exec_reseed = !ad_in_flight && !ad_clear_pend_q && ad_reseed_pend_q;
  assign ad_exec_swap = !ad_in_flight && !ad_clear_pend_q && !ad_reseed_pend_q && ad_swap_pend_q;
  assign ad_exec_yshift = !ad_in_flight && !ad_clear_pend_q && !ad_reseed_pend_q &&
      !ad_swap_pend_q && ad_yshift_pend_q;
  assign ad_exec_center = !ad_in_flight && !ad_clear_pend_q && !ad_reseed_pend_q &&
      !ad_swap_pend_q && !ad_yshift_pend_q && ad_center_pend_q;
  assign ad_exec_any = ad_exec_clear || ad_exec_reseed || ad_exec_swap || ad_exec_yshift ||
      ad_exec_center;

  // centering request from the centroid of the set eight clocks ago
  assign ad_center_req = op_center_allowed && !ad_win_req && (ad_center_guard_q == 5'd0) &&
      !ad_any_pend && !ad_in_flight && (op_cent_late || op_cent_early);

  assign ad_clear_pend_next = (op_seq_clear && op_adapt_en) || (ad_clear_pend_q && !ad_exec_clear);
  assign ad_reseed_pend_next = !op_seq_clear && (op_seq_reseed || (ad_reseed_pend_q && !ad_exec_reseed));
  assign ad_swap_pend_next = !op_seq_clear && (op_swap_req || (ad_swap_pend_q && !ad_exec_swap));
  assign ad_yshift_pend_next = !op_seq_clear &&
      (op_yshift_req || (ad_yshift_pend_q && !ad_exec_yshift));
  assign ad_center_pend_next = !op_seq_clear &&
      (ad_center_req || (ad_center_pend_q && !ad_exec_center));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_clear_pend_q <= 1'b0;
      ad_reseed_pend_q <= 1'b0;
      ad_swap_pend_q <= 1'b0;
      ad_yshift_pend_q <= 1'b0;
      ad_center_pend_q <= 1'b0;
      ad_center_late_q <= 1'b0;
      ad_yshift_step_q <= {YSTEP_W{1'b0}};
      ad_center_guard_q <= 5'd0;
    end else begin
      ad_clear_pend_q  <= ad_clear_pend_next;
      ad_reseed_pend_q <= ad_reseed_pend_next;
      ad_swap_pend_q   <= ad_swap_pend_next;
      ad_yshift_pend_q <= ad_yshift_pend_next;
      ad_center_pend_q <= ad_center_pend_next;
      if (op_yshift_req) begin
        ad_yshift_step_q <= op_yshift;
      end
      if (ad_center_req) begin
        ad_center_late_q <= op_cent_late;
      end
      if (ad_exec_any) begin
        ad_center_guard_q <= CENTER_GUARD[4:0];
      end else if (ad_center_guard_q != 5'd0) begin
        ad_center_guard_q <= ad_center_guard_q - 5'd1;
      end
    end
  end

  // window request, decode and refusal
  assign ad_win_seen = ad_win_req && !ad_win_ack && !ad_in_flight && !ad_any_pend;
  assign ad_win_filter = ad_win_addr[6:5];
  assign ad_win_tap = ad_win_addr[TAP_INDEX_W-1:0];
  assign ad_win_element = ad_win_addr[1:0];
  assign ad_win_slot = {6'd0, ad_win_filter} * NTAPS[7:0] + {3'd0, ad_win_tap};
  assign ad_win_is_tap = (ad_win_addr[INDEX_W-1:7] == 0) && (ad_win_tap < NTAPS_INDEX);
  assign ad_win_is_trk = (ad_win_addr[INDEX_W-1:2] == TRK_INDEX[INDEX_W-1:2]);
  assign ad_win_is_rot = (ad_win_addr[INDEX_W-1:2] == ROT_INDEX[INDEX_W-1:2]);
  assign ad_win_is_push = (ad_win_addr == PUSH_INDEX);
  assign ad_win_refused = !(ad_win_is_tap || ad_win_is_trk || ad_win_is_rot || ad_win_is_push) ||
      (ad_win_we && op_adapt_en);
  assign ad_win_write = ad_win_seen && ad_win_we && !ad_win_refused;

  // read mux
  always @(*) begin
    ad_win_read = 32'd0;
    if (ad_win_is_tap) begin
      ad_win_read = {ad_taps_im[ad_win_slot*TAP_W+:TAP_W], ad_taps_re[ad_win_slot*TAP_W+:TAP_W]};
    end else if (ad_win_is_trk) begin
      ad_win_read = {
        ad_trk_im[ad_win_element*TAP_W+:TAP_W], ad_trk_re[ad_win_element*TAP_W+:TAP_W]
      };
    end else if (ad_win_is_rot) begin
      ad_win_read = {
        ad_rot_im[ad_win_element*TAP_W+:TAP_W], ad_rot_re[ad_win_element*TAP_W+:TAP_W]
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_win_ack   <= 1'b0;
      ad_win_rdata <= 32'd0;
      ad_win_err   <= 1'b0;
    end else begin
      ad_win_ack <= ad_win_seen;
      if (ad_win_seen) begin
        ad_win_err   <= ad_win_refused;
        ad_win_rdata <= (ad_win_refused || ad_win_we || ad_win_is_push) ? 32'd0 : ad_win_read;
      end
    end
  end

  // start pushes from row operations and PUSH writes
  assign ad_push_start_rot = ad_exec_clear || (ad_win_write && ad_win_is_push && ad_win_wdata[ZM_PUSH_ROT]);
  assign ad_push_start_taps = ad_exec_any ||
      (ad_win_write && ad_win_is_push && ad_win_wdata[ZM_PUSH_TAPS]);
  assign ad_push_start_trk = ad_exec_clear || ad_exec_reseed || ad_exec_swap ||
      (ad_win_write && ad_win_is_push && ad_win_wdata[ZM_PUSH_TRK]);
  assign ad_push_start_mark = ad_exec_reseed || ad_exec_swap || ad_exec_yshift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_push_rot_q <= 1'b0;
      ad_push_taps_q <= {TAPS_DELAY{1'b0}};
      ad_push_mark_q <= {TAPS_DELAY{1'b0}};
      ad_push_reseed_q <= {TAPS_DELAY{1'b0}};
      ad_push_trk_q <= {TRK_DELAY{1'b0}};
    end else begin
      ad_push_rot_q <= ad_push_start_rot;
      ad_push_taps_q <= {ad_push_taps_q[TAPS_DELAY-2:0], ad_push_start_taps};
      ad_push_mark_q <= {ad_push_mark_q[TAPS_DELAY-2:0], ad_push_start_mark};
      ad_push_reseed_q <= {ad_push_reseed_q[TAPS_DELAY-2:0], ad_exec_reseed};
      ad_push_trk_q <= {ad_push_trk_q[TRK_DELAY-2:0], ad_push_start_trk};
    end
  end

  assign ad_taps_mark = ad_push_mark_q[TAPS_DELAY-1];
  assign ad_reseed_done = ad_push_reseed_q[TAPS_DELAY-1];

  // Form each load from the push one stage early and the loop write, so
  // that the load and the busy flag leave flops of the unit in the same
  // clock as the push they mark.
  assign ad_in_flight_next = ad_push_start_rot || ad_push_start_taps || ad_push_start_trk ||
      (|ad_push_taps_q[TAPS_DELAY-2:0]) || (|ad_push_trk_q[TRK_DELAY-2:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_rot_load <= 1'b0;
      ad_taps_load <= 1'b0;
      ad_trk_load <= 1'b0;
      ad_busy <= 1'b0;
    end else begin
      ad_rot_load <= ad_push_start_rot || op_rot_we;
      ad_taps_load <= ad_push_taps_q[TAPS_DELAY-2] || op_fir_we;
      ad_trk_load <= ad_push_trk_q[TRK_DELAY-2] || op_trk_we;
      ad_busy <= ad_in_flight_next || ad_clear_pend_next || ad_reseed_pend_next ||
          ad_swap_pend_next || ad_yshift_pend_next || ad_center_pend_next;
    end
  end

  // net Y row and centering shifts, cleared by a restart
  assign ad_yshift_sum = {ad_yshift_count_q[YSHIFT_W-1], ad_yshift_count_q} +
      {{(YSHIFT_W + 1 - YSTEP_W) {ad_yshift_step_q[YSTEP_W-1]}}, ad_yshift_step_q};
  assign ad_center_sum = {ad_center_count_q[YSHIFT_W-1], ad_center_count_q} +
      (ad_center_late_q ? {{YSHIFT_W{1'b0}}, 1'b1} : {(YSHIFT_W + 1) {1'b1}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_yshift_count_q <= {YSHIFT_W{1'b0}};
      ad_center_count_q <= {YSHIFT_W{1'b0}};
    end else if (op_seq_clear) begin
      ad_yshift_count_q <= {YSHIFT_W{1'b0}};
      ad_center_count_q <= {YSHIFT_W{1'b0}};
    end else begin
      if (ad_exec_yshift) begin
        ad_yshift_count_q <= clamp_count(ad_yshift_sum);
      end
      if (ad_exec_center) begin
        ad_center_count_q <= clamp_count(ad_center_sum);
      end
    end
  end


  function [YSHIFT_W-1:0] clamp_count;
    input [YSHIFT_W:0] sum;
    begin
      if ($signed(sum) > $signed({1'b0, YSHIFT_MAX})) begin
        clamp_count = YSHIFT_MAX;
      end else if ($signed(sum) < $signed({1'b1, YSHIFT_MIN})) begin
        clamp_count = YSHIFT_MIN;
      end else begin
        clamp_count = sum[YSHIFT_W-1:0];
      end
    end
  endfunction

endmodule
