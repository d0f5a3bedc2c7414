// Beat delay line for proofs

module zm_token_pipe_fv #(
    parameter WIDTH = 4,
    parameter DEPTH = 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [          WIDTH-1:0] tp_in,
    output wire [WIDTH*(DEPTH+1)-1:0] tp_taps
);

  // tap k holds the beat of k clocks ago
  assign tp_taps[WIDTH-1:0] = tp_in;

  generate
    if (DEPTH == 1) begin : g_one
      reg [WIDTH-1:0] tp_pipe_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tp_pipe_q <= {WIDTH{1'b0}};
        end else begin
          tp_pipe_q <= tp_in;
        end
      end
      assign tp_taps[2*WIDTH-1:WIDTH] = tp_pipe_q;
    end else if (DEPTH > 1) begin : g_pipe
      reg [WIDTH*DEPTH-1:0] tp_pipe_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tp_pipe_q <= {WIDTH * DEPTH{1'b0}};
        end else begin
          tp_pipe_q <= {tp_pipe_q[WIDTH*(DEPTH-1)-1:0], tp_in};
        end
      end
      assign tp_taps[WIDTH*(DEPTH+1)-1:WIDTH] = tp_pipe_q;
    end
  endgenerate

`ifdef FORMAL
  // The epoch changes exactly at a token, and a token comes with a beat.
  // These neighbour relations make the chain proof inductive.
  integer stage;
  always @(*) begin
    if (rst_n) begin
      for (stage = 0; stage <= DEPTH; stage = stage + 1) begin
        if (tp_taps[stage*WIDTH+1]) begin
          assert (tp_taps[stage*WIDTH]);
        end
      end
      for (stage = 0; stage < DEPTH; stage = stage + 1) begin
        assert ((tp_taps[stage*WIDTH+2+:WIDTH-2] != tp_taps[(stage+1)*WIDTH+2+:WIDTH-2]) ==
                tp_taps[stage*WIDTH+1]);
      end
    end
  end
`endif

endmodule
