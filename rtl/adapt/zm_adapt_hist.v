// Regressor history

module zm_adapt_hist #(
    parameter NADAPT = 8,
    parameter NTAPS  = 15
) (
    input wire clk,
    input wire rst_n,

    input wire                       hs_wr,
    input wire [NADAPT*NTAPS*12-1:0] hs_xi,
    input wire [NADAPT*NTAPS*12-1:0] hs_xq,
    input wire [NADAPT*NTAPS*12-1:0] hs_yi,
    input wire [NADAPT*NTAPS*12-1:0] hs_yq,

    input  wire [                5:0] hs_rd_ptr,
    output wire [NADAPT*NTAPS*12-1:0] hs_rd_xi,
    output wire [NADAPT*NTAPS*12-1:0] hs_rd_xq,
    output wire [NADAPT*NTAPS*12-1:0] hs_rd_yi,
    output wire [NADAPT*NTAPS*12-1:0] hs_rd_yq
);

  localparam SW = 12;
  localparam CENTRE = (NTAPS - 1) / 2;
  localparam DEPTH = 64;
  // lanes 2 samples apart share all but two of their samples
  localparam SAMPLES = 2 * (NADAPT - 1) + NTAPS;
  localparam ENTRY_W = SAMPLES * 4 * SW;

  reg [ENTRY_W-1:0] hs_mem_q[0:DEPTH-1];
  reg [ENTRY_W-1:0] hs_rd_q;
  reg [5:0] hs_wr_ptr_q;

  wire [ENTRY_W-1:0] hs_entry;

  // sample i is lane 0 tap 2C - i, or for i > 2C lane k tap 2k + 2C - i
  genvar sample;
  genvar lane;
  genvar tap;
  generate
    for (sample = 0; sample < SAMPLES; sample = sample + 1) begin : g_pack
      localparam integer LANE = (sample <= 2 * CENTRE) ? 0 : (sample - 2 * CENTRE + 1) / 2;
      localparam integer TAP = 2 * LANE + 2 * CENTRE - sample;
      localparam integer SLOT = (LANE * NTAPS + TAP) * SW;
      assign hs_entry[(4*sample+0)*SW+:SW] = hs_xi[SLOT+:SW];
      assign hs_entry[(4*sample+1)*SW+:SW] = hs_xq[SLOT+:SW];
      assign hs_entry[(4*sample+2)*SW+:SW] = hs_yi[SLOT+:SW];
      assign hs_entry[(4*sample+3)*SW+:SW] = hs_yq[SLOT+:SW];
    end

    for (lane = 0; lane < NADAPT; lane = lane + 1) begin : g_lane
      for (tap = 0; tap < NTAPS; tap = tap + 1) begin : g_tap
        localparam integer SAMPLE = 2 * lane + 2 * CENTRE - tap;
        localparam integer SLOT = (lane * NTAPS + tap) * SW;
        assign hs_rd_xi[SLOT+:SW] = hs_rd_q[(4*SAMPLE+0)*SW+:SW];
        assign hs_rd_xq[SLOT+:SW] = hs_rd_q[(4*SAMPLE+1)*SW+:SW];
        assign hs_rd_yi[SLOT+:SW] = hs_rd_q[(4*SAMPLE+2)*SW+:SW];
        assign hs_rd_yq[SLOT+:SW] = hs_rd_q[(4*SAMPLE+3)*SW+:SW];
      end
    end
  endgenerate

  // one entry per mimo output beat
  always @(posedge clk) begin
    if (hs_wr) begin
      hs_mem_q[hs_wr_ptr_q] <= hs_entry;
    end
    hs_rd_q <= hs_mem_q[hs_rd_ptr];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hs_wr_ptr_q <= 6'd0;
    end else if (hs_wr) begin
      hs_wr_ptr_q <= hs_wr_ptr_q + 1'b1;
    end
  end

endmodule
