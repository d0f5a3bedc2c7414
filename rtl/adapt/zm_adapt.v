// Tap owner

module zm_adapt #(
    parameter P = 64,
    parameter NTAPS = 15
) (
    input wire clk,
    input wire rst_n,

    input wire                                mi_valid,
    input wire [                    P*12-1:0] mi_xi,
    input wire [                    P*12-1:0] mi_xq,
    input wire [                    P*12-1:0] mi_yi,
    input wire [                    P*12-1:0] mi_yq,
    input wire [                  36+4*P-1:0] mi_tag,
    input wire                                mi_reg_valid,
    input wire [((P<16)?P : 16)*NTAPS*12-1:0] mi_reg_xi,
    input wire [((P<16)?P : 16)*NTAPS*12-1:0] mi_reg_xq,
    input wire [((P<16)?P : 16)*NTAPS*12-1:0] mi_reg_yi,
    input wire [((P<16)?P : 16)*NTAPS*12-1:0] mi_reg_yq,

    input wire              cp_valid,
    input wire [  P*12-1:0] cp_xi,
    input wire [  P*12-1:0] cp_xq,
    input wire [  P*12-1:0] cp_yi,
    input wire [  P*12-1:0] cp_yq,
    input wire [36+4*P-1:0] cp_tag,

    input wire [ 4:0] cm_pend_taps,
    input wire [15:0] cm_pend_mu,
    input wire        cm_pend_format,
    input wire [31:0] cfg_ctrl,
    input wire [31:0] cfg_adapt_ctrl,
    input wire [ 3:0] seq_state,
    input wire        seq_clear,
    input wire        seq_reseed,
    input wire        sy_swap_req,
    input wire        sy_yshift_req,
    input wire [ 2:0] sy_yshift,

    input  wire        ad_win_req,
    input  wire        ad_win_we,
    input  wire [11:0] ad_win_addr,
    input  wire [31:0] ad_win_wdata,
    output reg         ad_win_ack,
    output reg  [31:0] ad_win_rdata,
    output reg         ad_win_err,

    output wire [4*NTAPS*16-1:0] ad_taps_re,
    output wire [4*NTAPS*16-1:0] ad_taps_im,
    output wire                  ad_taps_load,
    output wire                  ad_taps_mark,
    output wire [      4*16-1:0] ad_rot_re,
    output wire [      4*16-1:0] ad_rot_im,
    output wire                  ad_rot_load,
    output wire [      4*16-1:0] ad_trk_re,
    output wire [      4*16-1:0] ad_trk_im,
    output wire                  ad_trk_load,
    output reg                   ad_converged,
    output wire                  ad_singular,
    output wire                  ad_reseed_done,
    output wire [          31:0] ad_status
);

  `include "zm_params.vh"
  `include "zm_regs.vh"

  // coefficient store
  localparam CENTRE = (NTAPS - 1) / 2;
  localparam COEFS = 4 * NTAPS;
  localparam TAP_W = ZM_TAP_W;
  localparam [TAP_W-1:0] TAP_ONE = ZM_TAP_ONE[TAP_W-1:0];
  localparam [TAP_W-1:0] TAP_MAX = {1'b0, {TAP_W - 1{1'b1}}};
  localparam [TAP_W-1:0] TAP_MIN = {1'b1, {TAP_W - 1{1'b0}}};
  localparam FILTER_XX = 0;
  localparam FILTER_XY = 1;
  localparam FILTER_YX = 2;
  localparam FILTER_YY = 3;
  localparam M00 = 0;
  localparam M01 = 1;
  localparam M10 = 2;
  localparam M11 = 3;

  // push schedule, matching the stage offsets in zm_mimo
  localparam ROT_TO_TAPS = 6;
  localparam TAPS_TO_TRK = 7;
  localparam TAPS_DELAY = 1 + ROT_TO_TAPS;
  localparam TRK_DELAY = TAPS_DELAY + TAPS_TO_TRK;

  // window decode
  localparam INDEX_W = ZM_WIN_AW;
  localparam TAP_INDEX_W = 5;
  localparam [INDEX_W-1:0] TRK_INDEX = ZM_TAPWIN_TRK[INDEX_W-1:0];
  localparam [INDEX_W-1:0] ROT_INDEX = ZM_TAPWIN_ROT[INDEX_W-1:0];
  localparam [TAP_INDEX_W-1:0] NTAPS_INDEX = NTAPS[TAP_INDEX_W-1:0];
  localparam [INDEX_W-1:0] PUSH_INDEX = ZM_TAPWIN_PUSH[INDEX_W-1:0];

  // Y shift step and count limits
  localparam YSTEP_W = 3;
  localparam YSHIFT_W = ZM_AD_STATUS_YSHIFT_W;
  localparam [YSHIFT_W-1:0] YSHIFT_MAX = {1'b0, {YSHIFT_W - 1{1'b1}}};
  localparam [YSHIFT_W-1:0] YSHIFT_MIN = {1'b1, {YSHIFT_W - 1{1'b0}}};

  reg [TAP_W-1:0] ad_tap_re_q[0:COEFS-1];
  reg [TAP_W-1:0] ad_tap_im_q[0:COEFS-1];
  reg [TAP_W-1:0] ad_trk_re_q[0:3];
  reg [TAP_W-1:0] ad_trk_im_q[0:3];
  reg [TAP_W-1:0] ad_rot_re_q[0:3];
  reg [TAP_W-1:0] ad_rot_im_q[0:3];

  reg ad_clear_pend_q;
  reg ad_reseed_pend_q;
  reg ad_swap_pend_q;
  reg ad_yshift_pend_q;
  reg [YSTEP_W-1:0] ad_yshift_step_q;
  reg [YSHIFT_W-1:0] ad_yshift_count_q;

  reg ad_push_rot_q;
  reg [TAPS_DELAY-1:0] ad_push_taps_q;
  reg [TAPS_DELAY-1:0] ad_push_mark_q;
  reg [TAPS_DELAY-1:0] ad_push_reseed_q;
  reg [TRK_DELAY-1:0] ad_push_trk_q;

  reg ad_singular_prev_q;

  wire ad_adapt_en;
  wire [YSHIFT_W:0] ad_yshift_sum;
  wire ad_in_flight;
  wire ad_any_pend;
  wire ad_exec_clear;
  wire ad_exec_reseed;
  wire ad_exec_swap;
  wire ad_exec_yshift;
  wire ad_push_start_rot;
  wire ad_push_start_taps;
  wire ad_push_start_trk;
  wire ad_push_start_mark;

  wire ad_win_seen;
  wire ad_win_is_tap;
  wire ad_win_is_trk;
  wire ad_win_is_rot;
  wire ad_win_is_push;
  wire ad_win_refused;
  wire ad_win_write;
  wire [1:0] ad_win_filter;
  wire [TAP_INDEX_W-1:0] ad_win_tap;
  wire [1:0] ad_win_element;
  reg [31:0] ad_win_read;

  wire [NTAPS-1:0] ad_pend_mask;
  wire [NTAPS-1:0] ad_active_mask;
  wire ad_det_singular;
  wire [15:0] ad_det_mag;

  assign ad_adapt_en = cfg_ctrl[ZM_CTRL_ADAPT_EN];

  // serialize row operations behind pushes in flight
  assign ad_in_flight = ad_push_rot_q || (|ad_push_taps_q) || (|ad_push_trk_q);
  assign ad_any_pend = ad_clear_pend_q || ad_reseed_pend_q || ad_swap_pend_q || ad_yshift_pend_q;
  assign ad_exec_clear = !ad_in_flight && ad_clear_pend_q;
  assign ad_exec_reseed = !ad_in_flight && !ad_clear_pend_q && ad_reseed_pend_q;
  assign ad_exec_swap = !ad_in_flight && !ad_clear_pend_q && !ad_reseed_pend_q && ad_swap_pend_q;
  assign ad_exec_yshift = !ad_in_flight && !ad_clear_pend_q && !ad_reseed_pend_q &&
      !ad_swap_pend_q && ad_yshift_pend_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_clear_pend_q  <= 1'b0;
      ad_reseed_pend_q <= 1'b0;
      ad_swap_pend_q   <= 1'b0;
      ad_yshift_pend_q <= 1'b0;
      ad_yshift_step_q <= {YSTEP_W{1'b0}};
    end else begin
      ad_clear_pend_q  <= (seq_clear && ad_adapt_en) || (ad_clear_pend_q && !ad_exec_clear);
      ad_reseed_pend_q <= !seq_clear && (seq_reseed || (ad_reseed_pend_q && !ad_exec_reseed));
      ad_swap_pend_q   <= !seq_clear && (sy_swap_req || (ad_swap_pend_q && !ad_exec_swap));
      ad_yshift_pend_q <= !seq_clear && (sy_yshift_req || (ad_yshift_pend_q && !ad_exec_yshift));
      if (sy_yshift_req) begin
        ad_yshift_step_q <= sy_yshift;
      end
    end
  end

  // window request, decode and refusal
  assign ad_win_seen = ad_win_req && !ad_win_ack && !ad_in_flight && !ad_any_pend;
  assign ad_win_filter = ad_win_addr[6:5];
  assign ad_win_tap = ad_win_addr[TAP_INDEX_W-1:0];
  assign ad_win_element = ad_win_addr[1:0];
  assign ad_win_is_tap = (ad_win_addr[INDEX_W-1:7] == 0) && (ad_win_tap < NTAPS_INDEX);
  assign ad_win_is_trk = (ad_win_addr[INDEX_W-1:2] == TRK_INDEX[INDEX_W-1:2]);
  assign ad_win_is_rot = (ad_win_addr[INDEX_W-1:2] == ROT_INDEX[INDEX_W-1:2]);
  assign ad_win_is_push = (ad_win_addr == PUSH_INDEX);
  assign ad_win_refused = !(ad_win_is_tap || ad_win_is_trk || ad_win_is_rot || ad_win_is_push) ||
      (ad_win_we && ad_adapt_en);
  assign ad_win_write = ad_win_seen && ad_win_we && !ad_win_refused;

  // read mux
  always @(*) begin
    ad_win_read = 32'd0;
    if (ad_win_is_tap) begin
      ad_win_read = {
        ad_tap_im_q[tap_slot(ad_win_filter, ad_win_tap)],
        ad_tap_re_q[tap_slot(ad_win_filter, ad_win_tap)]
      };
    end else if (ad_win_is_trk) begin
      ad_win_read = {ad_trk_im_q[ad_win_element], ad_trk_re_q[ad_win_element]};
    end else if (ad_win_is_rot) begin
      ad_win_read = {ad_rot_im_q[ad_win_element], ad_rot_re_q[ad_win_element]};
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
  assign ad_push_start_taps = ad_exec_clear || ad_exec_reseed || ad_exec_swap || ad_exec_yshift ||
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

  assign ad_rot_load = ad_push_rot_q;
  assign ad_taps_load = ad_push_taps_q[TAPS_DELAY-1];
  assign ad_taps_mark = ad_push_mark_q[TAPS_DELAY-1];
  assign ad_reseed_done = ad_push_reseed_q[TAPS_DELAY-1];
  assign ad_trk_load = ad_push_trk_q[TRK_DELAY-1];

  // working set updates, one source per clock
  integer tap;
  integer element;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (tap = 0; tap < COEFS; tap = tap + 1) begin
        ad_tap_re_q[tap] <= reset_tap(tap);
        ad_tap_im_q[tap] <= {TAP_W{1'b0}};
      end
      for (element = 0; element < 4; element = element + 1) begin
        ad_trk_re_q[element] <= reset_element(element);
        ad_trk_im_q[element] <= {TAP_W{1'b0}};
        ad_rot_re_q[element] <= reset_element(element);
        ad_rot_im_q[element] <= {TAP_W{1'b0}};
      end
    end else if (ad_exec_clear) begin
      for (tap = 0; tap < COEFS; tap = tap + 1) begin
        ad_tap_re_q[tap] <= reset_tap(tap);
        ad_tap_im_q[tap] <= {TAP_W{1'b0}};
      end
      for (element = 0; element < 4; element = element + 1) begin
        ad_trk_re_q[element] <= reset_element(element);
        ad_trk_im_q[element] <= {TAP_W{1'b0}};
        ad_rot_re_q[element] <= reset_element(element);
        ad_rot_im_q[element] <= {TAP_W{1'b0}};
      end
    end else if (ad_exec_reseed) begin
      for (tap = 0; tap < NTAPS; tap = tap + 1) begin
        ad_tap_re_q[FILTER_YY*NTAPS+tap] <= ad_tap_re_q[FILTER_XX*NTAPS+NTAPS-1-tap];
        ad_tap_im_q[FILTER_YY*NTAPS+tap] <= negate(ad_tap_im_q[FILTER_XX*NTAPS+NTAPS-1-tap]);
        ad_tap_re_q[FILTER_YX*NTAPS+tap] <= negate(ad_tap_re_q[FILTER_XY*NTAPS+NTAPS-1-tap]);
        ad_tap_im_q[FILTER_YX*NTAPS+tap] <= ad_tap_im_q[FILTER_XY*NTAPS+NTAPS-1-tap];
      end
      ad_trk_re_q[M10] <= negate(ad_trk_re_q[M01]);
      ad_trk_im_q[M10] <= ad_trk_im_q[M01];
      ad_trk_re_q[M11] <= ad_trk_re_q[M00];
      ad_trk_im_q[M11] <= negate(ad_trk_im_q[M00]);
    end else if (ad_exec_swap) begin
      for (tap = 0; tap < 2 * NTAPS; tap = tap + 1) begin
        ad_tap_re_q[tap] <= ad_tap_re_q[2*NTAPS+tap];
        ad_tap_im_q[tap] <= ad_tap_im_q[2*NTAPS+tap];
        ad_tap_re_q[2*NTAPS+tap] <= ad_tap_re_q[tap];
        ad_tap_im_q[2*NTAPS+tap] <= ad_tap_im_q[tap];
      end
      for (element = 0; element < 4; element = element + 1) begin
        ad_trk_re_q[element] <= ad_trk_re_q[3-element];
        ad_trk_im_q[element] <= ad_trk_im_q[3-element];
      end
    end else if (ad_exec_yshift) begin
      for (tap = 0; tap < NTAPS; tap = tap + 1) begin
        ad_tap_re_q[FILTER_YX*NTAPS+tap] <= shifted_tap(ad_yshift_step_q, FILTER_YX, tap, 1'b0);
        ad_tap_im_q[FILTER_YX*NTAPS+tap] <= shifted_tap(ad_yshift_step_q, FILTER_YX, tap, 1'b1);
        ad_tap_re_q[FILTER_YY*NTAPS+tap] <= shifted_tap(ad_yshift_step_q, FILTER_YY, tap, 1'b0);
        ad_tap_im_q[FILTER_YY*NTAPS+tap] <= shifted_tap(ad_yshift_step_q, FILTER_YY, tap, 1'b1);
      end
    end else if (ad_win_write && ad_win_is_tap) begin
      ad_tap_re_q[tap_slot(ad_win_filter, ad_win_tap)] <= ad_win_wdata[TAP_W-1:0];
      ad_tap_im_q[tap_slot(ad_win_filter, ad_win_tap)] <= ad_win_wdata[2*TAP_W-1:TAP_W];
    end else if (ad_win_write && ad_win_is_trk) begin
      ad_trk_re_q[ad_win_element] <= ad_win_wdata[TAP_W-1:0];
      ad_trk_im_q[ad_win_element] <= ad_win_wdata[2*TAP_W-1:TAP_W];
    end else if (ad_win_write && ad_win_is_rot) begin
      ad_rot_re_q[ad_win_element] <= ad_win_wdata[TAP_W-1:0];
      ad_rot_im_q[ad_win_element] <= ad_win_wdata[2*TAP_W-1:TAP_W];
    end
  end

  // net Y row shift, cleared by a restart
  assign ad_yshift_sum = {ad_yshift_count_q[YSHIFT_W-1], ad_yshift_count_q} +
      {{(YSHIFT_W + 1 - YSTEP_W) {ad_yshift_step_q[YSTEP_W-1]}}, ad_yshift_step_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_yshift_count_q <= {YSHIFT_W{1'b0}};
    end else if (seq_clear) begin
      ad_yshift_count_q <= {YSHIFT_W{1'b0}};
    end else if (ad_exec_yshift) begin
      if ($signed(ad_yshift_sum) > $signed({1'b0, YSHIFT_MAX})) begin
        ad_yshift_count_q <= YSHIFT_MAX;
      end else if ($signed(ad_yshift_sum) < $signed({1'b1, YSHIFT_MIN})) begin
        ad_yshift_count_q <= YSHIFT_MIN;
      end else begin
        ad_yshift_count_q <= ad_yshift_sum[YSHIFT_W-1:0];
      end
    end
  end

  // flatten the working set onto the push buses
  genvar slot;
  generate
    for (slot = 0; slot < COEFS; slot = slot + 1) begin : g_taps_bus
      assign ad_taps_re[slot*TAP_W+:TAP_W] = ad_tap_re_q[slot];
      assign ad_taps_im[slot*TAP_W+:TAP_W] = ad_tap_im_q[slot];
    end
    for (slot = 0; slot < 4; slot = slot + 1) begin : g_mat_bus
      assign ad_trk_re[slot*TAP_W+:TAP_W] = ad_trk_re_q[slot];
      assign ad_trk_im[slot*TAP_W+:TAP_W] = ad_trk_im_q[slot];
      assign ad_rot_re[slot*TAP_W+:TAP_W] = ad_rot_re_q[slot];
      assign ad_rot_im[slot*TAP_W+:TAP_W] = ad_rot_im_q[slot];
    end
  endgenerate

  // active tap count, switched by the mimo output token
  generate
    for (slot = 0; slot < NTAPS; slot = slot + 1) begin : g_mask
      localparam integer DISTANCE = (slot > CENTRE) ? slot - CENTRE : CENTRE - slot;
      if (DISTANCE == 0) begin : g_centre
        assign ad_pend_mask[slot] = 1'b1;
      end else begin : g_outer
        assign ad_pend_mask[slot] = (cm_pend_taps[ZM_TAPS_W-1:1] >= DISTANCE[ZM_TAPS_W-2:0]);
      end
    end
  endgenerate

  zm_commit_stage #(
      .WIDTH      (NTAPS),
      .LAT        (0),
      .RESET_VALUE({NTAPS{1'b1}})
  ) u_taps_commit (
      .clk     (clk),
      .rst_n   (rst_n),
      .cs_valid(mi_valid),
      .cs_tok  (mi_tag[ZM_TAG_TOK]),
      .cs_pend (ad_pend_mask),
      .cs_value(ad_active_mask)
  );

  // singular 2x2 response
  zm_adapt_det #(
      .NTAPS(NTAPS)
  ) u_det (
      .clk         (clk),
      .rst_n       (rst_n),
      .dt_taps_re  (ad_taps_re),
      .dt_taps_im  (ad_taps_im),
      .dt_mask     (ad_active_mask),
      .dt_enable   (ad_adapt_en),
      .dt_threshold(cfg_adapt_ctrl[ZM_ADAPT_SING_THR+:ZM_ADAPT_SING_THR_W]),
      .dt_singular (ad_det_singular),
      .dt_mag      (ad_det_mag)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_singular_prev_q <= 1'b0;
      ad_converged <= 1'b0;
    end else begin
      ad_singular_prev_q <= ad_det_singular;
      ad_converged <= !ad_adapt_en;
    end
  end

  assign ad_singular = ad_det_singular && !ad_singular_prev_q;

  assign ad_status[ZM_AD_STATUS_OWNER] = ad_adapt_en;
  assign ad_status[ZM_AD_STATUS_SINGULAR] = ad_det_singular;
  assign ad_status[ZM_AD_STATUS_BUSY] = ad_in_flight || ad_any_pend;
  assign ad_status[ZM_AD_STATUS_YSHIFT-1] = 1'b0;
  assign ad_status[ZM_AD_STATUS_YSHIFT+:YSHIFT_W] = ad_yshift_count_q;
  assign ad_status[ZM_AD_STATUS_DET-1:ZM_AD_STATUS_YSHIFT+YSHIFT_W] = 8'd0;
  assign ad_status[ZM_AD_STATUS_DET+:16] = ad_det_mag;

  function integer tap_slot;
    input [1:0] filter;
    input [TAP_INDEX_W-1:0] index;
    begin
      tap_slot = filter * NTAPS + {{(32 - TAP_INDEX_W) {1'b0}}, index};
    end
  endfunction

  function [TAP_W-1:0] reset_tap;
    input integer slot_index;
    begin
      if (slot_index == FILTER_XX * NTAPS + CENTRE || slot_index == FILTER_YY * NTAPS + CENTRE) begin
        reset_tap = TAP_ONE;
      end else begin
        reset_tap = {TAP_W{1'b0}};
      end
    end
  endfunction

  function [TAP_W-1:0] reset_element;
    input integer element_index;
    begin
      reset_element = (element_index == M00 || element_index == M11) ? TAP_ONE : {TAP_W{1'b0}};
    end
  endfunction

  function [TAP_W-1:0] negate;
    input [TAP_W-1:0] value;
    begin
      negate = (value == TAP_MIN) ? TAP_MAX : (~value + 1'b1);
    end
  endfunction

  function [TAP_W-1:0] shifted_tap;
    input [YSTEP_W-1:0] step;
    input integer filter;
    input integer index;
    input imaginary;
    integer source;
    begin
      source = index + 2 * $signed({{(32 - YSTEP_W) {step[YSTEP_W-1]}}, step});
      if (source < 0 || source >= NTAPS) begin
        shifted_tap = {TAP_W{1'b0}};
      end else if (imaginary) begin
        shifted_tap = ad_tap_im_q[filter*NTAPS+source];
      end else begin
        shifted_tap = ad_tap_re_q[filter*NTAPS+source];
      end
    end
  endfunction

endmodule
