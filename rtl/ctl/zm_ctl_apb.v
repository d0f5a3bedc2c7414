// APB4 slave and window forwarding

module zm_ctl_apb #(
    parameter WIN_AW = 12
) (
    input wire clk,
    input wire rst_n,

    input  wire [15:0] paddr,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    output wire        ap_reg_req,
    output wire        ap_write,
    output wire [15:0] ap_addr,
    output wire [31:0] ap_wdata,
    output wire [ 3:0] ap_strb,
    output wire [ 2:0] ap_cap_cmd,
    input  wire [31:0] rg_rdata,
    input  wire        rg_err,

    output wire              cd_win_req,
    output wire              cd_win_we,
    output wire [WIN_AW-1:0] cd_win_addr,
    output wire [      31:0] cd_win_wdata,
    input  wire              cd_win_ack,
    input  wire [      31:0] cd_win_rdata,
    input  wire              cd_win_err,

    output wire              ad_win_req,
    output wire              ad_win_we,
    output wire [WIN_AW-1:0] ad_win_addr,
    output wire [      31:0] ad_win_wdata,
    input  wire              ad_win_ack,
    input  wire [      31:0] ad_win_rdata,
    input  wire              ad_win_err,

    output wire              mo_win_req,
    output wire              mo_win_we,
    output wire [WIN_AW-1:0] mo_win_addr,
    output wire [      31:0] mo_win_wdata,
    input  wire              mo_win_ack,
    input  wire [      31:0] mo_win_rdata,
    input  wire              mo_win_err
);

  `include "zm_regs.vh"

  // transfer states
  localparam AP_STATE_W = 2;
  localparam [AP_STATE_W-1:0] AP_IDLE = 2'd0;
  localparam [AP_STATE_W-1:0] AP_DECODE = 2'd1;
  localparam [AP_STATE_W-1:0] AP_WINDOW = 2'd2;
  localparam [AP_STATE_W-1:0] AP_DONE = 2'd3;

  // window select
  localparam WIN_SEL_W = 2;
  localparam [WIN_SEL_W-1:0] WIN_NONE = 2'd0;
  localparam [WIN_SEL_W-1:0] WIN_CD = 2'd1;
  localparam [WIN_SEL_W-1:0] WIN_TAP = 2'd2;
  localparam [WIN_SEL_W-1:0] WIN_CAP = 2'd3;

  localparam [15:0] CD_END = ZM_WIN_CD_BASE + ZM_WIN_CD_SIZE;
  localparam [15:0] TAP_END = ZM_WIN_TAP_BASE + ZM_WIN_TAP_SIZE;
  localparam [15:0] CAP_END = ZM_WIN_CAP_BASE + ZM_WIN_CAP_SIZE;

  reg  [AP_STATE_W-1:0] ap_state_q;
  reg  [          15:0] ap_addr_q;
  reg                   ap_write_q;
  reg  [          31:0] ap_wdata_q;
  reg  [           3:0] ap_strb_q;
  reg  [          31:0] ap_rdata_q;
  reg                   ap_err_q;
  reg                   ap_ready_q;
  reg  [ WIN_SEL_W-1:0] ap_win_q;
  reg                   ap_cd_req_q;
  reg                   ap_ad_req_q;
  reg                   ap_mo_req_q;
  reg  [    WIN_AW-1:0] ap_win_addr_q;
  reg  [           2:0] ap_cap_cmd_q;

  reg  [ WIN_SEL_W-1:0] ap_win_sel;
  reg  [    WIN_AW-1:0] ap_win_offset;
  wire                  ap_win_ack;
  wire [          31:0] ap_win_rdata;
  wire                  ap_win_err;
  wire                  ap_partial;
  wire                  ap_unused;

  // decode the window of the held address
  always @(*) begin
    ap_win_sel = WIN_NONE;
    ap_win_offset = {WIN_AW{1'b0}};
    if (ap_addr_q >= ZM_WIN_CD_BASE && ap_addr_q < CD_END) begin
      ap_win_sel = WIN_CD;
      ap_win_offset = ap_addr_q[WIN_AW+1:2] - ZM_WIN_CD_BASE[WIN_AW+1:2];
    end else if (ap_addr_q >= ZM_WIN_TAP_BASE && ap_addr_q < TAP_END) begin
      ap_win_sel = WIN_TAP;
      ap_win_offset = ap_addr_q[WIN_AW+1:2] - ZM_WIN_TAP_BASE[WIN_AW+1:2];
    end else if (ap_addr_q >= ZM_WIN_CAP_BASE && ap_addr_q < CAP_END) begin
      ap_win_sel = WIN_CAP;
      ap_win_offset = ap_addr_q[WIN_AW+1:2] - ZM_WIN_CAP_BASE[WIN_AW+1:2];
    end
  end

  // Window memories have no byte enables, so a partial write is refused
  // instead of being forwarded as a full word.
  assign ap_partial = ap_write_q && (ap_strb_q != 4'hF);

  // select the answering window
  assign ap_win_ack = (ap_win_q == WIN_CD) ? cd_win_ack :
                      (ap_win_q == WIN_TAP) ? ad_win_ack :
                      (ap_win_q == WIN_CAP) ? mo_win_ack : 1'b0;
  assign ap_win_rdata = (ap_win_q == WIN_CD) ? cd_win_rdata :
                        (ap_win_q == WIN_TAP) ? ad_win_rdata : mo_win_rdata;
  assign ap_win_err = (ap_win_q == WIN_CD) ? cd_win_err :
                      (ap_win_q == WIN_TAP) ? ad_win_err : mo_win_err;

  // run the transfer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_state_q <= AP_IDLE;
      ap_addr_q <= 16'd0;
      ap_write_q <= 1'b0;
      ap_wdata_q <= 32'd0;
      ap_strb_q <= 4'd0;
      ap_rdata_q <= 32'd0;
      ap_err_q <= 1'b0;
      ap_ready_q <= 1'b0;
      ap_win_q <= WIN_NONE;
      ap_cd_req_q <= 1'b0;
      ap_ad_req_q <= 1'b0;
      ap_mo_req_q <= 1'b0;
      ap_win_addr_q <= {WIN_AW{1'b0}};
    end else begin
      case (ap_state_q)
        AP_IDLE: begin
          // Start on psel alone so that an access phase that spans the end
          // of reset is still answered.
          if (psel) begin
            ap_addr_q  <= {paddr[15:2], 2'b00};
            ap_write_q <= pwrite;
            ap_wdata_q <= pwdata;
            ap_strb_q  <= pwrite ? pstrb : 4'h0;
            ap_state_q <= AP_DECODE;
          end
        end
        AP_DECODE: begin
          if (ap_win_sel == WIN_NONE) begin
            ap_rdata_q <= ap_write_q ? 32'd0 : rg_rdata;
            ap_err_q   <= rg_err;
            ap_ready_q <= 1'b1;
            ap_state_q <= AP_DONE;
          end else if (ap_partial) begin
            ap_rdata_q <= 32'd0;
            ap_err_q   <= 1'b1;
            ap_ready_q <= 1'b1;
            ap_state_q <= AP_DONE;
          end else begin
            ap_win_q <= ap_win_sel;
            ap_win_addr_q <= ap_win_offset;
            ap_cd_req_q <= (ap_win_sel == WIN_CD);
            ap_ad_req_q <= (ap_win_sel == WIN_TAP);
            ap_mo_req_q <= (ap_win_sel == WIN_CAP);
            ap_state_q <= AP_WINDOW;
          end
        end
        AP_WINDOW: begin
          if (ap_win_ack) begin
            ap_rdata_q <= ap_write_q ? 32'd0 : ap_win_rdata;
            ap_err_q <= ap_win_err;
            ap_ready_q <= 1'b1;
            ap_cd_req_q <= 1'b0;
            ap_ad_req_q <= 1'b0;
            ap_mo_req_q <= 1'b0;
            ap_win_q <= WIN_NONE;
            ap_state_q <= AP_DONE;
          end
        end
        default: begin
          ap_rdata_q <= 32'd0;
          ap_err_q   <= 1'b0;
          ap_ready_q <= 1'b0;
          ap_state_q <= AP_IDLE;
        end
      endcase
    end
  end

  // Decode a MON_CAP_CMD write from the setup phase, so that the command
  // leaves a flop in the decode clock, where the register writes act. The
  // register is always writable and has no range check.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_cap_cmd_q <= 3'd0;
    end else if ((ap_state_q == AP_IDLE) && psel && pwrite &&
                 (paddr[15:2] == ZM_REG_MON_CAP_CMD[15:2])) begin
      ap_cap_cmd_q <= pwdata[2:0] & {3{pstrb[0]}};
    end else begin
      ap_cap_cmd_q <= 3'd0;
    end
  end

  // Every transfer waits at least one clock, so the access phase is never
  // sampled from penable and the byte offset is ignored.
  assign ap_unused = &{1'b0, penable, paddr[1:0]};

  // pass register accesses in the decode clock
  assign ap_reg_req = (ap_state_q == AP_DECODE) && (ap_win_sel == WIN_NONE);
  assign ap_write = ap_write_q;
  assign ap_addr = ap_addr_q;
  assign ap_wdata = ap_wdata_q;
  assign ap_strb = ap_strb_q;
  assign ap_cap_cmd = ap_cap_cmd_q;

  // drive the completer outputs
  assign pready = ap_ready_q;
  assign prdata = ap_rdata_q;
  assign pslverr = ap_err_q;

  // drive the window requests
  assign cd_win_req = ap_cd_req_q;
  assign ad_win_req = ap_ad_req_q;
  assign mo_win_req = ap_mo_req_q;
  assign cd_win_we = ap_write_q;
  assign ad_win_we = ap_write_q;
  assign mo_win_we = ap_write_q;
  assign cd_win_addr = ap_win_addr_q;
  assign ad_win_addr = ap_win_addr_q;
  assign mo_win_addr = ap_win_addr_q;
  assign cd_win_wdata = ap_wdata_q;
  assign ad_win_wdata = ap_wdata_q;
  assign mo_win_wdata = ap_wdata_q;

endmodule
