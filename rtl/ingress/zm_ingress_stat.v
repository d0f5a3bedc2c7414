// Block statistic

module zm_ingress_stat #(
    parameter N = 16,
    parameter IN_W = 16,
    parameter SUM_W = 40
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    st_valid,
    input  wire                    st_first,
    input  wire                    st_meas,
    input  wire                    st_last,
    input  wire       [N*IN_W-1:0] st_terms,
    output reg                     st_done,
    output reg signed [ SUM_W-1:0] st_sum
);

  localparam LEVELS = (N > 1) ? $clog2(N) : 1;
  localparam TREE_LAT = (LEVELS + 1) / 2;
  localparam FLAG_W = 4;

  wire signed [SUM_W-1:0] st_beat_sum;
  reg [FLAG_W-1:0] st_flags_q[0:TREE_LAT-1];
  wire [FLAG_W-1:0] st_flags_in;
  wire [FLAG_W-1:0] st_flags_out;
  wire st_add;

  // sum the lanes of one beat
  zm_sum_tree #(
      .N    (N),
      .IN_W (IN_W),
      .OUT_W(SUM_W)
  ) u_tree (
      .clk     (clk),
      .tree_in (st_terms),
      .tree_sum(st_beat_sum)
  );

  // carry the beat flags beside the tree
  assign st_flags_in = {st_last, st_meas, st_first, st_valid};

  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < TREE_LAT; stage = stage + 1) begin
        st_flags_q[stage] <= {FLAG_W{1'b0}};
      end
    end else begin
      st_flags_q[0] <= st_flags_in;
      for (stage = 1; stage < TREE_LAT; stage = stage + 1) begin
        st_flags_q[stage] <= st_flags_q[stage-1];
      end
    end
  end

  assign st_flags_out = st_flags_q[TREE_LAT-1];
  assign st_add = st_flags_out[0] && st_flags_out[2];

  // accumulate the measurement block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_sum  <= {SUM_W{1'b0}};
      st_done <= 1'b0;
    end else begin
      st_done <= st_add && st_flags_out[3];
      if (st_add) begin
        st_sum <= (st_flags_out[1] ? {SUM_W{1'b0}} : st_sum) + st_beat_sum;
      end
    end
  end

endmodule
