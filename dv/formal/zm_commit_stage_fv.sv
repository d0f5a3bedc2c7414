// Commit stage proof

module zm_commit_stage_fv #(
    parameter WIDTH = 3,
    parameter LAT = 3,
    parameter [WIDTH-1:0] RESET_VALUE = 3'd5
) (
    input wire             clk,
    input wire             rst_n,
    input wire             cs_valid,
    input wire             cs_tok,
    input wire [WIDTH-1:0] cs_pend
);

  localparam STAGES = LAT + 1;

  wire [WIDTH*STAGES-1:0] cs_value;

  zm_commit_stage #(
      .WIDTH      (WIDTH),
      .LAT        (LAT),
      .RESET_VALUE(RESET_VALUE)
  ) u_commit_stage (
      .clk     (clk),
      .rst_n   (rst_n),
      .cs_valid(cs_valid),
      .cs_tok  (cs_tok),
      .cs_pend (cs_pend),
      .cs_value(cs_value)
  );

`ifdef FORMAL
  reg                            fv_init_q = 1'b1;
  reg     [          STAGES-1:0] fv_tok_q;
  reg     [    WIDTH*STAGES-1:0] fv_pend_q;
  reg     [    WIDTH*STAGES-1:0] fv_prev_q;
  wire    [            STAGES:0] fv_tok;
  wire    [WIDTH*(STAGES+1)-1:0] fv_pend;
  integer                        stage;

  // start in reset
  always @(posedge clk) begin
    fv_init_q <= 1'b0;
  end

  always @(*) begin
    if (fv_init_q) begin
      assume (!rst_n);
    end
  end

  // remember token beats, their pending values and the last outputs
  assign fv_tok  = {fv_tok_q, cs_valid && cs_tok};
  assign fv_pend = {fv_pend_q, cs_pend};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_tok_q  <= {STAGES{1'b0}};
      fv_pend_q <= {WIDTH * STAGES{1'b0}};
      fv_prev_q <= {STAGES{RESET_VALUE}};
    end else begin
      fv_tok_q  <= fv_tok[STAGES-1:0];
      fv_pend_q <= fv_pend[WIDTH*STAGES-1:0];
      fv_prev_q <= cs_value;
    end
  end

  // Every stage holds its value except s clocks after a token beat, when it
  // takes exactly the pending word of that beat. Together with the reset
  // value this leaves no other word that a stage can show.
  always @(*) begin
    if (rst_n) begin
      for (stage = 0; stage < STAGES; stage = stage + 1) begin
        if (fv_tok[stage]) begin
          assert (cs_value[stage*WIDTH+:WIDTH] == fv_pend[stage*WIDTH+:WIDTH]);
        end else begin
          assert (cs_value[stage*WIDTH+:WIDTH] == fv_prev_q[stage*WIDTH+:WIDTH]);
        end
      end
    end
  end
`endif

endmodule
