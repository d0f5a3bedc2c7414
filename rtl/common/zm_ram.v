// Single-port RAM wrapper

module zm_ram #(
    parameter WIDTH = 32,
    parameter DEPTH = 4096
) (
    input  wire                     clk,
    input  wire                     ram_en,
    input  wire                     ram_we,
    input  wire [$clog2(DEPTH)-1:0] ram_addr,
    input  wire [        WIDTH-1:0] ram_wdata,
    output reg  [        WIDTH-1:0] ram_rdata
);

  // Behavioural array. The synthesis build maps arrays over 4,096 bits to
  // the PDK's memory macros, which have no reset, so neither has this model.
  reg [WIDTH-1:0] ram_array[0:DEPTH-1];

  always @(posedge clk) begin
    if (ram_en) begin
      if (ram_we) begin
        ram_array[ram_addr] <= ram_wdata;
      end
      ram_rdata <= ram_array[ram_addr];
    end
  end

endmodule
