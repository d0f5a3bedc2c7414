// Capture buffer

module zm_mon_cap #(
    parameter P = 64
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            adc_valid,
    input  wire [P*16-1:0] adc_xi,
    input  wire [P*16-1:0] adc_xq,
    input  wire [P*16-1:0] adc_yi,
    input  wire [P*16-1:0] adc_yq,
    input  wire            cp_valid,
    input  wire [P*12-1:0] cp_xi,
    input  wire [P*12-1:0] cp_xq,
    input  wire [P*12-1:0] cp_yi,
    input  wire [P*12-1:0] cp_yq,
    input  wire [    15:0] cp_sf,
    input  wire [    11:0] cp_beat,
    input  wire            ev_lol,
    input  wire            ev_los,
    input  wire            ev_slip,
    input  wire            ev_commit,
    input  wire [    31:0] cfg_mon_cap_ctrl,
    input  wire [     2:0] cfg_mon_cap_cmd,
    input  wire            mo_win_req,
    input  wire            mo_win_we,
    input  wire [    11:0] mo_win_addr,
    output reg             mo_win_ack,
    output reg  [    31:0] mo_win_rdata,
    output wire            mo_win_err,
    output wire [    31:0] ca_status,
    output wire [    31:0] ca_frame,
    output wire            ca_done
);

  `include "zm_params.vh"
  `include "zm_regs.vh"

  localparam ENTRIES = 2 * P;
  localparam ENTRY_W = 32;
  localparam ROW_BITS = ENTRIES * ENTRY_W;
  localparam ROWS = 4096 / ENTRIES;
  localparam ROW_W = $clog2(ROWS);
  localparam LANE_W = $clog2(ENTRIES);
  localparam PRE_W = ZM_MON_CAP_PRE_W;
  localparam CAUSE_W = ZM_MON_CS_CAUSE_W;
  localparam STATE_W = ZM_MON_CS_STATE_W;
  localparam [STATE_W-1:0] IDLE = ZM_MON_CAP_IDLE;
  localparam [STATE_W-1:0] ARMED = ZM_MON_CAP_ARMED;
  localparam [STATE_W-1:0] POST = ZM_MON_CAP_POST;
  localparam [STATE_W-1:0] DONE = ZM_MON_CAP_DONE;
  localparam [31:0] ROWS_LAST = ROWS - 1;
  localparam [ROW_W-1:0] LAST_ROW = ROWS_LAST[ROW_W-1:0];

  // commands and events
  wire ca_arm;
  wire ca_abort;
  wire ca_host;
  reg ca_lol_q;
  reg ca_los_q;
  wire ca_lol_rise;
  wire ca_los_rise;
  wire [5:1] ca_event;
  wire ca_any_event;
  reg [CAUSE_W-1:0] ca_first_cause;

  // capture state
  reg [STATE_W-1:0] ca_state_q;
  reg ca_done_q;
  reg ca_source_q;
  reg [3:0] ca_enable_q;
  reg [ROW_W-1:0] ca_pre_q;
  reg ca_pending_q;
  reg ca_missed_q;
  reg [CAUSE_W-1:0] ca_cause_q;
  reg [ROW_W-1:0] ca_wp_q;
  reg [ROW_W-1:0] ca_filled_q;
  reg [ROW_W-1:0] ca_left_q;
  reg [ROW_W-1:0] ca_kept_q;
  reg [ROW_W-1:0] ca_start_q;
  reg [15:0] ca_sf_q;
  reg [11:0] ca_beat_q;
  wire [PRE_W-1:0] ca_pre_cfg;
  wire ca_beat;
  wire ca_writing;
  wire ca_trigger_beat;
  wire [ROW_W-1:0] ca_kept;
  wire [ROW_W-1:0] ca_pre_limited;

  // write stage
  reg ca_we_s1;
  reg [ROW_W-1:0] ca_wp_s1;
  reg [ROW_BITS-1:0] ca_row_s1;
  wire [ROW_BITS-1:0] ca_raw_row;
  wire [ROW_BITS-1:0] ca_sym_row;

  // read stage
  reg ca_rd_active_q;
  reg ca_rd_issue_q;
  reg ca_rd_ok_q;
  reg [ROW_W-1:0] ca_rd_row_q;
  reg [LANE_W-1:0] ca_rd_lane_q;
  reg ca_rd_take_q;
  reg ca_rd_take_ok_q;
  reg [LANE_W-1:0] ca_rd_take_lane_q;
  reg ca_err_q;
  wire ca_rd_first;

  // RAM port
  wire ca_ram_en;
  wire [ROW_W-1:0] ca_ram_addr;
  wire [ROW_BITS-1:0] ca_ram_rdata;

  assign ca_abort = cfg_mon_cap_cmd[ZM_MON_CMD_ABORT];
  assign ca_arm   = cfg_mon_cap_cmd[ZM_MON_CMD_ARM] && !ca_abort;
  assign ca_host  = cfg_mon_cap_cmd[ZM_MON_CMD_TRIGGER] && !ca_abort;

  // find the rising events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ca_lol_q <= 1'b0;
      ca_los_q <= 1'b0;
    end else begin
      ca_lol_q <= ev_lol;
      ca_los_q <= ev_los;
    end
  end

  assign ca_lol_rise = ev_lol && !ca_lol_q;
  assign ca_los_rise = ev_los && !ca_los_q;
  assign ca_event[ZM_MON_TRIG_HOST] = ca_host;
  assign ca_event[ZM_MON_TRIG_LOL] = ca_lol_rise && ca_enable_q[0];
  assign ca_event[ZM_MON_TRIG_SLIP] = ev_slip && ca_enable_q[1];
  assign ca_event[ZM_MON_TRIG_LOS] = ca_los_rise && ca_enable_q[2];
  assign ca_event[ZM_MON_TRIG_COMMIT] = ev_commit && ca_enable_q[3];
  assign ca_any_event = |ca_event;

  // record the lowest cause code of the clock
  always @(*) begin
    ca_first_cause = {CAUSE_W{1'b0}};
    if (ca_event[ZM_MON_TRIG_HOST]) begin
      ca_first_cause = ZM_MON_TRIG_HOST;
    end else if (ca_event[ZM_MON_TRIG_LOL]) begin
      ca_first_cause = ZM_MON_TRIG_LOL;
    end else if (ca_event[ZM_MON_TRIG_SLIP]) begin
      ca_first_cause = ZM_MON_TRIG_SLIP;
    end else if (ca_event[ZM_MON_TRIG_LOS]) begin
      ca_first_cause = ZM_MON_TRIG_LOS;
    end else if (ca_event[ZM_MON_TRIG_COMMIT]) begin
      ca_first_cause = ZM_MON_TRIG_COMMIT;
    end
  end

  // The pre-trigger depth is limited to one row less than the buffer.
  assign ca_pre_cfg = cfg_mon_cap_ctrl[ZM_MON_CAP_PRE+:PRE_W];
  generate
    if (PRE_W > ROW_W) begin : g_pre_limit
      assign ca_pre_limited = (|ca_pre_cfg[PRE_W-1:ROW_W]) ? LAST_ROW : ca_pre_cfg[ROW_W-1:0];
    end else begin : g_pre_fits
      assign ca_pre_limited = ca_pre_cfg;
    end
  endgenerate

  assign ca_beat = ca_source_q ? cp_valid : adc_valid;
  assign ca_writing = ca_beat && ((ca_state_q == ARMED) || (ca_state_q == POST));
  assign ca_trigger_beat = ca_beat && (ca_state_q == ARMED) && ca_pending_q;
  assign ca_kept = (ca_filled_q < ca_pre_q) ? ca_filled_q : ca_pre_q;

  // step the capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ca_state_q <= IDLE;
      ca_done_q <= 1'b0;
      ca_source_q <= 1'b0;
      ca_enable_q <= 4'd0;
      ca_pre_q <= {ROW_W{1'b0}};
      ca_pending_q <= 1'b0;
      ca_missed_q <= 1'b0;
      ca_cause_q <= {CAUSE_W{1'b0}};
      ca_wp_q <= {ROW_W{1'b0}};
      ca_filled_q <= {ROW_W{1'b0}};
      ca_left_q <= {ROW_W{1'b0}};
      ca_kept_q <= {ROW_W{1'b0}};
      ca_start_q <= {ROW_W{1'b0}};
      ca_sf_q <= 16'd0;
      ca_beat_q <= 12'd0;
    end else if (ca_abort) begin
      ca_state_q   <= IDLE;
      ca_done_q    <= 1'b0;
      ca_pending_q <= 1'b0;
    end else if (ca_arm) begin
      ca_state_q <= ARMED;
      ca_done_q <= 1'b0;
      ca_source_q <= cfg_mon_cap_ctrl[ZM_MON_CAP_SOURCE];
      ca_enable_q <= cfg_mon_cap_ctrl[ZM_MON_CAP_EN_LOL+:4];
      ca_pre_q <= ca_pre_limited;
      ca_pending_q <= ca_host;
      ca_missed_q <= 1'b0;
      ca_cause_q <= ca_host ? ZM_MON_TRIG_HOST : {CAUSE_W{1'b0}};
      ca_wp_q <= {ROW_W{1'b0}};
      ca_filled_q <= {ROW_W{1'b0}};
      ca_kept_q <= {ROW_W{1'b0}};
      ca_sf_q <= 16'd0;
      ca_beat_q <= 12'd0;
    end else begin
      if (ca_writing) begin
        ca_wp_q <= ca_wp_q + 1'b1;
      end

      case (ca_state_q)
        ARMED: begin
          if (ca_pending_q && ca_any_event) begin
            ca_missed_q <= 1'b1;
          end else if (ca_any_event) begin
            ca_pending_q <= 1'b1;
            ca_cause_q   <= ca_first_cause;
          end
          if (ca_trigger_beat) begin
            ca_pending_q <= 1'b0;
            ca_kept_q <= ca_kept;
            ca_start_q <= ca_wp_q - ca_kept;
            ca_left_q <= LAST_ROW - ca_kept;
            ca_state_q <= (ca_kept == LAST_ROW) ? DONE : POST;
            ca_done_q <= (ca_kept == LAST_ROW);
            if (ca_source_q) begin
              ca_sf_q   <= cp_sf;
              ca_beat_q <= cp_beat;
            end
          end else if (ca_beat && (ca_filled_q != LAST_ROW)) begin
            ca_filled_q <= ca_filled_q + 1'b1;
          end
        end
        POST: begin
          if (ca_any_event) begin
            ca_missed_q <= 1'b1;
          end
          if (ca_beat) begin
            ca_left_q <= ca_left_q - 1'b1;
            if (ca_left_q == {{(ROW_W - 1) {1'b0}}, 1'b1}) begin
              ca_state_q <= DONE;
              ca_done_q  <= 1'b1;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // pack one beat of the source into a row
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      assign ca_raw_row[entry*ENTRY_W+:ENTRY_W] = {
        adc_yq[entry*8+:8], adc_yi[entry*8+:8], adc_xq[entry*8+:8], adc_xi[entry*8+:8]
      };
      if (entry < P) begin : g_x
        assign ca_sym_row[entry*ENTRY_W+:ENTRY_W] = {
          {4{cp_xq[entry*12+11]}}, cp_xq[entry*12+:12], {4{cp_xi[entry*12+11]}}, cp_xi[entry*12+:12]
        };
      end else begin : g_y
        assign ca_sym_row[entry*ENTRY_W+:ENTRY_W] = {
          {4{cp_yq[(entry-P)*12+11]}},
          cp_yq[(entry-P)*12+:12],
          {4{cp_yi[(entry-P)*12+11]}},
          cp_yi[(entry-P)*12+:12]
        };
      end
    end
  endgenerate

  // register the row for the write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ca_we_s1 <= 1'b0;
      ca_wp_s1 <= {ROW_W{1'b0}};
    end else begin
      ca_we_s1 <= ca_writing && !ca_abort && !ca_arm;
      ca_wp_s1 <= ca_wp_q;
    end
  end

  always @(posedge clk) begin
    ca_row_s1 <= ca_source_q ? ca_sym_row : ca_raw_row;
  end

  // start a window access on a new request
  assign ca_rd_first = mo_win_req && !ca_rd_active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ca_rd_active_q <= 1'b0;
      ca_rd_issue_q <= 1'b0;
      ca_rd_ok_q <= 1'b0;
      ca_rd_row_q <= {ROW_W{1'b0}};
      ca_rd_lane_q <= {LANE_W{1'b0}};
      ca_rd_take_q <= 1'b0;
      ca_rd_take_ok_q <= 1'b0;
      ca_rd_take_lane_q <= {LANE_W{1'b0}};
      ca_err_q <= 1'b0;
      mo_win_ack <= 1'b0;
      mo_win_rdata <= 32'd0;
    end else begin
      // decode the word into a record row and entry
      ca_rd_issue_q <= ca_rd_first;
      if (ca_rd_first) begin
        ca_rd_active_q <= 1'b1;
        ca_rd_ok_q <= !mo_win_we && (ca_state_q == DONE);
        ca_rd_row_q <= ca_start_q + mo_win_addr[11:LANE_W];
        ca_rd_lane_q <= mo_win_addr[LANE_W-1:0];
      end else if (mo_win_ack) begin
        ca_rd_active_q <= 1'b0;
      end

      // read the row
      ca_rd_take_q <= ca_rd_issue_q;
      ca_rd_take_ok_q <= ca_rd_ok_q;
      ca_rd_take_lane_q <= ca_rd_lane_q;

      // pick the entry and answer
      mo_win_ack <= ca_rd_take_q;
      ca_err_q <= ca_rd_take_q && !ca_rd_take_ok_q;
      if (ca_rd_take_q) begin
        mo_win_rdata <= ca_rd_take_ok_q ? ca_ram_rdata[ca_rd_take_lane_q*ENTRY_W+:ENTRY_W] : 32'd0;
      end
    end
  end

  assign mo_win_err  = ca_err_q;

  // One port: rows are written in ARMED and POST and read only in DONE.
  assign ca_ram_en   = ca_we_s1 || (ca_rd_issue_q && ca_rd_ok_q);
  assign ca_ram_addr = ca_we_s1 ? ca_wp_s1 : ca_rd_row_q;

  zm_ram #(
      .WIDTH(ROW_BITS),
      .DEPTH(ROWS)
  ) u_ram (
      .clk(clk),
      .ram_en(ca_ram_en),
      .ram_we(ca_we_s1),
      .ram_addr(ca_ram_addr),
      .ram_wdata(ca_row_s1),
      .ram_rdata(ca_ram_rdata)
  );

  // drive the status words
  assign ca_status = {
    {(32 - ZM_MON_CS_PRE - PRE_W) {1'b0}},
    {{(PRE_W - ROW_W) {1'b0}}, ca_kept_q},
    {(ZM_MON_CS_PRE - ZM_MON_CS_CAUSE - CAUSE_W) {1'b0}},
    ca_cause_q,
    ca_missed_q,
    ca_source_q,
    ca_state_q
  };
  assign ca_frame = {4'd0, ca_beat_q, ca_sf_q};
  assign ca_done = ca_done_q;

endmodule
