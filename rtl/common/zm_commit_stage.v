// Commit stage

module zm_commit_stage #(
    parameter WIDTH = 1,
    parameter LAT = 0,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     cs_valid,
    input  wire                     cs_tok,
    input  wire [        WIDTH-1:0] cs_pend,
    output wire [WIDTH*(LAT+1)-1:0] cs_value
);

  reg  [WIDTH-1:0] cs_held_q;
  wire [WIDTH-1:0] cs_value_s0;

  // load the pending bank on the token beat
  assign cs_value_s0 = (cs_valid && cs_tok) ? cs_pend : cs_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_held_q <= RESET_VALUE;
    end else begin
      cs_held_q <= cs_value_s0;
    end
  end

  assign cs_value[WIDTH-1:0] = cs_value_s0;

  // follow the beat down the unit pipeline
  generate
    if (LAT > 0) begin : g_pipe
      reg [WIDTH*LAT-1:0] cs_pipe_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cs_pipe_q[WIDTH-1:0] <= RESET_VALUE;
        end else begin
          cs_pipe_q[WIDTH-1:0] <= cs_value_s0;
        end
      end
      genvar stage;
      for (stage = 1; stage < LAT; stage = stage + 1) begin : g_stage
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cs_pipe_q[stage*WIDTH+:WIDTH] <= RESET_VALUE;
          end else begin
            cs_pipe_q[stage*WIDTH+:WIDTH] <= cs_pipe_q[(stage-1)*WIDTH+:WIDTH];
          end
        end
      end
      assign cs_value[WIDTH*(LAT+1)-1:WIDTH] = cs_pipe_q;
    end
  endgenerate

endmodule
