// Tap energy centroid

module zm_adapt_cent #(
    parameter NTAPS = 15
) (
    input wire clk,
    input wire rst_n,

    input wire [4*NTAPS*16-1:0] ct_taps_re,
    input wire [4*NTAPS*16-1:0] ct_taps_im,

    output wire signed [27:0] ct_moment,
    output wire        [27:0] ct_energy,
    output reg                ct_late,
    output reg                ct_early
);

  localparam CENTRE = (NTAPS - 1) / 2;
  localparam TOP_W = 8;
  localparam SQ_W = 2 * TOP_W;
  localparam E_W = SQ_W + 3;
  localparam M_W = 28;
  localparam TREE_LAT = ($clog2(NTAPS) + 1) / 2;
  localparam TREE_PAD = 3 - TREE_LAT;
  localparam PIPE = 7;

  reg [PIPE-1:0] ct_live_q;

  wire [NTAPS*M_W-1:0] ct_weighted;
  wire [NTAPS*M_W-1:0] ct_plain;
  wire signed [M_W-1:0] ct_moment_tree;
  wire signed [M_W-1:0] ct_energy_tree;
  wire signed [M_W-1:0] ct_moment_pipe;
  wire [M_W-1:0] ct_energy_pipe;

  genvar tap;
  genvar part;
  generate
    for (tap = 0; tap < NTAPS; tap = tap + 1) begin : g_tap
      localparam integer DISTANCE = tap - CENTRE;
      localparam signed [M_W-1:0] OFFSET = DISTANCE[M_W-1:0];
      reg [8*SQ_W-1:0] ct_square_s1;
      reg [E_W-1:0] ct_low_s2;
      reg [E_W-1:0] ct_high_s2;
      reg [E_W-1:0] ct_energy_s3;
      reg signed [M_W-1:0] ct_weighted_s4;
      reg [E_W-1:0] ct_energy_s4;

      // squares of the top eight bits of every part
      for (part = 0; part < 8; part = part + 1) begin : g_part
        localparam integer SLOT = ((part / 2) * NTAPS + tap) * 16;
        wire signed [TOP_W-1:0] ct_top;
        wire signed [ SQ_W-1:0] ct_product;

        assign ct_top = (part % 2 == 0) ? ct_taps_re[SLOT+8+:TOP_W] : ct_taps_im[SLOT+8+:TOP_W];
        assign ct_product = ct_top * ct_top;
        always @(posedge clk) begin
          ct_square_s1[part*SQ_W+:SQ_W] <= ct_product;
        end
      end

      // energy of the tap position
      always @(posedge clk) begin
        ct_low_s2 <= quad_sum(ct_square_s1[0+:4*SQ_W]);
        ct_high_s2 <= quad_sum(ct_square_s1[4*SQ_W+:4*SQ_W]);
        ct_energy_s3 <= ct_low_s2 + ct_high_s2;
        ct_weighted_s4 <= OFFSET * $signed({{(M_W - E_W) {1'b0}}, ct_energy_s3});
        ct_energy_s4 <= ct_energy_s3;
      end

      assign ct_weighted[tap*M_W+:M_W] = ct_weighted_s4;
      assign ct_plain[tap*M_W+:M_W] = {{(M_W - E_W) {1'b0}}, ct_energy_s4};
    end
  endgenerate

  // moment and total energy
  zm_sum_tree #(
      .N    (NTAPS),
      .IN_W (M_W),
      .OUT_W(M_W)
  ) u_moment (
      .clk     (clk),
      .tree_in (ct_weighted),
      .tree_sum(ct_moment_tree)
  );
  zm_sum_tree #(
      .N    (NTAPS),
      .IN_W (M_W),
      .OUT_W(M_W)
  ) u_energy (
      .clk     (clk),
      .tree_in (ct_plain),
      .tree_sum(ct_energy_tree)
  );
  zm_delay #(
      .WIDTH(2 * M_W),
      .DEPTH(TREE_PAD)
  ) u_pad (
      .clk   (clk),
      .dl_in ({ct_energy_tree, ct_moment_tree}),
      .dl_out({ct_energy_pipe, ct_moment_pipe})
  );

  // hold the outputs at zero until the pipeline holds post-reset taps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_live_q <= {PIPE{1'b0}};
    end else begin
      ct_live_q <= {ct_live_q[PIPE-2:0], 1'b1};
    end
  end

  assign ct_moment = ct_live_q[PIPE-1] ? ct_moment_pipe : {M_W{1'b0}};
  assign ct_energy = ct_live_q[PIPE-1] ? ct_energy_pipe : {M_W{1'b0}};

  // one symbol off centre in either direction
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_late  <= 1'b0;
      ct_early <= 1'b0;
    end else begin
      ct_late  <= (ct_moment >= $signed({ct_energy[M_W-2:0], 1'b0})) && (ct_energy != 0);
      ct_early <= (ct_moment <= -$signed({ct_energy[M_W-2:0], 1'b0})) && (ct_energy != 0);
    end
  end

  function [E_W-1:0] quad_sum;
    input [4*SQ_W-1:0] squares;
    begin
      quad_sum = (widen(squares[0+:SQ_W]) + widen(squares[SQ_W+:SQ_W])) +
          (widen(squares[2*SQ_W+:SQ_W]) + widen(squares[3*SQ_W+:SQ_W]));
    end
  endfunction

  function [E_W-1:0] widen;
    input [SQ_W-1:0] value;
    begin
      widen = {{(E_W - SQ_W) {1'b0}}, value};
    end
  endfunction

endmodule
