// ADC lane player of the zm_top bench

module zm_adc_player #(
    parameter int P = 8,
    // Entries per load. The bench plans no further ahead than the
    // synthesizer model's answer delay of 512/P clocks.
    parameter int CHUNK = 512 / P + 2,
    parameter int DEPTH_W = $clog2(2 * CHUNK)
) (
    input logic clk,
    input logic rst_n,

    // harness ports, passed through while the player is off
    input logic port_valid,
    input logic [2*P*8-1:0] port_xi,
    input logic [2*P*8-1:0] port_xq,
    input logic [2*P*8-1:0] port_yi,
    input logic [2*P*8-1:0] port_yq,

    output logic adc_valid,
    output logic [2*P*8-1:0] adc_xi,
    output logic [2*P*8-1:0] adc_xq,
    output logic [2*P*8-1:0] adc_yi,
    output logic [2*P*8-1:0] adc_yq
);
  localparam int LANE_W = 2 * P * 8;
  localparam int ENTRY_W = 4 * LANE_W + 1;
  localparam int DEPTH = 1 << DEPTH_W;

  // written by the bench
  logic on  /* verilator public_flat_rw */;
  logic [CHUNK*ENTRY_W-1:0] load_data  /* verilator public_flat_rw */;
  int load_first  /* verilator public_flat_rw */;
  int load_count  /* verilator public_flat_rw */;
  int load_seq  /* verilator public_flat_rw */;

  // read by the bench
  int clocks  /* verilator public_flat_rd */;
  int played  /* verilator public_flat_rd */;
  int beats  /* verilator public_flat_rd */;
  int starved  /* verilator public_flat_rd */;
  int load_taken  /* verilator public_flat_rd */;
  logic valid  /* verilator public_flat_rd */;
  logic [LANE_W-1:0] xi  /* verilator public_flat_rd */;
  logic [LANE_W-1:0] xq  /* verilator public_flat_rd */;
  logic [LANE_W-1:0] yi  /* verilator public_flat_rd */;
  logic [LANE_W-1:0] yq  /* verilator public_flat_rd */;

  logic [ENTRY_W-1:0] ring[DEPTH];
  logic [ENTRY_W-1:0] entry;
  int limit;

  initial begin
    on = 1'b0;
    load_first = 0;
    load_count = 0;
    load_seq = 0;
    load_taken = 0;
    limit = 0;
    clocks = 0;
    played = 0;
    beats = 0;
    starved = 0;
    valid = 1'b0;
    xi = '0;
    xq = '0;
    yi = '0;
    yq = '0;
  end

  assign adc_valid = on ? valid : port_valid;
  assign adc_xi = on ? xi : port_xi;
  assign adc_xq = on ? xq : port_xq;
  assign adc_yi = on ? yi : port_yi;
  assign adc_yq = on ? yq : port_yq;

  always @(posedge clk) begin
    // copy a new load into the ring before this clock reads it
    if (load_seq != load_taken) begin
      for (int k = 0; k < CHUNK; k++) begin
        if (k < load_count) begin
          ring[DEPTH_W'(load_first+k)] = load_data[k*ENTRY_W+:ENTRY_W];
        end
      end
      limit = load_first + load_count;
      load_taken = load_seq;
    end

    // play one entry a clock, none in reset
    if (on) begin
      clocks <= clocks + 1;
      if (!rst_n) begin
        valid <= 1'b0;
      end else if (played != limit) begin
        entry = ring[DEPTH_W'(played)];
        valid <= entry[ENTRY_W-1];
        if (entry[ENTRY_W-1]) begin
          {xi, xq, yi, yq} <= entry[ENTRY_W-2:0];
          beats <= beats + 1;
        end
        played <= played + 1;
      end else begin
        valid   <= 1'b0;
        starved <= starved + 1;
      end
    end
  end

endmodule
