// Token reference of a unit

module zm_token_ref #(
    parameter LAT = 1,
    parameter HELD = 0,
    parameter LANE_W = 6
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              rf_in_valid,
    input  wire              rf_in_tok,
    input  wire [LANE_W-1:0] rf_in_lane,
    output wire              rf_out_valid,
    output wire              rf_out_tok,
    output wire [LANE_W-1:0] rf_out_lane
);

  localparam ENTRY_W = 2 + LANE_W;
  localparam SEEN_W = $clog2(HELD + 2);

  wire [ENTRY_W-1:0] rf_release;
  reg  [ENTRY_W-1:0] rf_pipe_q   [0:LAT-1];
  integer stage;

  // pick the beat that this input beat releases
  generate
    if (HELD == 0) begin : g_direct
      assign rf_release = {rf_in_lane, rf_in_valid && rf_in_tok, rf_in_valid};
    end else begin : g_held
      reg [ SEEN_W-1:0] rf_seen_q;
      reg [ENTRY_W-2:0] rf_hist_q [0:HELD-1];

      // keep the last HELD valid beats
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rf_seen_q <= {SEEN_W{1'b0}};
          for (stage = 0; stage < HELD; stage = stage + 1) begin
            rf_hist_q[stage] <= {(ENTRY_W - 1) {1'b0}};
          end
        end else if (rf_in_valid) begin
          if (rf_seen_q != HELD[SEEN_W-1:0]) begin
            rf_seen_q <= rf_seen_q + 1'b1;
          end
          rf_hist_q[0] <= {rf_in_lane, rf_in_tok};
          for (stage = 1; stage < HELD; stage = stage + 1) begin
            rf_hist_q[stage] <= rf_hist_q[stage-1];
          end
        end
      end

      // release the beat HELD valid beats back
      assign rf_release = (rf_in_valid && rf_seen_q == HELD[SEEN_W-1:0]) ?
          {rf_hist_q[HELD-1], 1'b1} : {ENTRY_W{1'b0}};
    end
  endgenerate

  // delay the released beat by the unit latency
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < LAT; stage = stage + 1) begin
        rf_pipe_q[stage] <= {ENTRY_W{1'b0}};
      end
    end else begin
      rf_pipe_q[0] <= rf_release;
      for (stage = 1; stage < LAT; stage = stage + 1) begin
        rf_pipe_q[stage] <= rf_pipe_q[stage-1];
      end
    end
  end

  assign rf_out_valid = rf_pipe_q[LAT-1][0];
  assign rf_out_tok   = rf_pipe_q[LAT-1][1];
  assign rf_out_lane  = rf_pipe_q[LAT-1][2+:LANE_W];

endmodule
