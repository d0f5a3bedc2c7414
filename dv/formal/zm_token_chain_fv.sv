// Token order proof

module zm_token_chain_fv #(
    parameter P = 8,
    parameter NTAPS = 15,
    parameter NPHASES = 32
) (
    input wire clk,
    input wire rst_n,
    input wire adc_valid,
    input wire cm_tok
);

  // unit latencies in register stages, as the unit proofs show them
  localparam CD_L = $clog2(4 * P);
  localparam IG_LAT = 7;
  localparam CD_LAT = 8 * CD_L + 5;
  localparam TR_LAT = 12;
  localparam MI_LAT = 18;
  localparam SY_LAT = 1;
  localparam FO_LAT = 7;
  localparam DM_LAT = 4;

  // beats held back by mimo (look-ahead) and cpr (window and hold)
  localparam CENTRE = (NTAPS - 1) / 2;
  localparam MI_AHEAD = (4 * P - 4 + CENTRE) / (2 * P);
  localparam CP_LP = ($clog2(P) + 1) / 2;
  localparam CP_LA = ($clog2(NPHASES) + 1) / 2;
  localparam CP_HOLD = (16 + P - 1) / P + 128 / P;
  // The cpr specification counts one clock less, from the clock a beat is
  // driven to the clock before it is seen.
  localparam CP_LAT = 17 + CP_LP + CP_LA;

  // commit stage depths, as each unit instantiates zm_commit_stage
  localparam TR_NT = (P / 2 < 16) ? P / 2 : 16;
  localparam CD_SEL_LAT = 4 * CD_L - 1;
  localparam TR_FLAG_LAT = 12 + 3 + ($clog2(2 * TR_NT) + 1) / 2;
  localparam MI_MASK_LAT = 1;
  localparam MI_MASK_TAP = 6;
  localparam FO_GAIN_LAT = 16;

  // Beat record: valid, token and commit epoch. Idle clocks carry the epoch
  // too, so each stage relates only to its neighbours.
  localparam EPOCH_W = 1;
  localparam BEAT_W = 2 + EPOCH_W;
  localparam UNITS = 8;

  wire [BEAT_W-1:0] beat_in;
  wire [BEAT_W-1:0] beat_out[0:UNITS-1];
  wire [BEAT_W-1:0] beat_unit_in[0:UNITS-1];
  reg [EPOCH_W-1:0] epoch_q;
  wire inject;
  wire [EPOCH_W-1:0] epoch_next;

  // number the commits and mark each beat with the commit it belongs to
  assign inject = adc_valid && cm_tok;
  assign epoch_next = epoch_q + 1'b1;
  assign beat_in = {inject ? epoch_next : epoch_q, cm_tok, adc_valid};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= {EPOCH_W{1'b0}};
    end else if (inject) begin
      epoch_q <= epoch_next;
    end
  end

  // units in chain order: ingress, cdeq, tr, mimo, sync, foe, cpr, demap
  assign beat_unit_in[0] = beat_in;
  genvar unit;
  generate
    for (unit = 1; unit < UNITS; unit = unit + 1) begin : g_link
      assign beat_unit_in[unit] = beat_out[unit-1];
    end
  endgenerate

  wire [BEAT_W*(IG_LAT+1)-1:0] ig_taps;
  wire [BEAT_W*(CD_LAT+1)-1:0] cd_taps;
  wire [BEAT_W*(TR_LAT+1)-1:0] tr_taps;
  wire [BEAT_W*(MI_LAT+1)-1:0] mi_taps;
  wire [BEAT_W*(SY_LAT+1)-1:0] sy_taps;
  wire [BEAT_W*(FO_LAT+1)-1:0] fo_taps;
  wire [BEAT_W*(CP_LAT+1)-1:0] cp_taps;
  wire [BEAT_W*(DM_LAT+1)-1:0] dm_taps;
  wire [BEAT_W-1:0] mi_aligned;
  wire [BEAT_W-1:0] cp_held;

  zm_token_pipe_fv #(
      .WIDTH(BEAT_W),
      .DEPTH(IG_LAT)
  ) u_ingress (
      .clk    (clk),
      .rst_n  (rst_n),
      .tp_in  (beat_unit_in[0]),
      .tp_taps(ig_taps)
  );
  assign beat_out[0] = ig_taps[BEAT_W*IG_LAT+:BEAT_W];

  zm_token_pipe_fv #(
      .WIDTH(BEAT_W),
      .DEPTH(CD_LAT)
  ) u_cdeq (
      .clk    (clk),
      .rst_n  (rst_n),
      .tp_in  (beat_unit_in[1]),
      .tp_taps(cd_taps)
  );
  assign beat_out[1] = cd_taps[BEAT_W*CD_LAT+:BEAT_W];

  zm_token_pipe_fv #(
      .WIDTH(BEAT_W),
      .DEPTH(TR_LAT)
  ) u_tr (
      .clk    (clk),
      .rst_n  (rst_n),
      .tp_in  (beat_unit_in[2]),
      .tp_taps(tr_taps)
  );
  assign beat_out[2] = tr_taps[BEAT_W*TR_LAT+:BEAT_W];

  // mimo: the output beat formed at input beat N holds lane 0 of beat
  // N - D, and the first D beats after reset give no output. One more slot
  // keeps the beat that left last, for the idle clocks.
  reg [BEAT_W*(MI_AHEAD+1)-1:0] mi_hold_q;
  wire [BEAT_W-1:0] mi_next;
  wire [BEAT_W-1:0] mi_last;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mi_hold_q <= {BEAT_W * (MI_AHEAD + 1) {1'b0}};
    end else if (beat_unit_in[3][0]) begin
      mi_hold_q <= {mi_hold_q[BEAT_W*MI_AHEAD-1:0], beat_unit_in[3]};
    end
  end
  assign mi_next = mi_hold_q[BEAT_W*(MI_AHEAD-1)+:BEAT_W];
  assign mi_last = mi_hold_q[BEAT_W*MI_AHEAD+:BEAT_W];
  assign mi_aligned = beat_unit_in[3][0] ? mi_next : {mi_last[BEAT_W-1:2], 2'b00};

  zm_token_pipe_fv #(
      .WIDTH(BEAT_W),
      .DEPTH(MI_LAT)
  ) u_mimo (
      .clk    (clk),
      .rst_n  (rst_n),
      .tp_in  (mi_aligned),
      .tp_taps(mi_taps)
  );
  assign beat_out[3] = mi_taps[BEAT_W*MI_LAT+:BEAT_W];

  zm_token_pipe_fv #(
      .WIDTH(BEAT_W),
      .DEPTH(SY_LAT)
  ) u_sync (
      .clk    (clk),
      .rst_n  (rst_n),
      .tp_in  (beat_unit_in[4]),
      .tp_taps(sy_taps)
  );
  assign beat_out[4] = sy_taps[BEAT_W*SY_LAT+:BEAT_W];

  zm_token_pipe_fv #(
      .WIDTH(BEAT_W),
      .DEPTH(FO_LAT)
  ) u_foe (
      .clk    (clk),
      .rst_n  (rst_n),
      .tp_in  (beat_unit_in[5]),
      .tp_taps(fo_taps)
  );
  assign beat_out[5] = fo_taps[BEAT_W*FO_LAT+:BEAT_W];

  // cpr: a beat leaves once CP_HOLD later beats have arrived
  reg [BEAT_W*(CP_HOLD+1)-1:0] cp_hold_q;
  wire [BEAT_W-1:0] cp_next;
  wire [BEAT_W-1:0] cp_last;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_hold_q <= {BEAT_W * (CP_HOLD + 1) {1'b0}};
    end else if (beat_unit_in[6][0]) begin
      cp_hold_q <= {cp_hold_q[BEAT_W*CP_HOLD-1:0], beat_unit_in[6]};
    end
  end
  assign cp_next = cp_hold_q[BEAT_W*(CP_HOLD-1)+:BEAT_W];
  assign cp_last = cp_hold_q[BEAT_W*CP_HOLD+:BEAT_W];
  assign cp_held = beat_unit_in[6][0] ? cp_next : {cp_last[BEAT_W-1:2], 2'b00};

  zm_token_pipe_fv #(
      .WIDTH(BEAT_W),
      .DEPTH(CP_LAT)
  ) u_cpr (
      .clk    (clk),
      .rst_n  (rst_n),
      .tp_in  (cp_held),
      .tp_taps(cp_taps)
  );
  assign beat_out[6] = cp_taps[BEAT_W*CP_LAT+:BEAT_W];

  zm_token_pipe_fv #(
      .WIDTH(BEAT_W),
      .DEPTH(DM_LAT)
  ) u_demap (
      .clk    (clk),
      .rst_n  (rst_n),
      .tp_in  (beat_unit_in[7]),
      .tp_taps(dm_taps)
  );
  assign beat_out[7] = dm_taps[BEAT_W*DM_LAT+:BEAT_W];

  // commit stages where the units take them: cdeq, tr, mimo, adapt, foe,
  // cpr, demap and mon
  localparam TAPS = 8;
  wire [BEAT_W-1:0] tap_beat[0:TAPS-1];
  assign tap_beat[0] = beat_unit_in[1];
  assign tap_beat[1] = beat_unit_in[2];
  assign tap_beat[2] = mi_taps[BEAT_W*MI_MASK_TAP+:BEAT_W];
  assign tap_beat[3] = beat_out[3];
  assign tap_beat[4] = beat_unit_in[5];
  assign tap_beat[5] = beat_unit_in[6];
  assign tap_beat[6] = beat_unit_in[7];
  assign tap_beat[7] = beat_out[6];

  genvar tap;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
      localparam LAT = (tap == 0) ? CD_SEL_LAT : (tap == 1) ? TR_FLAG_LAT :
          (tap == 2) ? MI_MASK_LAT : (tap == 4) ? FO_GAIN_LAT : 0;
      wire [EPOCH_W*(LAT+1)-1:0] cs_value;
      wire [ BEAT_W*(LAT+1)-1:0] stage_beat;

      zm_commit_stage #(
          .WIDTH      (EPOCH_W),
          .LAT        (LAT),
          .RESET_VALUE({EPOCH_W{1'b0}})
      ) u_commit_stage (
          .clk     (clk),
          .rst_n   (rst_n),
          .cs_valid(tap_beat[tap][0]),
          .cs_tok  (tap_beat[tap][1]),
          .cs_pend (tap_beat[tap][BEAT_W-1:2]),
          .cs_value(cs_value)
      );

      zm_token_pipe_fv #(
          .WIDTH(BEAT_W),
          .DEPTH(LAT)
      ) u_stage_beat (
          .clk    (clk),
          .rst_n  (rst_n),
          .tp_in  (tap_beat[tap]),
          .tp_taps(stage_beat)
      );

`ifdef FORMAL
      // every beat at every stage sees the value of its own commit, and
      // so does every idle clock between beats
      integer stage;
      always @(*) begin
        if (rst_n) begin
          for (stage = 0; stage <= LAT; stage = stage + 1) begin
            assert (cs_value[stage*EPOCH_W+:EPOCH_W] == stage_beat[stage*BEAT_W+2+:EPOCH_W]);
          end
        end
      end
`endif
    end
  endgenerate

`ifdef FORMAL
  reg fv_init_q = 1'b1;
  reg [EPOCH_W-1:0] fv_last_q[0:UNITS-1];
  integer index;

  // start in reset; the token comes only with a beat
  always @(posedge clk) begin
    fv_init_q <= 1'b0;
  end

  always @(*) begin
    if (fv_init_q) begin
      assume (!rst_n);
    end
    if (cm_tok) begin
      assume (adc_valid);
    end
  end

  // neighbour relations in the look-ahead and hold slots
  always @(*) begin
    if (rst_n) begin
      assert ((beat_unit_in[3][BEAT_W-1:2] != mi_hold_q[BEAT_W-1:2]) == beat_unit_in[3][1]);
      for (index = 0; index < MI_AHEAD; index = index + 1) begin
        assert ((mi_hold_q[index*BEAT_W+2+:EPOCH_W] != mi_hold_q[(index+1)*BEAT_W+2+:EPOCH_W]) ==
                mi_hold_q[index*BEAT_W+1]);
        if (mi_hold_q[index*BEAT_W+1]) begin
          assert (mi_hold_q[index*BEAT_W]);
        end
      end
      assert (mi_taps[BEAT_W+2+:EPOCH_W] == mi_last[BEAT_W-1:2]);
      assert ((beat_unit_in[6][BEAT_W-1:2] != cp_hold_q[BEAT_W-1:2]) == beat_unit_in[6][1]);
      for (index = 0; index < CP_HOLD; index = index + 1) begin
        assert ((cp_hold_q[index*BEAT_W+2+:EPOCH_W] != cp_hold_q[(index+1)*BEAT_W+2+:EPOCH_W]) ==
                cp_hold_q[index*BEAT_W+1]);
        if (cp_hold_q[index*BEAT_W+1]) begin
          assert (cp_hold_q[index*BEAT_W]);
        end
      end
      assert (cp_taps[BEAT_W+2+:EPOCH_W] == cp_last[BEAT_W-1:2]);
    end
  end

  // remember the epoch of each unit output in the last clock
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < UNITS; index = index + 1) begin
        fv_last_q[index] <= {EPOCH_W{1'b0}};
      end
    end else begin
      for (index = 0; index < UNITS; index = index + 1) begin
        fv_last_q[index] <= beat_out[index][BEAT_W-1:2];
      end
    end
  end

  // The token leaves every unit on the first beat of its commit, which is
  // the beat it entered the chain with, and only on a valid beat.
  always @(*) begin
    if (rst_n) begin
      for (index = 0; index < UNITS; index = index + 1) begin
        assert (beat_out[index][1] == (beat_out[index][BEAT_W-1:2] != fv_last_q[index]));
        if (beat_out[index][1]) begin
          assert (beat_out[index][0]);
        end
      end
    end
  end
`endif

endmodule
