// Data delay line

module zm_delay #(
    parameter WIDTH = 1,
    parameter DEPTH = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] dl_in,
    output wire [WIDTH-1:0] dl_out
);

  generate
    if (DEPTH == 0) begin : g_wire
      wire dl_clk_unused = clk;
      assign dl_out = dl_in;
    end else begin : g_pipe
      reg [WIDTH-1:0] dl_pipe_q[0:DEPTH-1];
      integer stage;

      always @(posedge clk) begin
        dl_pipe_q[0] <= dl_in;
        for (stage = 1; stage < DEPTH; stage = stage + 1) begin
          dl_pipe_q[stage] <= dl_pipe_q[stage-1];
        end
      end

      assign dl_out = dl_pipe_q[DEPTH-1];
    end
  endgenerate

endmodule
