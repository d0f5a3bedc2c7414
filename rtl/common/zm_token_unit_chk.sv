// Unit token checker

module zm_token_unit_chk #(
    parameter int LAT = 1,
    parameter int HELD = 0,
    parameter int FIELD_W = 1,
    parameter bit CHECK_VALID = 1'b1,
    parameter bit CHECK_TOKEN = 1'b1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_tok,
    input logic [FIELD_W-1:0] in_field,
    input logic               out_valid,
    input logic               out_tok,
    input logic [FIELD_W-1:0] out_field
);

  localparam int ENTRY_W = 2 + FIELD_W;
  localparam int SEEN_W = $clog2(HELD + 2);

  logic [ENTRY_W-1:0] release_beat;
  logic [ENTRY_W-1:0] pipe_q       [LAT];
  logic               ref_valid;
  logic               ref_tok;
  logic [FIELD_W-1:0] ref_field;

  // pick the input beat that this beat releases
  if (HELD == 0) begin : g_direct
    assign release_beat = {in_field, in_valid && in_tok, in_valid};
  end else begin : g_held
    logic [ SEEN_W-1:0] seen_q;
    logic [ENTRY_W-2:0] hist_q [HELD];

    // keep the last HELD valid beats
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seen_q <= '0;
        hist_q <= '{default: '0};
      end else if (in_valid) begin
        if (seen_q != SEEN_W'(HELD)) seen_q <= seen_q + 1'b1;
        hist_q[0] <= {in_field, in_tok};
        for (int stage = 1; stage < HELD; stage++) hist_q[stage] <= hist_q[stage-1];
      end
    end

    assign release_beat = (in_valid && seen_q == SEEN_W'(HELD)) ? {hist_q[HELD-1], 1'b1} : '0;
  end

  // delay the released beat by the unit latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_q <= '{default: '0};
    end else begin
      pipe_q[0] <= release_beat;
      for (int stage = 1; stage < LAT; stage++) pipe_q[stage] <= pipe_q[stage-1];
    end
  end

  assign ref_valid = pipe_q[LAT-1][0];
  assign ref_tok   = pipe_q[LAT-1][1];
  assign ref_field = pipe_q[LAT-1][2+:FIELD_W];

  // the beat leaves at the stated latency
  if (CHECK_VALID) begin : g_valid
    a_beat_latency :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid == ref_valid);
  end

  // the token leaves on its own beat, with its fields
  if (CHECK_TOKEN) begin : g_token
    a_token_beat :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_tok == ref_tok);

    a_token_field :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid && out_tok |-> out_field == ref_field);
  end

endmodule
