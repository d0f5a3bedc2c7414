// Dead input check

module zm_mon_dead (
    input wire clk,
    input wire rst_n,

    input wire adc_valid,
    input wire [31:0] dd_xi,
    input wire [31:0] dd_xq,
    input wire [31:0] dd_yi,
    input wire [31:0] dd_yq,
    input wire [15:0] dd_pwr_min,

    output wire dd_dead,
    output wire dd_dead_next
);

  localparam ADC_W = 8;

  // The adder and rail count below are written out for four lanes.
  localparam LANES = 4;
  localparam PARTS = 2 * LANES;
  localparam [3:0] HALF = LANES;
  localparam RAIL_W = 4;
  localparam SQ_W = 2 * ADC_W;
  localparam PART_W = SQ_W + 2;
  localparam SUM_W = SQ_W + 3;
  localparam RUN_W = 3;
  localparam [RUN_W-1:0] RUN_LAST = 3'd4;
  localparam [ADC_W-1:0] RAIL_LOW = {1'b1, {(ADC_W - 1) {1'b0}}};
  localparam [ADC_W-1:0] RAIL_HIGH = {1'b0, {(ADC_W - 1) {1'b1}}};

  // checked components, I lanes then Q lanes, per polarization
  reg dd_valid_s1;
  reg [PARTS*ADC_W-1:0] dd_x_s1;
  reg [PARTS*ADC_W-1:0] dd_y_s1;

  reg dd_valid_s2;
  reg [PARTS*SQ_W-1:0] dd_sq_x_s2;
  reg [PARTS*SQ_W-1:0] dd_sq_y_s2;
  reg [PARTS-1:0] dd_rail_x_s2;
  reg [PARTS-1:0] dd_rail_y_s2;

  reg dd_valid_s3;
  reg [2*PART_W-1:0] dd_part_x_s3;
  reg [2*PART_W-1:0] dd_part_y_s3;
  reg dd_sat_s3;

  reg dd_valid_s4;
  reg dd_beat_s4;

  reg [RUN_W-1:0] dd_run_q;
  reg dd_dead_q;

  wire [PARTS*SQ_W-1:0] dd_prod_x;
  wire [PARTS*SQ_W-1:0] dd_prod_y;
  wire [2*PART_W-1:0] dd_part_x;
  wire [2*PART_W-1:0] dd_part_y;
  wire [RAIL_W-1:0] dd_rails_x;
  wire [RAIL_W-1:0] dd_rails_y;
  wire [SUM_W-1:0] dd_sum_x;
  wire [SUM_W-1:0] dd_sum_y;
  wire [RUN_W-1:0] dd_run_next;

  // take the first sample lanes of the beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dd_valid_s1 <= 1'b0;
    end else begin
      dd_valid_s1 <= adc_valid;
    end
  end

  always @(posedge clk) begin
    dd_x_s1 <= {dd_xq, dd_xi};
    dd_y_s1 <= {dd_yq, dd_yi};
  end

  // square each component and flag the rails
  genvar k;
  generate
    for (k = 0; k < PARTS; k = k + 1) begin : g_part
      wire signed [ADC_W-1:0] dd_comp_x = dd_x_s1[k*ADC_W+:ADC_W];
      wire signed [ADC_W-1:0] dd_comp_y = dd_y_s1[k*ADC_W+:ADC_W];

      assign dd_prod_x[k*SQ_W+:SQ_W] = dd_comp_x * dd_comp_x;
      assign dd_prod_y[k*SQ_W+:SQ_W] = dd_comp_y * dd_comp_y;

      always @(posedge clk) begin
        dd_sq_x_s2[k*SQ_W+:SQ_W] <= dd_prod_x[k*SQ_W+:SQ_W];
        dd_sq_y_s2[k*SQ_W+:SQ_W] <= dd_prod_y[k*SQ_W+:SQ_W];
        dd_rail_x_s2[k] <= (dd_comp_x == RAIL_LOW) || (dd_comp_x == RAIL_HIGH);
        dd_rail_y_s2[k] <= (dd_comp_y == RAIL_LOW) || (dd_comp_y == RAIL_HIGH);
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dd_valid_s2 <= 1'b0;
    end else begin
      dd_valid_s2 <= dd_valid_s1;
    end
  end

  // add the squares in two halves and count the rails
  genvar h;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_half
      assign dd_part_x[h*PART_W+:PART_W] =
          ({2'b00, dd_sq_x_s2[(4*h+0)*SQ_W+:SQ_W]} + {2'b00, dd_sq_x_s2[(4*h+1)*SQ_W+:SQ_W]}) +
          ({2'b00, dd_sq_x_s2[(4*h+2)*SQ_W+:SQ_W]} + {2'b00, dd_sq_x_s2[(4*h+3)*SQ_W+:SQ_W]});
      assign dd_part_y[h*PART_W+:PART_W] =
          ({2'b00, dd_sq_y_s2[(4*h+0)*SQ_W+:SQ_W]} + {2'b00, dd_sq_y_s2[(4*h+1)*SQ_W+:SQ_W]}) +
          ({2'b00, dd_sq_y_s2[(4*h+2)*SQ_W+:SQ_W]} + {2'b00, dd_sq_y_s2[(4*h+3)*SQ_W+:SQ_W]});
    end
  endgenerate

  assign dd_rails_x = ({3'b000, dd_rail_x_s2[0]} + {3'b000, dd_rail_x_s2[1]}) +
      ({3'b000, dd_rail_x_s2[2]} + {3'b000, dd_rail_x_s2[3]}) +
      (({3'b000, dd_rail_x_s2[4]} + {3'b000, dd_rail_x_s2[5]}) +
       ({3'b000, dd_rail_x_s2[6]} + {3'b000, dd_rail_x_s2[7]}));
  assign dd_rails_y = ({3'b000, dd_rail_y_s2[0]} + {3'b000, dd_rail_y_s2[1]}) +
      ({3'b000, dd_rail_y_s2[2]} + {3'b000, dd_rail_y_s2[3]}) +
      (({3'b000, dd_rail_y_s2[4]} + {3'b000, dd_rail_y_s2[5]}) +
       ({3'b000, dd_rail_y_s2[6]} + {3'b000, dd_rail_y_s2[7]}));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dd_valid_s3 <= 1'b0;
    end else begin
      dd_valid_s3 <= dd_valid_s2;
    end
  end

  always @(posedge clk) begin
    dd_part_x_s3 <= dd_part_x;
    dd_part_y_s3 <= dd_part_y;
    dd_sat_s3 <= (dd_rails_x >= HALF) || (dd_rails_y >= HALF);
  end

  // classify the beat
  assign dd_sum_x = {1'b0, dd_part_x_s3[PART_W-1:0]} + {1'b0, dd_part_x_s3[PART_W+:PART_W]};
  assign dd_sum_y = {1'b0, dd_part_y_s3[PART_W-1:0]} + {1'b0, dd_part_y_s3[PART_W+:PART_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dd_valid_s4 <= 1'b0;
      dd_beat_s4  <= 1'b0;
    end else begin
      dd_valid_s4 <= dd_valid_s3;
      dd_beat_s4 <= dd_valid_s3 && (dd_sat_s3 || (dd_sum_x < {3'b000, dd_pwr_min}) ||
                                    (dd_sum_y < {3'b000, dd_pwr_min}));
    end
  end

  // count consecutive dead beats
  assign dd_run_next = !dd_beat_s4 ? {RUN_W{1'b0}} :
      (dd_run_q == RUN_LAST) ? dd_run_q : dd_run_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dd_run_q  <= {RUN_W{1'b0}};
      dd_dead_q <= 1'b0;
    end else if (dd_valid_s4) begin
      dd_run_q  <= dd_run_next;
      dd_dead_q <= (dd_run_next == RUN_LAST);
    end
  end

  assign dd_dead = dd_dead_q;
  assign dd_dead_next = dd_valid_s4 ? (dd_run_next == RUN_LAST) : dd_dead_q;

endmodule
