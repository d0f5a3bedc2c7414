// Quarter-turn unwrap

module zm_cpr_unwrap #(
    parameter P = 8,
    parameter NPHASES = 32
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         uw_clear,
    input  wire                         uw_valid,
    input  wire [P*$clog2(NPHASES)-1:0] uw_index,
    output wire [              P*2-1:0] uw_quarter,
    output wire [P*$clog2(NPHASES)-1:0] uw_out_index
);

  `include "zm_params.vh"

  localparam IDX_W = $clog2(NPHASES);
  localparam STEP_W = IDX_W + 2;
  localparam PREFIX_LAT = (ZM_LANE_W + 1) / 2;
  localparam integer HALF_GRID_I = NPHASES / 2;
  localparam signed [STEP_W-1:0] HALF_GRID = HALF_GRID_I[STEP_W-1:0];
  localparam signed [STEP_W-1:0] FULL_GRID = NPHASES[STEP_W-1:0];

  reg [IDX_W-1:0] uw_last_q;
  reg uw_valid_s1;
  reg [P*2-1:0] uw_jump_s1;
  reg [P*IDX_W-1:0] uw_index_s1;
  wire [P*2-1:0] uw_jump_prefix;
  reg [PREFIX_LAT-1:0] uw_pre_valid_q;
  reg [P*IDX_W-1:0] uw_pre_index_q[0:PREFIX_LAT-1];
  reg [1:0] uw_carry_q;
  reg [P*2-1:0] uw_jump;
  reg [IDX_W-1:0] uw_prev;
  reg signed [STEP_W-1:0] uw_diff;
  integer lane;
  integer stage;

  // compare each lane with the one before it
  always @(*) begin
    for (lane = 0; lane < P; lane = lane + 1) begin
      uw_prev = (lane == 0) ? uw_last_q : uw_index[(lane-1)*IDX_W+:IDX_W];
      uw_diff = $signed({2'b00, uw_index[lane*IDX_W+:IDX_W]}) - $signed({2'b00, uw_prev});
      if (uw_diff > HALF_GRID) begin
        uw_jump[lane*2+:2] = 2'd3;
      end else if (uw_diff < -HALF_GRID) begin
        uw_jump[lane*2+:2] = 2'd1;
      end else begin
        uw_jump[lane*2+:2] = 2'd0;
      end
    end
  end

  // register the jumps and keep the last estimate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uw_last_q   <= {IDX_W{1'b0}};
      uw_valid_s1 <= 1'b0;
    end else begin
      uw_valid_s1 <= uw_valid;
      if (uw_clear) begin
        uw_last_q <= {IDX_W{1'b0}};
      end else if (uw_valid) begin
        uw_last_q <= uw_index[(P-1)*IDX_W+:IDX_W];
      end
    end
  end

  always @(posedge clk) begin
    uw_jump_s1  <= uw_jump;
    uw_index_s1 <= uw_index;
  end

  // sum the jumps across the lanes, modulo 4
  zm_cpr_prefix #(
      .P(P),
      .WIDTH(2)
  ) u_prefix (
      .clk(clk),
      .pf_in(uw_jump_s1),
      .pf_out(uw_jump_prefix)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uw_pre_valid_q <= {PREFIX_LAT{1'b0}};
    end else begin
      uw_pre_valid_q[0] <= uw_valid_s1;
      for (stage = 1; stage < PREFIX_LAT; stage = stage + 1) begin
        uw_pre_valid_q[stage] <= uw_pre_valid_q[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    uw_pre_index_q[0] <= uw_index_s1;
    for (stage = 1; stage < PREFIX_LAT; stage = stage + 1) begin
      uw_pre_index_q[stage] <= uw_pre_index_q[stage-1];
    end
  end

  // add the carry from the previous beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uw_carry_q <= 2'd0;
    end else begin
      if (uw_clear) begin
        uw_carry_q <= 2'd0;
      end else if (uw_pre_valid_q[PREFIX_LAT-1]) begin
        uw_carry_q <= uw_carry_q + uw_jump_prefix[(P-1)*2+:2];
      end
    end
  end

  // The quarter counts leave unregistered, because the cpr hold searches on
  // them a clock before the beat enters it.
  genvar glane;
  generate
    for (glane = 0; glane < P; glane = glane + 1) begin : g_quarter
      assign uw_quarter[glane*2+:2] = uw_carry_q + uw_jump_prefix[glane*2+:2];
    end
  endgenerate

  assign uw_out_index = uw_pre_index_q[PREFIX_LAT-1];

endmodule
