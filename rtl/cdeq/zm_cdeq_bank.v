// Coefficient banks and window

module zm_cdeq_bank #(
    parameter N   = 32,
    parameter CW  = 12,
    parameter AW  = 12,
    parameter ONE = 1024
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            cm_bank_lock,
    input  wire            cd_in_sel,
    input  wire            cd_mul_sel,
    input  wire            cd_win_req,
    input  wire            cd_win_we,
    input  wire [  AW-1:0] cd_win_addr,
    input  wire [    31:0] cd_win_wdata,
    output reg             cd_win_ack,
    output reg  [    31:0] cd_win_rdata,
    output reg             cd_win_err,
    output wire [CW*N-1:0] cd_bank0_re,
    output wire [CW*N-1:0] cd_bank0_im,
    output wire [CW*N-1:0] cd_bank1_re,
    output wire [CW*N-1:0] cd_bank1_im
);

  // window index fields
  localparam INDEX_W = 9;
  localparam BANK_BIT = 9;
  localparam SPARE_LSB = 10;
  localparam SPARE_W = AW - SPARE_LSB;

  // coefficient word fields
  localparam WORD_RE = 0;
  localparam WORD_IM = 16;
  localparam PAD_W = 16 - CW;

  // read mux split
  localparam GROUP = 16;
  localparam GROUP_W = 4;
  localparam GROUPS = N / GROUP;
  localparam ENTRY_W = 2 * CW;
  localparam GROUP_SEL_W = INDEX_W - GROUP_W;

  localparam signed [CW-1:0] COEF_ONE = ONE;

  // access in progress, one flag per clock
  reg                       cd_win_s1_q;
  reg                       cd_win_s2_q;
  wire                      cd_win_busy;
  wire                      cd_win_start;

  // request decode
  wire                      cd_range_err;
  wire                      cd_bank_busy;
  wire                      cd_write_err;
  wire                      cd_access_err;

  reg                       cd_we_s1;
  reg                       cd_wen_s1;
  reg                       cd_err_s1;
  reg                       cd_bank_s1;
  reg  [       INDEX_W-1:0] cd_index_s1;
  reg  [            CW-1:0] cd_wdata_re_s1;
  reg  [            CW-1:0] cd_wdata_im_s1;

  reg                       cd_rd_en_s2;
  reg  [GROUPS*ENTRY_W-1:0] cd_rd_group_s2;
  wire [       ENTRY_W-1:0] cd_rd_word_s2;

  assign cd_win_busy = cd_win_s1_q | cd_win_s2_q | cd_win_ack;
  assign cd_win_start = cd_win_req & ~cd_win_busy;

  // refuse out of range, locked and active-bank accesses
  assign cd_range_err = (cd_win_addr[SPARE_LSB+:SPARE_W] != {SPARE_W{1'b0}}) ||
      ({{(32 - INDEX_W) {1'b0}}, cd_win_addr[INDEX_W-1:0]} >= N);
  assign cd_bank_busy = (cd_win_addr[BANK_BIT] == cd_in_sel) ||
      (cd_win_addr[BANK_BIT] == cd_mul_sel);
  assign cd_write_err = cd_win_we & (cm_bank_lock | cd_bank_busy);
  assign cd_access_err = cd_range_err | cd_write_err;

  // track the access
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cd_win_s1_q <= 1'b0;
      cd_win_s2_q <= 1'b0;
      cd_win_ack  <= 1'b0;
      cd_wen_s1   <= 1'b0;
      cd_rd_en_s2 <= 1'b0;
    end else begin
      cd_win_s1_q <= cd_win_start;
      cd_win_s2_q <= cd_win_s1_q;
      cd_win_ack  <= cd_win_s2_q;
      cd_wen_s1   <= cd_win_start & cd_win_we & ~cd_access_err;
      cd_rd_en_s2 <= cd_win_s1_q & ~cd_we_s1 & ~cd_err_s1;
    end
  end

  // capture the request
  always @(posedge clk) begin
    if (cd_win_start) begin
      cd_we_s1       <= cd_win_we;
      cd_err_s1      <= cd_access_err;
      cd_bank_s1     <= cd_win_addr[BANK_BIT];
      cd_index_s1    <= cd_win_addr[INDEX_W-1:0];
      cd_wdata_re_s1 <= cd_win_wdata[WORD_RE+:CW];
      cd_wdata_im_s1 <= cd_win_wdata[WORD_IM+:CW];
    end
  end

  // coefficient registers
  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_entry
      reg [CW-1:0] cd_bank0_re_q;
      reg [CW-1:0] cd_bank0_im_q;
      reg [CW-1:0] cd_bank1_re_q;
      reg [CW-1:0] cd_bank1_im_q;
      wire cd_hit_s1;

      assign cd_hit_s1 = cd_wen_s1 && (cd_index_s1 == entry);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cd_bank0_re_q <= COEF_ONE;
          cd_bank0_im_q <= {CW{1'b0}};
          cd_bank1_re_q <= COEF_ONE;
          cd_bank1_im_q <= {CW{1'b0}};
        end else begin
          if (cd_hit_s1 && !cd_bank_s1) begin
            cd_bank0_re_q <= cd_wdata_re_s1;
            cd_bank0_im_q <= cd_wdata_im_s1;
          end
          if (cd_hit_s1 && cd_bank_s1) begin
            cd_bank1_re_q <= cd_wdata_re_s1;
            cd_bank1_im_q <= cd_wdata_im_s1;
          end
        end
      end

      assign cd_bank0_re[entry*CW+:CW] = cd_bank0_re_q;
      assign cd_bank0_im[entry*CW+:CW] = cd_bank0_im_q;
      assign cd_bank1_re[entry*CW+:CW] = cd_bank1_re_q;
      assign cd_bank1_im[entry*CW+:CW] = cd_bank1_im_q;
    end
  endgenerate

  // read the addressed entry of every group
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam [GROUP_SEL_W-1:0] GROUP_SEL = group;
      wire [INDEX_W-1:0] cd_word_s1;

      assign cd_word_s1 = {GROUP_SEL, cd_index_s1[GROUP_W-1:0]};

      always @(posedge clk) begin
        if (cd_bank_s1) begin
          cd_rd_group_s2[group*ENTRY_W+:ENTRY_W] <= {
            cd_bank1_im[cd_word_s1*CW+:CW], cd_bank1_re[cd_word_s1*CW+:CW]
          };
        end else begin
          cd_rd_group_s2[group*ENTRY_W+:ENTRY_W] <= {
            cd_bank0_im[cd_word_s1*CW+:CW], cd_bank0_re[cd_word_s1*CW+:CW]
          };
        end
      end
    end

    // pick the group in the second clock
    if (GROUPS > 1) begin : g_wide
      reg [GROUP_SEL_W-1:0] cd_group_s2;

      always @(posedge clk) begin
        if (cd_win_s1_q) begin
          cd_group_s2 <= cd_index_s1[INDEX_W-1:GROUP_W];
        end
      end

      assign cd_rd_word_s2 = cd_rd_group_s2[cd_group_s2*ENTRY_W+:ENTRY_W];
    end else begin : g_narrow
      assign cd_rd_word_s2 = cd_rd_group_s2;
    end
  endgenerate

  // format the answer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cd_win_rdata <= 32'd0;
      cd_win_err   <= 1'b0;
    end else if (cd_win_s2_q) begin
      cd_win_err <= cd_err_s1;
      if (cd_rd_en_s2) begin
        cd_win_rdata <= {{PAD_W{1'b0}}, cd_rd_word_s2[CW+:CW], {PAD_W{1'b0}}, cd_rd_word_s2[0+:CW]};
      end else begin
        cd_win_rdata <= 32'd0;
      end
    end
  end

endmodule
