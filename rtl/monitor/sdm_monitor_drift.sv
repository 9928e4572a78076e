// Drift detector of the monitor unit on the two fast-detector windows.
module sdm_monitor_drift
  import sdm_pkg::*;
  import sdm_monitor_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // slicer decision and error, at A
    input  logic signed [       DEC_W-1:0] i_dec_i,
    input  logic signed [       DEC_W-1:0] i_dec_q,
    input  logic signed [       ERR_W-1:0] i_err_i,
    input  logic signed [       ERR_W-1:0] i_err_q,
    // context and job settings, at A + 2
    input  logic        [ HIT_PHASE_W-1:0] i_job_phase,
    input  logic                           i_locked,
    input  logic        [       ACC_W-1:0] i_long_avg,
    input  logic        [       ACC_W-1:0] i_mer_avg,
    input  logic        [   HIT_SUM_W-1:0] i_sum_a,
    input  logic        [   HIT_SUM_W-1:0] i_sum_b,
    input  logic                           i_outer_a,
    input  logic                           i_outer_b,
    input  logic signed [   LAG_SUM_W-1:0] i_lag_bias,
    input  logic        [LAG_ENERGY_W-1:0] i_lag_energy,
    input  state_e                         i_early_state,
    input  logic signed [  BIAS_SUM_W-1:0] i_bias_a,
    input  logic signed [  BIAS_SUM_W-1:0] i_bias_b,
    input  logic        [    ENERGY_W-1:0] i_energy_a,
    input  logic        [    ENERGY_W-1:0] i_energy_b,
    input  mod_e                           i_modulation,
    // error power, at A + 3
    input  logic        [     POWER_W-1:0] i_power,
    input  logic                           i_outer,
    // job state, at A + 5
    input  state_e                         i_state,
    // new context and drift, at A + 8
    output logic                           o_outer_a,
    output logic                           o_outer_b,
    output logic signed [   LAG_SUM_W-1:0] o_lag_bias,
    output logic        [LAG_ENERGY_W-1:0] o_lag_energy,
    output logic signed [  BIAS_SUM_W-1:0] o_bias_a,
    output logic signed [  BIAS_SUM_W-1:0] o_bias_b,
    output logic        [    ENERGY_W-1:0] o_energy_a,
    output logic        [    ENERGY_W-1:0] o_energy_b,
    output logic                           o_drift
);

  // TERMS
  localparam int PRODUCT_W = ERR_W + DEC_W;
  logic signed [PRODUCT_W-1:0] cross_qi_r;  // e_Q a_I
  logic signed [PRODUCT_W-1:0] cross_iq_r;  // e_I a_Q
  logic [WEIGHT_W-1:0] square_i_r;
  logic [WEIGHT_W-1:0] square_q_r;

  always_ff @(posedge i_clk) begin
    cross_qi_r <= i_err_q * i_dec_i;
    cross_iq_r <= i_err_i * i_dec_q;
    square_i_r <= WEIGHT_W'(i_dec_i * i_dec_i);
    square_q_r <= WEIGHT_W'(i_dec_q * i_dec_q);
  end

  logic signed [BIAS_TERM_W-1:0] term_r;
  logic [WEIGHT_W-1:0] weight_r;

  // Both products stay within 2^20 in magnitude, so the difference fits 22 bits.
  always_ff @(posedge i_clk) begin
    term_r   <= BIAS_TERM_W'(cross_qi_r) - BIAS_TERM_W'(cross_iq_r);
    weight_r <= square_i_r + square_q_r;
  end

  // LAG AVERAGES AND POWER RISE
  localparam int RISE_W = ACC_W + LAG_RISE_SHIFT;
  logic signed [LAG_SUM_W-1:0] lag_bias_r;
  logic [LAG_ENERGY_W-1:0] lag_energy_r;
  logic [LAG_BOUND_W-1:0] lag_bound_r;
  logic lag_rise_3_r;
  logic surge_3_r;

  // Both averages restart from zero outside TRACK.
  always_ff @(posedge i_clk) begin
    if (i_early_state == ST_TRACK) begin
      lag_bias_r   <= i_lag_bias - (i_lag_bias >>> LAG_SHIFT) + LAG_SUM_W'(term_r);
      lag_energy_r <= i_lag_energy - (i_lag_energy >> LAG_SHIFT) + LAG_ENERGY_W'(weight_r);
    end else begin
      lag_bias_r   <= '0;
      lag_energy_r <= '0;
    end
    lag_bound_r <= lag_bound(i_modulation);
    lag_rise_3_r <= {i_mer_avg, LAG_RISE_SHIFT'(0)} > RISE_W'(i_long_avg);
    surge_3_r <= {i_mer_avg, SURGE_SHIFT'(0)} > RISE_W'(i_long_avg);
  end

  // ADD THE TERMS
  logic signed [BIAS_SUM_W-1:0] bias_a_r;
  logic signed [BIAS_SUM_W-1:0] bias_b_r;
  logic [ENERGY_W-1:0] energy_a_r;
  logic [ENERGY_W-1:0] energy_b_r;
  logic [HIT_SUM_W-1:0] sum_a_3_r;
  logic [HIT_SUM_W-1:0] sum_b_3_r;
  logic [ACC_W-1:0] jump_limit_3_r;
  logic [ACC_W-1:0] rise_limit_3_r;
  logic [DRIFT_BIAS_W-1:0] bias_limit_r;
  logic [ENERGY_W-1:0] low_r;
  logic [ENERGY_W-1:0] high_r;
  logic end_a_3_r;
  logic end_b_3_r;
  logic outer_a_3_r;
  logic outer_b_3_r;
  logic need_outer_r;

  always_ff @(posedge i_clk) begin
    bias_a_r <= i_bias_a + BIAS_SUM_W'(term_r);
    bias_b_r <= i_bias_b + BIAS_SUM_W'(term_r);
    energy_a_r <= i_energy_a + ENERGY_W'(weight_r);
    energy_b_r <= i_energy_b + ENERGY_W'(weight_r);
    sum_a_3_r <= i_sum_a;
    sum_b_3_r <= i_sum_b;
    jump_limit_3_r <= i_long_avg >> JUMP_SHIFT;
    rise_limit_3_r <= i_long_avg >> RISE_SHIFT;
    bias_limit_r <= drift_bias(i_modulation);
    low_r <= drift_low(i_modulation);
    high_r <= drift_high(i_modulation);
    end_a_3_r <= i_job_phase == HIT_PHASE_W'(HIT_WINDOW - 1);
    end_b_3_r <= i_job_phase == HIT_PHASE_W'(HIT_WINDOW / 2 - 1);
    outer_a_3_r <= i_outer_a;
    outer_b_3_r <= i_outer_b;
    need_outer_r <= drift_outer(i_modulation);
  end

  // PHASE LIMITS AND ENERGY BOUNDS
  localparam int LIMIT_W = DRIFT_BIAS_W + ENERGY_W;
  logic [LIMIT_W-1:0] limit_a_r;
  logic [LIMIT_W-1:0] limit_b_r;
  logic signed [BIAS_SUM_W-1:0] bias_a_4_r;
  logic signed [BIAS_SUM_W-1:0] bias_b_4_r;
  logic low_a_r;
  logic low_b_r;
  logic high_a_r;
  logic high_b_r;
  logic [HIT_SUM_W-1:0] power_a_r;
  logic [HIT_SUM_W-1:0] power_b_r;
  logic [ACC_W-1:0] jump_limit_4_r;
  logic [ACC_W-1:0] rise_limit_4_r;
  logic signed [BIAS_SUM_W-1:0] bias_next_a_r;
  logic signed [BIAS_SUM_W-1:0] bias_next_b_r;
  logic [ENERGY_W-1:0] energy_next_a_r;
  logic [ENERGY_W-1:0] energy_next_b_r;
  logic end_a_4_r;
  logic end_b_4_r;
  logic outer_a_4_r;
  logic outer_b_4_r;
  logic need_outer_4_r;
  logic outer_next_a_r;
  logic outer_next_b_r;

  always_ff @(posedge i_clk) begin
    limit_a_r <= bias_limit_r * energy_a_r;
    limit_b_r <= bias_limit_r * energy_b_r;
    bias_a_4_r <= bias_a_r;
    bias_b_4_r <= bias_b_r;
    low_a_r <= energy_a_r < low_r;
    low_b_r <= energy_b_r < low_r;
    high_a_r <= energy_a_r > high_r;
    high_b_r <= energy_b_r > high_r;
    power_a_r <= sum_a_3_r + HIT_SUM_W'(i_power);
    power_b_r <= sum_b_3_r + HIT_SUM_W'(i_power);
    jump_limit_4_r <= jump_limit_3_r;
    rise_limit_4_r <= rise_limit_3_r;
    bias_next_a_r <= end_a_3_r ? '0 : bias_a_r;
    bias_next_b_r <= end_b_3_r ? '0 : bias_b_r;
    energy_next_a_r <= end_a_3_r ? '0 : energy_a_r;
    energy_next_b_r <= end_b_3_r ? '0 : energy_b_r;
    end_a_4_r <= end_a_3_r;
    end_b_4_r <= end_b_3_r;
    outer_a_4_r <= outer_a_3_r || i_outer;
    outer_b_4_r <= outer_b_3_r || i_outer;
    need_outer_4_r <= need_outer_r;
    outer_next_a_r <= !end_a_3_r && (outer_a_3_r || i_outer);
    outer_next_b_r <= !end_b_3_r && (outer_b_3_r || i_outer);
  end

  // LAG LIMIT
  localparam int LAG_LIMIT_W = LAG_BOUND_W + LAG_ENERGY_W - LAG_SCALE_SHIFT;
  logic [LAG_LIMIT_W-1:0] lag_limit_r;
  logic signed [LAG_SUM_W-1:0] lag_bias_4_r;
  logic lag_rise_r;
  logic surge_r;

  always_ff @(posedge i_clk) begin
    lag_limit_r  <= lag_bound_r * (lag_energy_r >> LAG_SCALE_SHIFT);
    lag_bias_4_r <= lag_bias_r;
    lag_rise_r   <= lag_rise_3_r;
    surge_r      <= surge_3_r;
  end

  // COMPARE
  // The limit is below 2^24, so it is compared at the sum's width with a sign bit.
  logic signed [BIAS_SUM_W-1:0] limit_a;
  logic signed [BIAS_SUM_W-1:0] limit_b;
  logic signed [BIAS_SUM_W-1:0] part_limit_a;
  logic signed [BIAS_SUM_W-1:0] part_limit_b;
  logic turn_a_r;
  logic turn_b_r;
  logic part_a_r;
  logic part_b_r;
  logic rise_a_r;
  logic rise_b_r;
  logic jump_a_r;
  logic jump_b_r;
  logic level_a_r;
  logic level_b_r;
  logic end_a_5_r;
  logic end_b_5_r;
  logic signed [LAG_SUM_W-1:0] lag_limit;
  logic lag_r;

  assign lag_limit = LAG_SUM_W'(lag_limit_r);

  always_ff @(posedge i_clk) begin
    lag_r <= surge_r || (lag_rise_r && (lag_bias_4_r > lag_limit || lag_bias_4_r + lag_limit < 0));
  end

  assign limit_a = BIAS_SUM_W'(limit_a_r);
  assign limit_b = BIAS_SUM_W'(limit_b_r);
  assign part_limit_a = BIAS_SUM_W'(limit_a_r >> PART_SHIFT);
  assign part_limit_b = BIAS_SUM_W'(limit_b_r >> PART_SHIFT);

  always_ff @(posedge i_clk) begin
    turn_a_r  <= bias_a_4_r > limit_a || bias_a_4_r + limit_a < 0;
    turn_b_r  <= bias_b_4_r > limit_b || bias_b_4_r + limit_b < 0;
    part_a_r  <= bias_a_4_r > part_limit_a || bias_a_4_r + part_limit_a < 0;
    part_b_r  <= bias_b_4_r > part_limit_b || bias_b_4_r + part_limit_b < 0;
    jump_a_r  <= ACC_W'(power_a_r) > jump_limit_4_r;
    jump_b_r  <= ACC_W'(power_b_r) > jump_limit_4_r;
    rise_a_r  <= ACC_W'(power_a_r) > rise_limit_4_r;
    rise_b_r  <= ACC_W'(power_b_r) > rise_limit_4_r;
    level_a_r <= low_a_r || high_a_r || (need_outer_4_r && !outer_a_4_r);
    level_b_r <= low_b_r || high_b_r || (need_outer_4_r && !outer_b_4_r);
    end_a_5_r <= end_a_4_r;
    end_b_5_r <= end_b_4_r;
  end

  // FLAG
  logic locked_5;
  logic track_5;
  logic window_6_r;
  logic lag_6_r;
  logic drift_7_r;

  sdm_delay #(
      .WIDTH(1),
      .DEPTH(3)
  ) u_locked_delay (
      .i_clk (i_clk),
      .i_data(i_locked),
      .o_data(locked_5)
  );

  assign track_5 = i_state == ST_TRACK;

  always_ff @(posedge i_clk) begin
    window_6_r <= track_5 && locked_5 &&
        ((end_a_5_r && (turn_a_r || jump_a_r || level_a_r || (part_a_r && rise_a_r))) ||
         (end_b_5_r && (turn_b_r || jump_b_r || level_b_r || (part_b_r && rise_b_r))));
    lag_6_r <= track_5 && locked_5 && lag_r;
    drift_7_r <= window_6_r || lag_6_r;
    o_drift <= drift_7_r;
  end

  // WINDOWS AT A + 8
  sdm_delay #(
      .WIDTH(2 * BIAS_SUM_W + 2 * ENERGY_W + 2),
      .DEPTH(4)
  ) u_window_delay (
      .i_clk(i_clk),
      .i_data({
        bias_next_a_r,
        bias_next_b_r,
        energy_next_a_r,
        energy_next_b_r,
        outer_next_a_r,
        outer_next_b_r
      }),
      .o_data({o_bias_a, o_bias_b, o_energy_a, o_energy_b, o_outer_a, o_outer_b})
  );

  sdm_delay #(
      .WIDTH(LAG_SUM_W + LAG_ENERGY_W),
      .DEPTH(5)
  ) u_lag_delay (
      .i_clk (i_clk),
      .i_data({lag_bias_r, lag_energy_r}),
      .o_data({o_lag_bias, o_lag_energy})
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  windows_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(end_a_3_r && end_b_3_r));
  drift_at_window_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_6_r |-> $past(
      end_a_5_r || end_b_5_r
  ));
`endif

endmodule
