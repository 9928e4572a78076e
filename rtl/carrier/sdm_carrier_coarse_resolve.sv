// Fourth-power frequency resolved modulo Rs/4 by the lag-T/2 and lag-3T/2 correlations.
module sdm_carrier_coarse_resolve
  import sdm_pkg::*;
  import sdm_carrier_pkg::*;
(
    input  logic                       i_clk,
    input  logic signed [  CORR_W-1:0] i_r1_i,
    input  logic signed [  CORR_W-1:0] i_r1_q,
    input  logic signed [  CORR_W-1:0] i_r3_i,
    input  logic signed [  CORR_W-1:0] i_r3_q,
    input  logic signed [FOURTH_W-1:0] i_line_i,
    input  logic signed [FOURTH_W-1:0] i_line_q,
    input  logic                       i_about,   // resolve about i_fine instead of the line
    input  logic signed [  FINE_W-1:0] i_fine,
    output logic signed [ PHASE_W-1:0] o_freq,    // RESOLVE_LATENCY cycles after the inputs
    output logic                       o_near     // the angle of R1 lies within Rs/128 of o_freq
);

  localparam int CORDIC_READY = FOURTH_STEPS + 1;
  localparam int ANGLE_READY = CORDIC_READY + 1;
  localparam int SINCOS_LATENCY = 4;
  localparam int CMUL_LATENCY = 4;
  localparam int TRIG_READY = ANGLE_READY + SINCOS_LATENCY;
  localparam int NORM_READY = 5;
  localparam int CANDIDATE_READY = TRIG_READY + CMUL_LATENCY + 2;
  localparam int SHIFT_W = 5;
  localparam int LAG_READY = NEAR_STEPS + 1;
  localparam int DIFF_AT = LAG_READY > ANGLE_READY ? LAG_READY : ANGLE_READY;
  localparam int NEAR_READY = DIFF_AT + 1;
  localparam int CANDIDATES = 4;  // k = 0, +1, +-2 and -1, as k mod 4
  localparam int SUM_W = METRIC_W + 2;  // a difference of two metrics
  localparam int DIFF_W = PHASE_W - AGREE_LSB;

  if (RESOLVE_LATENCY != CANDIDATE_READY + 1) begin : g_latency_check
    $error("sdm_carrier_coarse_resolve: RESOLVE_LATENCY does not match the pipeline");
  end
  if (NEAR_READY > CANDIDATE_READY) begin : g_lag_check
    $error("sdm_carrier_coarse_resolve: lag-T/2 angle outside the pipeline");
  end

  // FOURTH-POWER ANGLE
  logic [PHASE_W-1:0] cordic_angle;
  logic cordic_fold;

  sdm_carrier_cordic_fourth u_cordic (
      .i_clk  (i_clk),
      .i_x    (i_line_i),
      .i_y    (i_line_q),
      .o_angle(cordic_angle),
      .o_fold (cordic_fold)
  );

  // GIVEN FINE FREQUENCY
  // Its phases are formed a cycle ahead, so the choice below follows the add.
  logic [FINE_W:0] given_d;
  logic about_r;
  logic signed [PHASE_W-1:0] given_fine_r;
  logic [PHASE_TOP_W-1:0] given_phase1_r;
  logic [PHASE_TOP_W-1:0] given_phase3_r;
  logic [PHASE_W-1:0] given_phase1;

  sdm_delay #(
      .WIDTH(FINE_W + 1),
      .DEPTH(CORDIC_READY - 1)
  ) u_given_delay (
      .i_clk (i_clk),
      .i_data({i_about, i_fine}),
      .o_data(given_d)
  );

  always_comb begin
    given_phase1 = PHASE_W'($signed(given_d[FINE_W-1:0]) >>> 1);
  end

  always_ff @(posedge i_clk) begin
    about_r <= given_d[FINE_W];
    given_fine_r <= PHASE_W'($signed(given_d[FINE_W-1:0]));
    given_phase1_r <= given_phase1[PHASE_W-1-:PHASE_TOP_W];
    given_phase3_r <= PHASE_TOP_W'((given_phase1 + (given_phase1 << 1)) >> (PHASE_W - PHASE_TOP_W));
  end

  // The line turns four times as fast as the carrier, so the fine frequency
  // is a quarter of the whole-turn angle.
  logic [PHASE_W-1:0] turns;
  logic [PHASE_W-1:0] phase1;
  logic [PHASE_TOP_W-1:0] phase3;
  logic signed [PHASE_W-1:0] fine_r;
  logic [PHASE_TOP_W-1:0] phase1_r;
  logic [PHASE_TOP_W-1:0] phase3_r;

  always_comb begin
    turns  = {cordic_angle[PHASE_W-1] ^ cordic_fold, cordic_angle[PHASE_W-1:1]};
    phase1 = $signed(turns) >>> 3;
    phase3 = PHASE_TOP_W'((phase1 + (phase1 << 1)) >> (PHASE_W - PHASE_TOP_W));
  end

  always_ff @(posedge i_clk) begin
    fine_r   <= about_r ? given_fine_r : $signed(turns) >>> 2;
    phase1_r <= about_r ? given_phase1_r : phase1[PHASE_W-1-:PHASE_TOP_W];
    phase3_r <= about_r ? given_phase3_r : phase3;
  end

  // PHASORS
  logic signed [TRIG_W-1:0] sin1;
  logic signed [TRIG_W-1:0] cos1;
  logic signed [TRIG_W-1:0] sin3;
  logic signed [TRIG_W-1:0] cos3;

  sdm_carrier_sincos u_sincos1 (
      .i_clk  (i_clk),
      .i_phase(phase1_r),
      .o_sin  (sin1),
      .o_cos  (cos1)
  );

  sdm_carrier_sincos u_sincos3 (
      .i_clk  (i_clk),
      .i_phase(phase3_r),
      .o_sin  (sin3),
      .o_cos  (cos3)
  );

  // CARRY-SAVE SUMS
  // Every sum of more than two terms is reduced in carry-save form ahead of
  // one add. A subtracted term enters inverted, and the ones it needs go
  // into the constant.
  typedef logic [SUM_W-1:0] term_t;

  typedef struct packed {
    term_t sum;
    term_t carry;
  } redundant_t;

  function automatic redundant_t compress(term_t a, term_t b, term_t c);
    redundant_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  function automatic term_t sum5(term_t a, term_t b, term_t c, term_t d, term_t e);
    redundant_t first;
    redundant_t second;
    redundant_t third;
    first  = compress(a, b, c);
    second = compress(first.sum, first.carry, d);
    third  = compress(second.sum, second.carry, e);
    return third.sum + third.carry;
  endfunction

  function automatic term_t extend(logic signed [DATA_W-1:0] value);
    return term_t'(value);
  endfunction

  // NORMALIZATION
  // Both correlations take one shift, chosen so that the largest part fits
  // NORM_W + 1 bits. The one's complement stands for the magnitude of a
  // negative part.
  function automatic logic [CORR_W-1:0] magnitude(logic signed [CORR_W-1:0] value);
    return value[CORR_W-1] ? ~value : value;
  endfunction

  function automatic logic [SHIFT_W-1:0] norm_shift(logic [CORR_W-1:0] value);
    logic [SHIFT_W-1:0] result;
    result = '0;
    for (int bit_index = NORM_W; bit_index < CORR_W; bit_index++) begin
      if (value[bit_index]) result = SHIFT_W'(bit_index - NORM_W + 1);
    end
    return result;
  endfunction

  logic [CORR_W-1:0] magnitude_r;
  logic [4*CORR_W-1:0] corr_r;
  logic [4*CORR_W-1:0] corr_2_r;
  logic [SHIFT_W-1:0] shift_r;
  logic signed [CORR_W-1:0] r1_i;
  logic signed [CORR_W-1:0] r1_q;
  logic signed [CORR_W-1:0] r3_i;
  logic signed [CORR_W-1:0] r3_q;
  logic signed [DATA_W-1:0] n1_i_r;
  logic signed [DATA_W-1:0] n1_q_r;
  logic signed [DATA_W-1:0] n3_i_r;
  logic signed [DATA_W-1:0] n3_q_r;
  logic signed [DATA_W-1:0] w3_i_r;
  logic signed [DATA_W-1:0] w3_q_r;

  always_ff @(posedge i_clk) begin
    magnitude_r <= magnitude(i_r1_i) | magnitude(i_r1_q) | magnitude(i_r3_i) | magnitude(i_r3_q);
    corr_r <= {i_r3_q, i_r3_i, i_r1_q, i_r1_i};
    shift_r <= norm_shift(magnitude_r);
    corr_2_r <= corr_r;
  end

  assign {r3_q, r3_i, r1_q, r1_i} = corr_2_r;

  always_ff @(posedge i_clk) begin
    n1_i_r <= DATA_W'(r1_i >>> shift_r);
    n1_q_r <= DATA_W'(r1_q >>> shift_r);
    n3_i_r <= DATA_W'(r3_i >>> shift_r);
    n3_q_r <= DATA_W'(r3_q >>> shift_r);
  end

  // lag-3T/2 weight -(1/4 + 1/16 + 1/128), close to -0.202 / 0.633
  function automatic logic signed [DATA_W-1:0] weigh3(logic signed [DATA_W-1:0] value);
    term_t quarter;
    term_t sixteenth;
    term_t last;
    logic [DATA_W-1:0] total;
    quarter   = ~extend(value >>> 2);
    sixteenth = ~extend(value >>> 4);
    last      = ~extend(value >>> 7);
    total     = DATA_W'(sum5(quarter, sixteenth, last, term_t'(3), '0));
    return $signed(total);
  endfunction

  always_ff @(posedge i_clk) begin
    w3_i_r <= weigh3(n3_i_r);
    w3_q_r <= weigh3(n3_q_r);
  end

  logic [2*DATA_W-1:0] n1_d;
  logic [2*DATA_W-1:0] w3_d;
  logic signed [DATA_W-1:0] n1_i_d;
  logic signed [DATA_W-1:0] n1_q_d;
  logic signed [DATA_W-1:0] w3_i_d;
  logic signed [DATA_W-1:0] w3_q_d;

  sdm_delay #(
      .WIDTH(2 * DATA_W),
      .DEPTH(TRIG_READY - NORM_READY + 2)
  ) u_n1_delay (
      .i_clk (i_clk),
      .i_data({n1_q_r, n1_i_r}),
      .o_data(n1_d)
  );

  sdm_delay #(
      .WIDTH(2 * DATA_W),
      .DEPTH(TRIG_READY - NORM_READY + 1)
  ) u_w3_delay (
      .i_clk (i_clk),
      .i_data({w3_q_r, w3_i_r}),
      .o_data(w3_d)
  );

  assign {n1_q_d, n1_i_d} = n1_d;
  assign {w3_q_d, w3_i_d} = w3_d;

  // ROTATION BY THE FINE FREQUENCY
  logic signed [DATA_W-1:0] v1_i;
  logic signed [DATA_W-1:0] v1_q;
  logic signed [DATA_W-1:0] v3_i;
  logic signed [DATA_W-1:0] v3_q;

  sdm_carrier_cmul u_rotate1 (
      .i_clk(i_clk),
      .i_x_i(n1_i_d),
      .i_x_q(n1_q_d),
      .i_sin(sin1),
      .i_cos(cos1),
      .o_y_i(v1_i),
      .o_y_q(v1_q)
  );

  sdm_carrier_cmul u_rotate3 (
      .i_clk(i_clk),
      .i_x_i(w3_i_d),
      .i_x_q(w3_q_d),
      .i_sin(sin3),
      .i_cos(cos3),
      .o_y_i(v3_i),
      .o_y_q(v3_q)
  );

  // CANDIDATE METRICS
  // Candidate k is the fine frequency plus k Rs/4. Its metric is the real
  // part of v1 e^(-j k pi/4) + v3 e^(-j 3k pi/4), scaled by root 2:
  // M(0) = g1i + g3i, M(+1) = up, M(-1) = down, M(+2) = g1q - g3q and
  // M(-2) = g3q - g1q, with g the root 2 scaling of one part.
  function automatic term_t root2(logic signed [DATA_W-1:0] value);
    logic signed [SUM_W-1:0] whole;
    whole = $signed(extend(value));
    return sum5(
        whole,
        term_t'(whole >>> 2),
        term_t'(whole >>> 3),
        term_t'(whole >>> 5),
        term_t'(whole >>> 7)
    );
  endfunction

  term_t g1i_r;
  term_t g1q_r;
  term_t g3i_r;
  term_t g3q_r;
  term_t up_r;
  term_t down_r;

  always_ff @(posedge i_clk) begin
    g1i_r  <= root2(v1_i);
    g1q_r  <= root2(v1_q);
    g3i_r  <= root2(v3_i);
    g3q_r  <= root2(v3_q);
    up_r   <= sum5(extend(v1_i), extend(v1_q), ~extend(v3_i), extend(v3_q), term_t'(1));
    down_r <= sum5(extend(v1_i), ~extend(v1_q), ~extend(v3_i), ~extend(v3_q), term_t'(3));
  end

  // COMPARISONS
  // Every pair that the choice can meet is compared at once. X > Y holds
  // when X - Y - 1 is not negative.
  function automatic logic exceeds(term_t a, term_t b, term_t c, term_t d, term_t constant);
    term_t difference;
    difference = sum5(a, b, c, d, constant);
    return !difference[SUM_W-1];
  endfunction

  logic up_zero_r;  // M(+1) > M(0)
  logic half_down_r;  // M(+2) > M(-1)
  logic down_zero_r;
  logic down_up_r;
  logic half_zero_r;
  logic half_up_r;
  logic last_zero_r;  // M(-2) > M(0)
  logic last_up_r;
  logic last_down_r;
  logic last_half_r;

  always_ff @(posedge i_clk) begin
    up_zero_r   <= exceeds(up_r, ~g1i_r, ~g3i_r, '0, term_t'(1));
    half_down_r <= exceeds(g1q_r, ~g3q_r, ~down_r, '0, term_t'(1));
    down_zero_r <= exceeds(down_r, ~g1i_r, ~g3i_r, '0, term_t'(1));
    down_up_r   <= exceeds(down_r, ~up_r, '0, '0, '0);
    half_zero_r <= exceeds(g1q_r, ~g3q_r, ~g1i_r, ~g3i_r, term_t'(2));
    half_up_r   <= exceeds(g1q_r, ~g3q_r, ~up_r, '0, term_t'(1));
    last_zero_r <= exceeds(g3q_r, ~g1q_r, ~g1i_r, ~g3i_r, term_t'(2));
    last_up_r   <= exceeds(g3q_r, ~g1q_r, ~up_r, '0, term_t'(1));
    last_down_r <= exceeds(g3q_r, ~g1q_r, ~down_r, '0, term_t'(1));
    last_half_r <= exceeds(g3q_r, ~g1q_r, '0, '0, '0);
  end

  // CHOICE
  // k = 0 and +1 are compared, and -1 and +2, before the winners meet and
  // -2 is tried last. A tie keeps the earlier candidate. +2 and -2 give the
  // same frequency, Rs/2 away.
  localparam logic [1:0] K_ZERO = 2'd0;
  localparam logic [1:0] K_UP = 2'd1;
  localparam logic [1:0] K_HALF = 2'd2;
  localparam logic [1:0] K_DOWN = 2'd3;

  // AGREEMENT WITH THE LAG-T/2 ANGLE
  // The slice keeps the angle of the new R1 where the angle of this R1 lies
  // within Rs/128 of the candidate. Candidate k differs from the fine
  // frequency in bits 31:30 only, so one difference serves all four.
  logic [PHASE_W-1:0] lag;
  logic [PHASE_W-1:0] lag_d;
  logic signed [PHASE_W-1:0] fine_lag;
  logic [DIFF_W-1:0] difference;  // bits 31:25
  logic [CANDIDATES-1:0] near_r;
  logic [CANDIDATES-1:0] near_d;
  logic unused_fold;

  sdm_carrier_cordic_fourth #(
      .IN_W (CORR_W),
      .STEPS(NEAR_STEPS)
  ) u_lag_cordic (
      .i_clk  (i_clk),
      .i_x    (i_r1_i),
      .i_y    (i_r1_q),
      .o_angle(lag),
      .o_fold (unused_fold)
  );

  sdm_delay #(
      .WIDTH(PHASE_W),
      .DEPTH(DIFF_AT - LAG_READY)
  ) u_lag_delay (
      .i_clk (i_clk),
      .i_data(lag),
      .o_data(lag_d)
  );

  sdm_delay #(
      .WIDTH(PHASE_W),
      .DEPTH(DIFF_AT - ANGLE_READY)
  ) u_fine_lag_delay (
      .i_clk (i_clk),
      .i_data(fine_r),
      .o_data(fine_lag)
  );

  always_comb begin
    difference = DIFF_W'((lag_d - fine_lag) >> AGREE_LSB);
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < CANDIDATES; index++) begin
      near_r[index] <= (difference[DIFF_W-1-:2] - 2'(index) == 2'b00 &&
                        difference[DIFF_W-3:0] == '0) ||
                       (difference[DIFF_W-1-:2] - 2'(index) == 2'b11 &&
                        difference[DIFF_W-3:0] == '1);
    end
  end

  sdm_delay #(
      .WIDTH(CANDIDATES),
      .DEPTH(CANDIDATE_READY - NEAR_READY)
  ) u_near_delay (
      .i_clk (i_clk),
      .i_data(near_r),
      .o_data(near_d)
  );

  // RESULT
  logic signed [PHASE_W-1:0] fine_d;
  logic [1:0] first_k;
  logic [1:0] second_k;
  logic [1:0] best_k;
  logic second_wins;
  logic last_wins;
  logic [1:0] k;

  sdm_delay #(
      .WIDTH(PHASE_W),
      .DEPTH(CANDIDATE_READY - ANGLE_READY)
  ) u_fine_delay (
      .i_clk (i_clk),
      .i_data(fine_r),
      .o_data(fine_d)
  );

  always_comb begin
    first_k  = up_zero_r ? K_UP : K_ZERO;
    second_k = half_down_r ? K_HALF : K_DOWN;
    if (half_down_r) second_wins = up_zero_r ? half_up_r : half_zero_r;
    else second_wins = up_zero_r ? down_up_r : down_zero_r;
    best_k = second_wins ? second_k : first_k;
    case (best_k)
      K_ZERO:  last_wins = last_zero_r;
      K_UP:    last_wins = last_up_r;
      K_DOWN:  last_wins = last_down_r;
      default: last_wins = last_half_r;
    endcase
    k = last_wins ? K_HALF : best_k;
  end

  always_ff @(posedge i_clk) begin
    o_freq <= {fine_d[PHASE_W-1-:2] + k, fine_d[PHASE_W-3:0]};
    o_near <= near_d[k];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The unit has no reset, so every check starts one cycle after the first edge.
  a_shift_range :
  assert property (@(posedge i_clk) 1'b1 |=> shift_r <= SHIFT_W'(CORR_W - NORM_W));
`endif

endmodule
