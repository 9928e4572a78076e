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
    output logic signed [ PHASE_W-1:0] o_freq,    // RESOLVE_LATENCY cycles after the inputs
    output logic                       o_near     // the angle of R1 lies within Rs/32 of o_freq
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

  // The line turns four times as fast as the carrier, so the fine frequency
  // is a quarter of the whole-turn angle.
  logic [PHASE_W-1:0] turns;
  logic [PHASE_W-1:0] phase1;
  logic signed [PHASE_W-1:0] fine_r;
  logic [PHASE_TOP_W-1:0] phase1_r;
  logic [PHASE_TOP_W-1:0] phase3_r;

  always_comb begin
    turns  = {cordic_angle[PHASE_W-1] ^ cordic_fold, cordic_angle[PHASE_W-1:1]};
    phase1 = $signed(turns) >>> 3;
  end

  always_ff @(posedge i_clk) begin
    fine_r   <= $signed(turns) >>> 2;
    phase1_r <= phase1[PHASE_W-1-:PHASE_TOP_W];
    phase3_r <= PHASE_TOP_W'((phase1 + (phase1 << 1)) >> (PHASE_W - PHASE_TOP_W));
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
  logic signed [DATA_W-1:0] s3_i_r;
  logic signed [DATA_W-1:0] s3_q_r;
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
  always_ff @(posedge i_clk) begin
    s3_i_r <= (n3_i_r >>> 2) + (n3_i_r >>> 4) + (n3_i_r >>> 7);
    s3_q_r <= (n3_q_r >>> 2) + (n3_q_r >>> 4) + (n3_q_r >>> 7);
    w3_i_r <= -s3_i_r;
    w3_q_r <= -s3_q_r;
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
      .DEPTH(TRIG_READY - NORM_READY)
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
  // part of v1 e^(-j k pi/4) + v3 e^(-j 3k pi/4), scaled by root 2.
  function automatic logic signed [METRIC_W-1:0] root2(logic signed [DATA_W-1:0] value);
    logic signed [METRIC_W-1:0] wide;
    wide = METRIC_W'(value);
    return wide + (wide >>> 2) + (wide >>> 3) + (wide >>> 5) + (wide >>> 7);
  endfunction

  function automatic logic signed [METRIC_W-1:0] wide(logic signed [DATA_W-1:0] value);
    return METRIC_W'(value);
  endfunction

  logic signed [METRIC_W-1:0] metric_zero_r;
  logic signed [METRIC_W-1:0] metric_up_r;
  logic signed [METRIC_W-1:0] metric_down_r;
  logic signed [METRIC_W-1:0] metric_half_r;
  logic signed [METRIC_W-1:0] metric_half_neg_r;

  always_ff @(posedge i_clk) begin
    metric_zero_r     <= root2(v1_i) + root2(v3_i);
    metric_up_r       <= wide(v1_i) + wide(v1_q) - wide(v3_i) + wide(v3_q);
    metric_down_r     <= wide(v1_i) - wide(v1_q) - wide(v3_i) - wide(v3_q);
    metric_half_r     <= root2(v1_q) - root2(v3_q);
    metric_half_neg_r <= root2(v3_q) - root2(v1_q);
  end

  // CHOICE
  // k = 0 and +1 are compared, and -1 and +2, before the winners meet and
  // -2 is tried last. A tie keeps the earlier candidate. +2 and -2 give the
  // same frequency, Rs/2 away.
  localparam logic [1:0] K_ZERO = 2'd0;
  localparam logic [1:0] K_UP = 2'd1;
  localparam logic [1:0] K_HALF = 2'd2;
  localparam logic [1:0] K_DOWN = 2'd3;

  logic [1:0] first_k_r;
  logic [1:0] second_k_r;
  logic signed [METRIC_W-1:0] first_r;
  logic signed [METRIC_W-1:0] second_r;
  logic signed [METRIC_W-1:0] last_r;

  always_ff @(posedge i_clk) begin
    if (metric_up_r > metric_zero_r) begin
      first_k_r <= K_UP;
      first_r   <= metric_up_r;
    end else begin
      first_k_r <= K_ZERO;
      first_r   <= metric_zero_r;
    end
    if (metric_half_r > metric_down_r) begin
      second_k_r <= K_HALF;
      second_r   <= metric_half_r;
    end else begin
      second_k_r <= K_DOWN;
      second_r   <= metric_down_r;
    end
    last_r <= metric_half_neg_r;
  end

  // AGREEMENT WITH THE LAG-T/2 ANGLE
  // The slice keeps the angle of the new R1 where the angle of this R1 lies
  // within Rs/32 of the candidate. Candidate k differs from the fine
  // frequency in bits 31:30 only, so one difference serves all four.
  logic [PHASE_W-1:0] lag;
  logic [PHASE_W-1:0] lag_d;
  logic signed [PHASE_W-1:0] fine_lag;
  logic [4:0] difference;  // bits 31:27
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
    difference = 5'((lag_d - fine_lag) >> (PHASE_W - 5));
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < CANDIDATES; index++) begin
      near_r[index] <= (difference[4:3] - 2'(index) == 2'b00 && difference[2:0] == 3'b000) ||
                       (difference[4:3] - 2'(index) == 2'b11 && difference[2:0] == 3'b111);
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
    second_wins = second_r > first_r;
    last_wins   = second_wins ? last_r > second_r : last_r > first_r;
    if (last_wins) k = K_HALF;
    else if (second_wins) k = second_k_r;
    else k = first_k_r;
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
