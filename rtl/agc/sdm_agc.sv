// DC removal, blind I/Q imbalance correction and digital AGC of the sample pipeline.
module sdm_agc
  import sdm_pkg::*;
  import sdm_agc_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  sample_job_t             i_job,
    input  mod_e                    i_mod,
    input  logic         [    18:0] i_agc_loop,
    input  agc_track_t              i_agc_track,
    input  agc_level_t              i_level_step,
    input  logic                    i_inject_arm,
    input  logic         [CH_W-1:0] i_inject_ch,
    output logic                    o_inject_done,
    output logic                    o_valid,
    output sample_flow_t            o_flow
);

  localparam int DATA_STAGE = 3;
  localparam int OUT_STAGE = AGC_LATENCY;
  localparam int WRITE_STAGE = 20;

  localparam int STEP_W = 29;  // p and c steps
  localparam int GAIN_STEP_W = 31;
  localparam int SQUARE_W = 32;
  localparam int CUT_W = 8;  // low half of the narrower operand of a split multiply
  localparam int RATIO_PROD_W = AGC_TARGET_NORM_W + AGC_RATIO_W;

  // VALID PIPELINE
  logic [WRITE_STAGE:1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[WRITE_STAGE-1:1], i_valid};
    end
  end

  // INPUT REGISTERS
  sample_job_t job1_r;
  mod_e mod1_r;

  always_ff @(posedge i_clk) begin
    job1_r <= i_job;
    mod1_r <= i_mod;
  end

  // JOB FIELDS CARRIED TO THE WRITE
  agc_carry_t carry_r[2:WRITE_STAGE];
  logic rpar_err;
  logic sparity3;
  agc_shift_t shift3;
  logic track3_on;
  logic [AGC_QUARTER_W:0] quarter_sum3;
  logic [AGC_SHIFT_W-1:0] age_bits3;
  agc_loop_t loop3;
  agc_ctx_t state3;

  assign sparity3 = rpar_err && !carry_r[DATA_STAGE].job.reinit;

  always_ff @(posedge i_clk) begin
    carry_r[2] <= '{
        job: job1_r,
        target: agc_target(mod1_r),
        gain_reset: agc_gain_reset(mod1_r),
        norm_shift: agc_norm_shift(mod1_r),
        loop_shift: agc_loop_t'(i_agc_loop),
        track_shift: i_agc_track,
        shift: '0,
        update: !job1_r.repeat_job && !job1_r.word.los,
        sparity: 1'b0,
        level: i_level_step,
        target_norm: agc_target_norm(mod1_r),
        h_up: '0,
        h_down: '0,
        track_on: 1'b0,
        step_flag: 1'b0,
        block_end: 1'b0,
        arm_near: 1'b0,
        arm_late: 1'b0,
        run_inc: '0
    };
    for (int stage = 3; stage <= WRITE_STAGE; stage++) begin
      carry_r[stage] <= carry_r[stage-1];
    end
    carry_r[3].h_up <= AGC_THRESH_W'(
        (RATIO_PROD_W'(carry_r[2].target_norm) * RATIO_PROD_W'(carry_r[2].level.up))
        >> AGC_UP_FRAC);
    carry_r[3].h_down <= AGC_THRESH_W'(
        (RATIO_PROD_W'(carry_r[2].target_norm) * RATIO_PROD_W'(carry_r[2].level.down))
        >> AGC_DOWN_FRAC);
    carry_r[DATA_STAGE+1].sparity <= sparity3;
    carry_r[DATA_STAGE+1].shift <= shift3;
    carry_r[DATA_STAGE+1].track_on <= track3_on;
    carry_r[DATA_STAGE+1].step_flag <= state3.step.pending;
    carry_r[DATA_STAGE+1].block_end <= quarter_sum3[AGC_QUARTER_W]
        && !carry_r[DATA_STAGE].job.word.los;
    carry_r[DATA_STAGE+1].arm_near <= age_bits3 > AGC_SHIFT_W'(loop3.agc);
    carry_r[DATA_STAGE+1].arm_late <= age_bits3
        > AGC_SHIFT_W'(loop3.agc) + AGC_SHIFT_W'(AGC_ARM_GEAR);
    carry_r[DATA_STAGE+1].run_inc <= (state3.step.run == '1) ? state3.step.run
        : state3.step.run + 1'b1;
  end

  // CONTEXT RAM
  agc_ctx_t rdata;
  agc_ctx_t state_r[DATA_STAGE+1:WRITE_STAGE];
  logic inject;

  assign inject = valid_r[WRITE_STAGE] && i_inject_arm
      && (i_inject_ch == carry_r[WRITE_STAGE].job.ch);

  sdm_ram_1r1w #(
      .DEPTH(NUM_CH),
      .WIDTH(AGC_CTX_W)
  ) u_ctx_ram (
      .i_clk      (i_clk),
      .i_we       (valid_r[WRITE_STAGE]),
      .i_waddr    (carry_r[WRITE_STAGE].job.ch),
      .i_wdata    (state_r[WRITE_STAGE]),
      .i_wpar_flip(inject),
      .i_re       (valid_r[1]),
      .i_raddr    (job1_r.ch),
      .o_rdata    (rdata),
      .o_rpar_err (rpar_err)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_inject_done <= 1'b0;
    end else begin
      o_inject_done <= inject;
    end
  end

  // CYCLE 3, RESET SELECTION AND DC REMOVAL
  logic signed [AGC_D_W-1:0] x_i3;
  logic signed [AGC_D_W-1:0] x_q3;
  logic signed [AGC_D_W-1:0] d_i_r[4:9];
  logic signed [AGC_D_W-1:0] d_q_r[4:6];

  always_comb begin
    state3 = rdata;
    if (carry_r[DATA_STAGE].job.reinit || rpar_err) begin
      state3 = AGC_CTX_RESET;
      state3.gain = carry_r[DATA_STAGE].gain_reset;
    end
    x_i3 = AGC_D_W'(carry_r[DATA_STAGE].job.word.sample.i) <<< 4;
    x_q3 = AGC_D_W'(carry_r[DATA_STAGE].job.word.sample.q) <<< 4;
  end

  // Loop gear from the age as read, or the TRACK shifts
  agc_track_t track3;

  always_comb begin
    loop3 = carry_r[DATA_STAGE].loop_shift;
    track3 = carry_r[DATA_STAGE].track_shift;
    age_bits3 = agc_age_bits(state3.age);
    track3_on = carry_r[DATA_STAGE].job.track && !state3.step.hold;
    quarter_sum3 = (AGC_QUARTER_W + 1)'(state3.step.quarter)
        + (AGC_QUARTER_W + 1)'(carry_r[DATA_STAGE].job.nco.owed);
    shift3 = '{
        agc: agc_track_select(track3_on, track3.agc, agc_geared(loop3.agc, loop3.gear, age_bits3)),
        phase:
        agc_track_select
        (
          track3_on, track3.phase, agc_geared(loop3.phase, loop3.gear, age_bits3)
        ),
        gain:
        agc_track_select
        (
          track3_on, track3.gain, agc_geared(loop3.gain, loop3.gear, age_bits3)
        ),
        dc: agc_track_select(track3_on, track3.dc, agc_geared(loop3.dc, loop3.gear, age_bits3))
    };
  end

  always_ff @(posedge i_clk) begin
    state_r[4] <= state3;
    state_r[4].step.quarter <= carry_r[DATA_STAGE].job.word.los ? '0
        : quarter_sum3[AGC_QUARTER_W-1:0];
    state_r[4].step.pending <= 1'b0;
    state_r[4].step.hold <= state3.step.hold && carry_r[DATA_STAGE].job.track;
    if (carry_r[DATA_STAGE].update) begin
      state_r[4].age <= (state3.age == '1) ? state3.age : state3.age + 1'b1;
    end else if (!carry_r[DATA_STAGE].job.repeat_job) begin
      state_r[4].age <= '0;
    end
    d_i_r[4] <= x_i3 - AGC_D_W'(state3.dc_i >>> AGC_DC_FRAC);
    d_q_r[4] <= x_q3 - AGC_D_W'(state3.dc_q >>> AGC_DC_FRAC);
  end

  // CYCLE 4, PHASE PRODUCT HALVES AND DC STEP
  localparam int PHASE_PROD_W = AGC_D_W + AGC_COEF_W;
  localparam int DC_STEP_W = AGC_D_W + AGC_DC_FRAC;

  logic signed [AGC_COEF_W-1:0] p16_4;
  logic signed [AGC_D_W+CUT_W-1:0] phase_high5_r;
  logic signed [AGC_D_W+CUT_W:0] phase_low5_r;
  logic signed [DC_STEP_W-1:0] dc_step_i5_r;
  logic signed [DC_STEP_W-1:0] dc_step_q5_r;
  logic signed [DC_STEP_W-1:0] dc_scaled_i4;
  logic signed [DC_STEP_W-1:0] dc_scaled_q4;
  logic [1:0] dc_round5_r;  // bit k-1 of the scaled steps, I in bit 0
  logic [DC_STEP_W-1:0] dc_round_mask4;

  always_comb begin
    p16_4 = $signed(state_r[4].iq_phase[AGC_PHASE_W-1-:AGC_COEF_W]);
    dc_scaled_i4 = DC_STEP_W'(d_i_r[4]) <<< AGC_DC_FRAC;
    dc_scaled_q4 = DC_STEP_W'(d_q_r[4]) <<< AGC_DC_FRAC;
    dc_round_mask4 = {{(DC_STEP_W - 1) {1'b0}}, carry_r[4].shift.dc != '0}
        << (carry_r[4].shift.dc - 1'b1);
  end

  always_ff @(posedge i_clk) begin
    phase_high5_r <= d_i_r[4] * $signed(p16_4[AGC_COEF_W-1:CUT_W]);
    phase_low5_r  <= d_i_r[4] * $signed({1'b0, p16_4[CUT_W-1:0]});
    if (carry_r[4].update) begin
      dc_step_i5_r <= dc_scaled_i4 >>> carry_r[4].shift.dc;
      dc_step_q5_r <= dc_scaled_q4 >>> carry_r[4].shift.dc;
      dc_round5_r <= {
        |(unsigned'(dc_scaled_q4) & dc_round_mask4), |(unsigned'(dc_scaled_i4) & dc_round_mask4)
      };
    end else begin
      dc_step_i5_r <= '0;
      dc_step_q5_r <= '0;
      dc_round5_r  <= '0;
    end
  end

  // CYCLE 5, PHASE PRODUCT AND DC UPDATE
  logic signed [PHASE_PROD_W-1:0] phase_prod6_r;
  logic signed [AGC_DC_W-1:0] dc_sum_i5;
  logic signed [AGC_DC_W-1:0] dc_sum_q5;

  always_comb begin
    // The DC step is rounded through the carry-in, which removes the floor bias of about
    // 2^(k-13) input LSBs that truncation leaves on the estimate. The estimate only moves
    // towards 4096 x, so the sum fits 24 bits and the step may be cut to 24 bits.
    dc_sum_i5 = state_r[5].dc_i + AGC_DC_W'(dc_step_i5_r) +
        AGC_DC_W'($signed({1'b0, dc_round5_r[0]}));
    dc_sum_q5 = state_r[5].dc_q + AGC_DC_W'(dc_step_q5_r) +
        AGC_DC_W'($signed({1'b0, dc_round5_r[1]}));
  end

  always_ff @(posedge i_clk) begin
    phase_prod6_r <= (PHASE_PROD_W'(phase_high5_r) <<< CUT_W) + PHASE_PROD_W'(phase_low5_r);
  end

  // CYCLE 6, PHASE CORRECTION
  localparam logic signed [AGC_D_W:0] D_MAX = (AGC_D_W + 1)'((1 << (AGC_D_W - 1)) - 1);
  localparam logic signed [AGC_D_W:0] D_MIN = -(AGC_D_W + 1)'(1 << (AGC_D_W - 1));

  logic signed [  AGC_D_W:0] u_q6;
  logic signed [AGC_D_W-1:0] u_q7_r;

  assign u_q6 = (AGC_D_W + 1)'(d_q_r[6]) - (AGC_D_W + 1)'(phase_prod6_r >>> AGC_PHASE_PROD_SHIFT);

  always_ff @(posedge i_clk) begin
    if (u_q6 > D_MAX) begin
      u_q7_r <= $signed(D_MAX[AGC_D_W-1:0]);
    end else if (u_q6 < D_MIN) begin
      u_q7_r <= $signed(D_MIN[AGC_D_W-1:0]);
    end else begin
      u_q7_r <= $signed(u_q6[AGC_D_W-1:0]);
    end
  end

  // CYCLE 7, GAIN CORRECTION PRODUCT HALVES
  localparam int IQ_GAIN_PROD_W = AGC_D_W + AGC_COEF_W + 1;

  logic [AGC_COEF_W-1:0] c16_7;
  logic signed [AGC_D_W+CUT_W:0] iq_gain_high8_r;
  logic signed [AGC_D_W+CUT_W:0] iq_gain_low8_r;

  assign c16_7 = state_r[7].iq_gain[AGC_IQ_GAIN_W-1-:AGC_COEF_W];

  always_ff @(posedge i_clk) begin
    iq_gain_high8_r <= u_q7_r * $signed({1'b0, c16_7[AGC_COEF_W-1:CUT_W]});
    iq_gain_low8_r  <= u_q7_r * $signed({1'b0, c16_7[CUT_W-1:0]});
  end

  // CYCLE 8, GAIN CORRECTION PRODUCT
  logic signed [IQ_GAIN_PROD_W-1:0] iq_gain_prod9_r;

  always_ff @(posedge i_clk) begin
    iq_gain_prod9_r <= (IQ_GAIN_PROD_W'(iq_gain_high8_r) <<< CUT_W)
        + IQ_GAIN_PROD_W'(iq_gain_low8_r);
  end

  // CYCLE 9, AGC PRODUCTS
  // g24 is split into high and low 12-bit parts so that every multiplier is 18 x 13 bits,
  // because the 18 x 25 product missed 575 MHz. Cycle 10 adds the parts in its one
  // carry-propagate add, and the rounding half of y enters that add as a constant.
  localparam int GAIN_LOW_W = 12;
  localparam int GAIN_HIGH_W = AGC_G_W - GAIN_LOW_W;
  localparam int PART_W = AGC_VQ_W + GAIN_HIGH_W + 1;
  localparam logic signed [PART_W-1:0] ROUND_HALF =
      PART_W'(1) <<< (AGC_GAIN_PROD_SHIFT - GAIN_LOW_W - 1);

  logic signed [AGC_VQ_W-1:0] v_q9;
  logic signed [GAIN_HIGH_W:0] gain_high9;
  logic signed [GAIN_LOW_W:0] gain_low9;
  logic signed [PART_W-1:0] high_i10_r;
  logic signed [PART_W-1:0] low_i10_r;
  logic signed [PART_W-1:0] high_q10_r;
  logic signed [PART_W-1:0] low_q10_r;

  always_comb begin
    v_q9 = AGC_VQ_W'(iq_gain_prod9_r >>> AGC_IQ_GAIN_PROD_SHIFT);
    gain_high9 = $signed({1'b0, state_r[9].gain[AGC_GAIN_W-1-:GAIN_HIGH_W]});
    gain_low9 = $signed({1'b0, state_r[9].gain[AGC_GAIN_W-1-GAIN_HIGH_W-:GAIN_LOW_W]});
  end

  always_ff @(posedge i_clk) begin
    high_i10_r <= d_i_r[9] * gain_high9;
    low_i10_r  <= d_i_r[9] * gain_low9;
    high_q10_r <= v_q9 * gain_high9;
    low_q10_r  <= v_q9 * gain_low9;
  end

  // CYCLE 10, ROUNDING TO THE OUTPUT
  localparam int ROUND_W = AGC_VQ_W + AGC_G_W - AGC_GAIN_PROD_SHIFT + 2;
  localparam int ROUND_SHIFT = AGC_GAIN_PROD_SHIFT - GAIN_LOW_W;
  localparam logic signed [ROUND_W-1:0] Y_MAX = ROUND_W'((1 << (DATA_W - 1)) - 1);
  localparam logic signed [ROUND_W-1:0] Y_MIN = -ROUND_W'(1 << (DATA_W - 1));

  logic signed [ROUND_W-1:0] y_round_i10;
  logic signed [ROUND_W-1:0] y_round_q10;
  logic signed [ DATA_W-1:0] y_i11_r;
  logic signed [ DATA_W-1:0] y_q11_r;

  always_comb begin
    y_round_i10 = ROUND_W'((high_i10_r + (low_i10_r >>> GAIN_LOW_W) + ROUND_HALF) >>> ROUND_SHIFT);
    y_round_q10 = ROUND_W'((high_q10_r + (low_q10_r >>> GAIN_LOW_W) + ROUND_HALF) >>> ROUND_SHIFT);
  end

  always_ff @(posedge i_clk) begin
    if (carry_r[10].job.repeat_job) begin
      y_i11_r <= '0;
    end else if (y_round_i10 > Y_MAX) begin
      y_i11_r <= $signed(Y_MAX[DATA_W-1:0]);
    end else if (y_round_i10 < Y_MIN) begin
      y_i11_r <= $signed(Y_MIN[DATA_W-1:0]);
    end else begin
      y_i11_r <= $signed(y_round_i10[DATA_W-1:0]);
    end

    if (carry_r[10].job.repeat_job) begin
      y_q11_r <= '0;
    end else if (y_round_q10 > Y_MAX) begin
      y_q11_r <= $signed(Y_MAX[DATA_W-1:0]);
    end else if (y_round_q10 < Y_MIN) begin
      y_q11_r <= $signed(Y_MIN[DATA_W-1:0]);
    end else begin
      y_q11_r <= $signed(y_round_q10[DATA_W-1:0]);
    end
  end

  // OUTPUT
  assign o_valid = valid_r[OUT_STAGE];

  always_comb begin
    o_flow.step = carry_r[OUT_STAGE].step_flag;
    o_flow.q = y_q11_r;
    o_flow.i = y_i11_r;
    o_flow.sparity = carry_r[OUT_STAGE].sparity;
    o_flow.los = carry_r[OUT_STAGE].job.word.los;
    o_flow.gap = carry_r[OUT_STAGE].job.word.gap;
    o_flow.nco = carry_r[OUT_STAGE].job.nco;
    o_flow.first_ontime = carry_r[OUT_STAGE].job.first_ontime;
    o_flow.restart = carry_r[OUT_STAGE].job.restart;
    o_flow.track = carry_r[OUT_STAGE].job.track;
    o_flow.repeat_job = carry_r[OUT_STAGE].job.repeat_job;
    o_flow.reinit = carry_r[OUT_STAGE].job.reinit;
    o_flow.seq = carry_r[OUT_STAGE].job.seq;
    o_flow.ch = carry_r[OUT_STAGE].job.ch;
  end

  // CYCLE 11, SQUARE AND CROSS PRODUCT HALVES
  localparam int SQUARE_PART_W = DATA_W + CUT_W + 1;

  logic signed [SQUARE_PART_W-1:0] square_i_high12_r;
  logic signed [SQUARE_PART_W-1:0] square_i_low12_r;
  logic signed [SQUARE_PART_W-1:0] square_q_high12_r;
  logic signed [SQUARE_PART_W-1:0] square_q_low12_r;
  logic signed [SQUARE_PART_W-1:0] cross_high12_r;
  logic signed [SQUARE_PART_W-1:0] cross_low12_r;

  always_ff @(posedge i_clk) begin
    square_i_high12_r <= y_i11_r * $signed(y_i11_r[DATA_W-1:CUT_W]);
    square_i_low12_r  <= y_i11_r * $signed({1'b0, y_i11_r[CUT_W-1:0]});
    square_q_high12_r <= y_q11_r * $signed(y_q11_r[DATA_W-1:CUT_W]);
    square_q_low12_r  <= y_q11_r * $signed({1'b0, y_q11_r[CUT_W-1:0]});
    cross_high12_r    <= y_i11_r * $signed(y_q11_r[DATA_W-1:CUT_W]);
    cross_low12_r     <= y_i11_r * $signed({1'b0, y_q11_r[CUT_W-1:0]});
  end

  // CYCLES 12 TO 14, POWERS
  logic signed [SQUARE_W-1:0] square_i13_r;
  logic signed [SQUARE_W-1:0] square_q_r[13:14];
  logic signed [SQUARE_W-1:0] cross_r[13:15];
  logic signed [SQUARE_W-1:0] power_part14_r;
  logic signed [SQUARE_W-1:0] gain_err_r[14:15];
  logic signed [SQUARE_W-1:0] power_err15_r;
  logic [SQUARE_W-1:0] power14_r;  // s_ii + s_qq

  always_ff @(posedge i_clk) begin
    power14_r <= unsigned'(square_i13_r) + unsigned'(square_q_r[13]);
    square_i13_r <= (SQUARE_W'(square_i_high12_r) <<< CUT_W) + SQUARE_W'(square_i_low12_r);
    square_q_r[13] <= (SQUARE_W'(square_q_high12_r) <<< CUT_W) + SQUARE_W'(square_q_low12_r);
    cross_r[13] <= (SQUARE_W'(cross_high12_r) <<< CUT_W) + SQUARE_W'(cross_low12_r);

    power_part14_r <= $signed({4'b0, carry_r[13].target}) - square_i13_r;
    gain_err_r[14] <= square_i13_r - square_q_r[13];
    square_q_r[14] <= square_q_r[13];
    cross_r[14] <= cross_r[13];

    power_err15_r <= power_part14_r - square_q_r[14];
    gain_err_r[15] <= gain_err_r[14];
    cross_r[15] <= cross_r[14];
  end

  // CYCLE 15, NORMALIZATION
  localparam logic signed [SQUARE_W-1:0] ERR_MAX = (1 << (AGC_ERR_W - 1)) - 1;
  localparam logic signed [SQUARE_W-1:0] ERR_MIN = -(1 << (AGC_ERR_W - 1));

  function automatic logic signed [AGC_ERR_W-1:0] normalize(input logic signed [SQUARE_W-1:0] value,
                                                            input logic [3:0] shift);
    logic signed [ SQUARE_W-1:0] shifted;
    logic signed [AGC_ERR_W-1:0] limited;
    shifted = value >>> shift;
    if (shifted > ERR_MAX) begin
      limited = $signed(ERR_MAX[AGC_ERR_W-1:0]);
    end else if (shifted < ERR_MIN) begin
      limited = $signed(ERR_MIN[AGC_ERR_W-1:0]);
    end else begin
      limited = $signed(shifted[AGC_ERR_W-1:0]);
    end
    return limited;
  endfunction

  logic signed [AGC_ERR_W-1:0] power_err16_r;
  logic signed [AGC_ERR_W-1:0] gain_err16_r;
  logic signed [AGC_ERR_W-1:0] phase_err16_r;

  always_ff @(posedge i_clk) begin
    power_err16_r <= normalize(power_err15_r, carry_r[15].norm_shift);
    gain_err16_r  <= normalize(gain_err_r[15], carry_r[15].norm_shift);
    phase_err16_r <= normalize(cross_r[15], carry_r[15].norm_shift);
  end

  // CYCLE 16, AGC PRODUCT PARTS AND I/Q STEPS
  // e_agc is cut into four 4-bit parts, because the 25 x 8 products of its halves missed
  // 575 MHz in the full design. Cycle 17 adds the four parts in one carry-save tree.
  localparam int AGC_PROD_W = AGC_G_W + 1 + AGC_ERR_W;
  localparam int ERR_PARTS = 4;
  localparam int ERR_PART_W = AGC_ERR_W / ERR_PARTS;
  localparam logic signed [31:0] STEP_MAX = (1 << (STEP_W - 1)) - 1;
  localparam logic signed [31:0] STEP_MIN = -(1 << (STEP_W - 1));

  function automatic logic signed [STEP_W-1:0] step_sat(input logic signed [31:0] value);
    logic signed [STEP_W-1:0] limited;
    if (value > STEP_MAX) begin
      limited = $signed(STEP_MAX[STEP_W-1:0]);
    end else if (value < STEP_MIN) begin
      limited = $signed(STEP_MIN[STEP_W-1:0]);
    end else begin
      limited = $signed(value[STEP_W-1:0]);
    end
    return limited;
  endfunction

  logic signed [AGC_G_W:0] g24_16;
  logic signed [31:0] phase_scaled16;
  logic signed [31:0] iq_gain_scaled16;
  logic signed [AGC_G_W+ERR_PART_W:0] agc_parts17_r[ERR_PARTS];
  logic signed [STEP_W-1:0] phase_step17_r;
  logic signed [STEP_W-1:0] iq_gain_step17_r;

  always_comb begin
    g24_16 = $signed({1'b0, state_r[16].gain[AGC_GAIN_W-1-:AGC_G_W]});
    phase_scaled16 = (32'(phase_err16_r) <<< AGC_PHASE_STEP_SHIFT) >>> carry_r[16].shift.phase;
    iq_gain_scaled16 = (32'(gain_err16_r) <<< AGC_IQ_GAIN_STEP_SHIFT) >>> carry_r[16].shift.gain;
  end

  always_ff @(posedge i_clk) begin
    for (int part = 0; part < ERR_PARTS - 1; part++) begin
      agc_parts17_r[part] <= g24_16 * $signed({1'b0, power_err16_r[part*ERR_PART_W+:ERR_PART_W]});
    end
    agc_parts17_r[ERR_PARTS-1] <= g24_16 * $signed(power_err16_r[AGC_ERR_W-1-:ERR_PART_W]);
    if (carry_r[16].update) begin
      phase_step17_r   <= step_sat(phase_scaled16);
      iq_gain_step17_r <= step_sat(iq_gain_scaled16);
    end else begin
      phase_step17_r   <= '0;
      iq_gain_step17_r <= '0;
    end
  end

  // CYCLE 17, AGC PRODUCT AND I/Q UPDATE
  localparam int IQ_SUM_W = STEP_W + 1;
  localparam logic signed [IQ_SUM_W-1:0] PHASE_MAX = IQ_SUM_W'((1 << (AGC_PHASE_W - 1)) - 1);
  localparam logic signed [IQ_SUM_W-1:0] PHASE_MIN = -IQ_SUM_W'(1 << (AGC_PHASE_W - 1));
  localparam logic signed [IQ_SUM_W-1:0] IQ_GAIN_MAX = IQ_SUM_W'((1 << AGC_IQ_GAIN_W) - 1);

  logic signed [AGC_PROD_W-1:0] agc_prod17;
  logic signed [AGC_PROD_W-1:0] agc_prod18_r;
  logic signed [  IQ_SUM_W-1:0] phase_sum17;
  logic signed [  IQ_SUM_W-1:0] iq_gain_sum17;

  always_comb begin
    phase_sum17   = IQ_SUM_W'(state_r[17].iq_phase) + IQ_SUM_W'(phase_step17_r);
    iq_gain_sum17 = $signed(IQ_SUM_W'(state_r[17].iq_gain)) + IQ_SUM_W'(iq_gain_step17_r);
  end

  always_comb begin
    agc_prod17 = '0;
    for (int part = 0; part < ERR_PARTS; part++) begin
      agc_prod17 += AGC_PROD_W'(agc_parts17_r[part]) <<< (part * ERR_PART_W);
    end
  end

  always_ff @(posedge i_clk) begin
    agc_prod18_r <= agc_prod17;
  end

  // CYCLE 18, AGC STEP
  localparam int AGC_SHIFTED_W = AGC_PROD_W - AGC_GAIN_STEP_SHIFT;
  localparam logic signed [AGC_SHIFTED_W-1:0] GAIN_STEP_MAX =
      AGC_SHIFTED_W'((64'sd1 <<< (GAIN_STEP_W - 1)) - 1);
  localparam logic signed [AGC_SHIFTED_W-1:0] GAIN_STEP_MIN =
      -AGC_SHIFTED_W'(64'sd1 <<< (GAIN_STEP_W - 1));

  logic [4:0] agc_shift18;
  logic signed [AGC_SHIFTED_W-1:0] agc_shifted18;
  logic signed [GAIN_STEP_W-1:0] gain_step19_r;

  always_comb begin
    agc_shift18   = 5'(unsigned'(AGC_GAIN_STEP_SHIFT)) + carry_r[18].shift.agc;
    agc_shifted18 = AGC_SHIFTED_W'(agc_prod18_r >>> agc_shift18);
  end

  always_ff @(posedge i_clk) begin
    if (!carry_r[18].update) begin
      gain_step19_r <= '0;
    end else if (agc_shifted18 > GAIN_STEP_MAX) begin
      gain_step19_r <= $signed(GAIN_STEP_MAX[GAIN_STEP_W-1:0]);
    end else if (agc_shifted18 < GAIN_STEP_MIN) begin
      gain_step19_r <= $signed(GAIN_STEP_MIN[GAIN_STEP_W-1:0]);
    end else begin
      gain_step19_r <= $signed(agc_shifted18[GAIN_STEP_W-1:0]);
    end
  end

  // CYCLE 19, AGC UPDATE
  localparam logic signed [31:0] GAIN_MAX = (1 << AGC_GAIN_W) - 1;
  localparam logic signed [31:0] GAIN_MIN = 32'(AGC_GAIN_MIN);

  logic signed [31:0] gain_sum19;

  assign gain_sum19 = $signed(32'(state_r[19].gain)) + 32'(gain_step19_r);

  // LEVEL STEP, CYCLES 14 TO 17
  localparam logic [SQUARE_W-1:0] POWER_MAX = (1 << AGC_POWER_W) - 1;
  localparam logic signed [AGC_ACC_W:0] ACC_MAX = (1 << (AGC_ACC_W - 1)) - 1;
  localparam logic signed [AGC_ACC_W:0] ACC_MIN = -(1 << (AGC_ACC_W - 1));

  function automatic logic signed [AGC_ACC_W-1:0] acc_sat(input logic signed [AGC_ACC_W:0] value);
    logic signed [AGC_ACC_W-1:0] limited;
    if (value > ACC_MAX) limited = $signed(ACC_MAX[AGC_ACC_W-1:0]);
    else if (value < ACC_MIN) limited = $signed(ACC_MIN[AGC_ACC_W-1:0]);
    else limited = $signed(value[AGC_ACC_W-1:0]);
    return limited;
  endfunction

  logic [SQUARE_W-1:0] power_shifted14;
  logic [AGC_POWER_W-1:0] power_norm15_r;
  logic signed [AGC_LEVEL_W-1:0] level_up16_r;
  logic signed [AGC_LEVEL_W-1:0] level_down16_r;
  logic signed [AGC_LEVEL_W-1:0] level_mid16_r;
  logic signed [AGC_ACC_W-1:0] acc_up17_r;
  logic signed [AGC_ACC_W-1:0] acc_down17_r;
  logic signed [AGC_ACC_W-1:0] acc_mid17_r;
  logic signed [AGC_ACC_W+2:0] near_low17;
  logic signed [AGC_ACC_W+2:0] near_high17;
  logic outside17;
  logic near17;
  logic detect17;
  agc_step_t step17;

  assign power_shifted14 = power14_r >> (5'(carry_r[14].norm_shift) + 5'd4);

  always_ff @(posedge i_clk) begin
    power_norm15_r <= (power_shifted14 > POWER_MAX) ? POWER_MAX[AGC_POWER_W-1:0]
        : power_shifted14[AGC_POWER_W-1:0];

    if (carry_r[15].update) begin
      level_up16_r   <= $signed({1'b0, power_norm15_r}) - $signed({2'b0, carry_r[15].h_up});
      level_down16_r <= $signed({1'b0, power_norm15_r}) - $signed({2'b0, carry_r[15].h_down});
      level_mid16_r  <= $signed({1'b0, power_norm15_r}) - $signed({4'b0, carry_r[15].target_norm});
    end else begin
      level_up16_r   <= '0;
      level_down16_r <= '0;
      level_mid16_r  <= '0;
    end

    acc_up17_r <= acc_sat(
        (AGC_ACC_W + 1)'(state_r[16].step.acc_up) + (AGC_ACC_W + 1)'(level_up16_r)
    );
    acc_down17_r <= acc_sat(
        (AGC_ACC_W + 1)'(state_r[16].step.acc_down) + (AGC_ACC_W + 1)'(level_down16_r)
    );
    acc_mid17_r <= acc_sat(
        (AGC_ACC_W + 1)'(state_r[16].step.acc_mid) + (AGC_ACC_W + 1)'(level_mid16_r)
    );
  end

  // Block verdict, and the arming band a quarter of the way from the target to each threshold
  always_comb begin
    near_low17 = ((AGC_ACC_W + 3)'(acc_mid17_r) <<< 1) + (AGC_ACC_W + 3)'(acc_mid17_r)
        + (AGC_ACC_W + 3)'(acc_down17_r);
    near_high17 = ((AGC_ACC_W + 3)'(acc_mid17_r) <<< 1) + (AGC_ACC_W + 3)'(acc_mid17_r)
        + (AGC_ACC_W + 3)'(acc_up17_r);
    near17 = near_low17 >= 0 && near_high17 <= 0;
    outside17 = acc_up17_r > 0 || acc_down17_r < 0;
    detect17 = carry_r[17].block_end && state_r[17].step.armed && outside17
        && carry_r[17].level.count != '0 && carry_r[17].run_inc >= carry_r[17].level.count;

    step17 = state_r[17].step;
    step17.acc_up = acc_up17_r;
    step17.acc_down = acc_down17_r;
    step17.acc_mid = acc_mid17_r;
    if (carry_r[17].job.word.los) begin
      step17 = '0;
      step17.quarter = state_r[17].step.quarter;
      step17.hold = state_r[17].step.hold;
    end else if (carry_r[17].block_end) begin
      step17.acc_up   = '0;
      step17.acc_down = '0;
      step17.acc_mid  = '0;
      if (detect17) begin
        step17.armed   = 1'b0;
        step17.run     = '0;
        step17.pending = 1'b1;
        step17.hold    = 1'b1;
      end else if (!state_r[17].step.armed) begin
        // Until the detector arms, run counts the blocks near the target in a row
        if (!outside17 && carry_r[17].arm_late) begin
          step17.armed = 1'b1;
          step17.run   = '0;
        end else if (!outside17 && near17 && carry_r[17].arm_near) begin
          if (carry_r[17].run_inc >= AGC_RUN_W'(AGC_ARM_BLOCKS)) begin
            step17.armed = 1'b1;
            step17.run   = '0;
          end else begin
            step17.run = carry_r[17].run_inc;
          end
        end else begin
          step17.run = '0;
        end
      end else if (!outside17) begin
        step17.run = '0;
      end else begin
        step17.run = carry_r[17].run_inc;
      end
    end
  end

  // STATE CARRIED TO THE WRITE
  always_ff @(posedge i_clk) begin
    for (int stage = DATA_STAGE + 2; stage <= WRITE_STAGE; stage++) begin
      state_r[stage] <= state_r[stage-1];
    end

    for (int stage = 5; stage <= 9; stage++) begin
      d_i_r[stage] <= d_i_r[stage-1];
    end
    d_q_r[5] <= d_q_r[4];
    d_q_r[6] <= d_q_r[5];

    state_r[18].step <= step17;
    if (detect17) state_r[18].age <= '0;

    state_r[6].dc_i <= dc_sum_i5;
    state_r[6].dc_q <= dc_sum_q5;

    if (phase_sum17 > PHASE_MAX) begin
      state_r[18].iq_phase <= $signed(PHASE_MAX[AGC_PHASE_W-1:0]);
    end else if (phase_sum17 < PHASE_MIN) begin
      state_r[18].iq_phase <= $signed(PHASE_MIN[AGC_PHASE_W-1:0]);
    end else begin
      state_r[18].iq_phase <= $signed(phase_sum17[AGC_PHASE_W-1:0]);
    end

    if (iq_gain_sum17 > IQ_GAIN_MAX) begin
      state_r[18].iq_gain <= IQ_GAIN_MAX[AGC_IQ_GAIN_W-1:0];
    end else if (iq_gain_sum17 < 0) begin
      state_r[18].iq_gain <= '0;
    end else begin
      state_r[18].iq_gain <= iq_gain_sum17[AGC_IQ_GAIN_W-1:0];
    end

    if (gain_sum19 > GAIN_MAX) begin
      state_r[20].gain <= GAIN_MAX[AGC_GAIN_W-1:0];
    end else if (gain_sum19 < GAIN_MIN) begin
      state_r[20].gain <= GAIN_MIN[AGC_GAIN_W-1:0];
    end else begin
      state_r[20].gain <= gain_sum19[AGC_GAIN_W-1:0];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic same_channel_in_window;

  always_comb begin
    same_channel_in_window = 1'b0;
    for (int stage = 2; stage <= WRITE_STAGE; stage++) begin
      if (valid_r[stage] && carry_r[stage].job.ch == job1_r.ch) begin
        same_channel_in_window = 1'b1;
      end
    end
  end

  // A channel's job must not read before its previous job has written.
  a_channel_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> !same_channel_in_window);

  // Whole products, beside the halves of the split ones
  logic signed [PHASE_PROD_W-1:0] phase_whole5_r;
  logic signed [IQ_GAIN_PROD_W-1:0] iq_gain_whole8_r;
  logic signed [SQUARE_W-1:0] square_i_whole12_r;
  logic signed [SQUARE_W-1:0] square_q_whole12_r;
  logic signed [SQUARE_W-1:0] cross_whole12_r;
  logic signed [AGC_PROD_W-1:0] agc_whole17_r;

  always_ff @(posedge i_clk) begin
    phase_whole5_r <= PHASE_PROD_W'(d_i_r[4]) * PHASE_PROD_W'(p16_4);
    iq_gain_whole8_r <= u_q7_r * $signed({1'b0, c16_7});
    square_i_whole12_r <= y_i11_r * y_i11_r;
    square_q_whole12_r <= y_q11_r * y_q11_r;
    cross_whole12_r <= y_i11_r * y_q11_r;
    agc_whole17_r <= AGC_PROD_W'(g24_16) * AGC_PROD_W'(power_err16_r);
  end

  a_phase_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[5] |-> (PHASE_PROD_W'(phase_high5_r) <<< CUT_W) + PHASE_PROD_W'(phase_low5_r)
      == phase_whole5_r);

  a_iq_gain_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[8] |-> (IQ_GAIN_PROD_W'(iq_gain_high8_r) <<< CUT_W) + IQ_GAIN_PROD_W'(iq_gain_low8_r)
      == iq_gain_whole8_r);

  a_power_products :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[12] |-> (SQUARE_W'(square_i_high12_r) <<< CUT_W) + SQUARE_W'(square_i_low12_r)
      == square_i_whole12_r
      && (SQUARE_W'(square_q_high12_r) <<< CUT_W) + SQUARE_W'(square_q_low12_r)
      == square_q_whole12_r
      && (SQUARE_W'(cross_high12_r) <<< CUT_W) + SQUARE_W'(cross_low12_r) == cross_whole12_r);

  a_agc_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[17] |-> agc_prod17 == agc_whole17_r);

  a_repeat_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_flow.repeat_job |-> o_flow.i == '0 && o_flow.q == '0);

  localparam int DC_SUM_W = DC_STEP_W + 2;
  localparam logic signed [DC_SUM_W-1:0] DC_MAX = DC_SUM_W'((1 << (AGC_DC_W - 1)) - 1);
  localparam logic signed [DC_SUM_W-1:0] DC_MIN = -DC_SUM_W'(1 << (AGC_DC_W - 1));
  logic signed [DC_SUM_W-1:0] dc_wide_i5;
  logic signed [DC_SUM_W-1:0] dc_wide_q5;

  assign dc_wide_i5 = DC_SUM_W'(state_r[5].dc_i) + DC_SUM_W'(dc_step_i5_r) + DC_SUM_W'($signed(
      {1'b0, dc_round5_r[0]}
  ));
  assign dc_wide_q5 = DC_SUM_W'(state_r[5].dc_q) + DC_SUM_W'(dc_step_q5_r) + DC_SUM_W'($signed(
      {1'b0, dc_round5_r[1]}
  ));

  a_dc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[5] |-> dc_wide_i5 <= DC_MAX && dc_wide_i5 >= DC_MIN
      && dc_wide_q5 <= DC_MAX && dc_wide_q5 >= DC_MIN);

  a_gain_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[WRITE_STAGE] |-> state_r[WRITE_STAGE].gain >= AGC_GAIN_MIN);

  a_track_shift_dc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[4] && carry_r[4].track_on && carry_r[4].track_shift.dc != '0 |->
      carry_r[4].shift.dc == agc_track_limit(
      carry_r[4].track_shift.dc
  ));

  a_track_shift_agc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[4] && carry_r[4].track_on && carry_r[4].track_shift.agc != '0 |->
      carry_r[4].shift.agc == agc_track_limit(
      carry_r[4].track_shift.agc
  ));

  // A step leaves the loops at their programmed shifts and arms again only inside the ratio
  a_step_restarts_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[18] && state_r[18].step.pending |-> state_r[18].age == '0
      && !state_r[18].step.armed);

  a_step_flag_untracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[4] && carry_r[4].step_flag |-> !carry_r[4].track_on);

  // The detector arms only inside the ratio, on the fourth near block or from the later age
  a_arm_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[17] && !state_r[17].step.armed && step17.armed |-> carry_r[17].block_end
      && !outside17 && (carry_r[17].arm_late || (carry_r[17].arm_near && near17
      && carry_r[17].run_inc >= AGC_RUN_W'(AGC_ARM_BLOCKS))));

  a_near_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[17] && !step17.armed |-> step17.run < AGC_RUN_W'(AGC_ARM_BLOCKS));

  a_level_step_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[17] && carry_r[17].level.count == '0 |-> !detect17);

  a_inject_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inject_done |-> $past(
      valid_r[WRITE_STAGE]
  ));
`endif

endmodule
