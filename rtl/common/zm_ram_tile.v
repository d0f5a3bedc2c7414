// RAM macro tile

module zm_ram_tile #(
    parameter KIND  = 3,
    parameter WIDTH = 32,
    parameter AW    = 8
) (
    input  wire             clk,
    input  wire             tile_ce,
    input  wire             tile_we,
    input  wire [   AW-1:0] tile_addr,
    input  wire [WIDTH-1:0] tile_wdata,
    output wire [WIDTH-1:0] tile_rdata
);

  generate
    if (KIND == 1) begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk(clk),
          .ce_in(tile_ce),
          .we_in(tile_we),
          .addr_in(tile_addr),
          .wd_in(tile_wdata),
          .rd_out(tile_rdata)
      );
    end else if (KIND == 2) begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk(clk),
          .ce_in(tile_ce),
          .we_in(tile_we),
          .addr_in(tile_addr),
          .wd_in(tile_wdata),
          .rd_out(tile_rdata)
      );
    end else if (KIND == 4) begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk(clk),
          .ce_in(tile_ce),
          .we_in(tile_we),
          .addr_in(tile_addr),
          .wd_in(tile_wdata),
          .rd_out(tile_rdata)
      );
    end else if (KIND == 5) begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk(clk),
          .ce_in(tile_ce),
          .we_in(tile_we),
          .addr_in(tile_addr),
          .wd_in(tile_wdata),
          .rd_out(tile_rdata)
      );
    end else begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk(clk),
          .ce_in(tile_ce),
          .we_in(tile_we),
          .addr_in(tile_addr),
          .wd_in(tile_wdata),
          .rd_out(tile_rdata)
      );
    end
  endgenerate

endmodule
