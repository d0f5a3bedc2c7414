// Reset synchronizer

module zm_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n
);

  reg [1:0] rs_chain_q;

  // assert at once, release after two clocks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_chain_q <= 2'b00;
    end else begin
      rs_chain_q <= {rs_chain_q[0], 1'b1};
    end
  end

  assign rst_sync_n = rs_chain_q[1];

endmodule
