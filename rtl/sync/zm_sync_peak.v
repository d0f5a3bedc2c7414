// Per-beat peak over the candidate lanes

module zm_sync_peak (
    clk,
    pk_enable,
    pk_pass,
    pk_mag,
    pk_found,
    pk_best_mag,
    pk_best_lane
);

  `include "zm_sync_defs.vh"

  localparam LANES = 64;
  localparam LANE_IDX_W = 6;
  localparam ITEM_W = 1 + ZM_SYNC_MAG_W + LANE_IDX_W;
  localparam L1 = 16;
  localparam L2 = 4;

  input wire clk;
  input wire pk_enable;
  input wire [LANES-1:0] pk_pass;
  input wire [LANES*ZM_SYNC_MAG_W-1:0] pk_mag;
  output wire pk_found;
  output wire [ZM_SYNC_MAG_W-1:0] pk_best_mag;
  output wire [LANE_IDX_W-1:0] pk_best_lane;

  reg [ITEM_W-1:0] pk_item_s0[0:LANES-1];
  reg [ITEM_W-1:0] pk_item_s1[0:L1-1];
  reg [ITEM_W-1:0] pk_item_s2[0:L2-1];
  reg [ITEM_W-1:0] pk_item_s3;
  integer lane;
  integer node;

  // pick the earlier item unless the later one is a strictly larger pass
  function [ITEM_W-1:0] pick;
    input [ITEM_W-1:0] early;
    input [ITEM_W-1:0] late;
    begin
      if (late[ITEM_W-1] &&
          (!early[ITEM_W-1] ||
           late[ITEM_W-2-:ZM_SYNC_MAG_W] > early[ITEM_W-2-:ZM_SYNC_MAG_W])) begin
        pick = late;
      end else begin
        pick = early;
      end
    end
  endfunction

  // pack pass, magnitude and lane
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      pk_item_s0[lane] = {
        pk_pass[lane], pk_mag[lane*ZM_SYNC_MAG_W+:ZM_SYNC_MAG_W], lane[LANE_IDX_W-1:0]
      };
    end
  end

  // reduce four to one per stage
  always @(posedge clk) begin
    if (pk_enable) begin
      for (node = 0; node < L1; node = node + 1) begin
        pk_item_s1[node] <= pick(
            pick(
                pk_item_s0[4*node], pk_item_s0[4*node+1]
            ),
            pick(
                pk_item_s0[4*node+2], pk_item_s0[4*node+3])
        );
      end
      for (node = 0; node < L2; node = node + 1) begin
        pk_item_s2[node] <= pick(
            pick(
                pk_item_s1[4*node], pk_item_s1[4*node+1]
            ),
            pick(
                pk_item_s1[4*node+2], pk_item_s1[4*node+3])
        );
      end
      pk_item_s3 <= pick(pick(pk_item_s2[0], pk_item_s2[1]), pick(pk_item_s2[2], pk_item_s2[3]));
    end
  end

  assign pk_found = pk_item_s3[ITEM_W-1];
  assign pk_best_mag = pk_item_s3[ITEM_W-2-:ZM_SYNC_MAG_W];
  assign pk_best_lane = pk_item_s3[0+:LANE_IDX_W];

endmodule
