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

  // Synthesis defines ZM_RAM_MACRO to map arrays over 4,096 bits to macros.
`ifdef ZM_RAM_MACRO
  localparam MAX_FLOP_BITS = 4096;
  localparam USE_MACRO = (WIDTH * DEPTH > MAX_FLOP_BITS);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (!USE_MACRO) begin : g_array
      // Behavioural array. It has no reset, like the macros that replace it
      // in synthesis.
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
    end
`ifdef ZM_RAM_MACRO
    else begin : g_macro
      // Tile fakeram7_2048x39 macros: rows of 2,048 words, columns of 39 bits.
      localparam ADDR_W = $clog2(DEPTH);
      localparam MACRO_DEPTH = 2048;
      localparam MACRO_AW = 11;
      localparam MACRO_W = 39;
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam PAD_W = COLS * MACRO_W;

      wire [MACRO_AW-1:0] ram_macro_addr;
      wire [ROW_W-1:0] ram_row;
      reg [ROW_W-1:0] ram_row_q;
      wire [PAD_W-1:0] ram_macro_wdata;
      wire [PAD_W-1:0] ram_row_rdata[0:ROWS-1];
      genvar row;
      genvar col;

      // split the address into macro row and word
      if (ADDR_W > MACRO_AW) begin : g_rows
        assign ram_macro_addr = ram_addr[MACRO_AW-1:0];
        assign ram_row = ram_addr[ADDR_W-1:MACRO_AW];
      end else begin : g_one_row
        assign ram_macro_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, ram_addr};
        assign ram_row = {ROW_W{1'b0}};
      end
      assign ram_macro_wdata = {{(PAD_W - WIDTH) {1'b0}}, ram_wdata};

      // remember the row of the last read
      always @(posedge clk) begin
        if (ram_en) begin
          ram_row_q <= ram_row;
        end
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (ram_en && (ram_row == row)),
              .we_in  (ram_we),
              .addr_in(ram_macro_addr),
              .wd_in  (ram_macro_wdata[col*MACRO_W+:MACRO_W]),
              .rd_out (ram_row_rdata[row][col*MACRO_W+:MACRO_W])
          );
        end
      end

      assign ram_rdata = ram_row_rdata[ram_row_q][WIDTH-1:0];
    end
`endif
  endgenerate

endmodule
