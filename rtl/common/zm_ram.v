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
    output wire [        WIDTH-1:0] ram_rdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam BITS = WIDTH * DEPTH;

  // Arrays up to this size stay in flops; the flow refuses larger ones.
  localparam FLOP_MAX = 4096;

  // macro choice by shape
  localparam KIND_FLOPS = 0;
  localparam KIND_64X256 = 1;
  localparam KIND_128X64 = 2;
  localparam KIND_256X32 = 3;
  localparam KIND_256X256 = 4;
  localparam KIND_2048X39 = 5;
  localparam KIND = (BITS <= FLOP_MAX) ? KIND_FLOPS :
      (DEPTH <= 64) ? KIND_64X256 :
      (DEPTH <= 128) ? KIND_128X64 :
      ((WIDTH <= 39) && (DEPTH > 256)) ? KIND_2048X39 :
      (WIDTH >= 256) ? KIND_256X256 : KIND_256X32;
  localparam TILE_DEPTH = (KIND == KIND_64X256) ? 64 :
      (KIND == KIND_128X64) ? 128 :
      (KIND == KIND_2048X39) ? 2048 : 256;
  localparam TILE_WIDTH = (KIND == KIND_64X256) ? 256 :
      (KIND == KIND_128X64) ? 64 :
      (KIND == KIND_256X32) ? 32 :
      (KIND == KIND_2048X39) ? 39 : 256;
  localparam TILE_AW = $clog2(TILE_DEPTH);
  localparam COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_W = COLS * TILE_WIDTH;

  generate
    if (KIND == KIND_FLOPS) begin : g_flops
      // Behavioural array. Like the macros it has no reset.
      reg [WIDTH-1:0] ram_array[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_q;

      always @(posedge clk) begin
        if (ram_en) begin
          if (ram_we) begin
            ram_array[ram_addr] <= ram_wdata;
          end
          ram_rdata_q <= ram_array[ram_addr];
        end
      end

      assign ram_rdata = ram_rdata_q;
    end else begin : g_macro
      wire [PAD_W-1:0] ram_wdata_pad;
      wire [ROWS*PAD_W-1:0] ram_tile_rdata;
      wire [TILE_AW-1:0] ram_tile_addr;
      wire [ROW_W-1:0] ram_row;
      reg [ROW_W-1:0] ram_row_q;
      wire [PAD_W-1:0] ram_rdata_pad;

      assign ram_wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, ram_wdata};

      // split the address into tile row and tile address
      if (ROWS > 1) begin : g_rows
        assign ram_row = ram_addr[ADDR_W-1:TILE_AW];
        assign ram_tile_addr = ram_addr[TILE_AW-1:0];
      end else begin : g_one_row
        assign ram_row = 1'b0;
        assign ram_tile_addr = {{(TILE_AW - ADDR_W) {1'b0}}, ram_addr};
      end

      // remember which tile row answers the read
      always @(posedge clk) begin
        if (ram_en) begin
          ram_row_q <= ram_row;
        end
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire ram_select = ram_en && (ram_row == row[ROW_W-1:0]);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          zm_ram_tile #(
              .KIND (KIND),
              .WIDTH(TILE_WIDTH),
              .AW   (TILE_AW)
          ) u_tile (
              .clk(clk),
              .tile_ce(ram_select),
              .tile_we(ram_we),
              .tile_addr(ram_tile_addr),
              .tile_wdata(ram_wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .tile_rdata(ram_tile_rdata[row*PAD_W+col*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end

      assign ram_rdata_pad = ram_tile_rdata[ram_row_q*PAD_W+:PAD_W];
      assign ram_rdata = ram_rdata_pad[WIDTH-1:0];
    end
  endgenerate

endmodule
