// Fast phase-hit detectors of the monitor unit on two windows half a window apart.
module sdm_monitor_hit
  import sdm_pkg::*;
  import sdm_monitor_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // context, at A + 2
    input  logic        [HIT_PHASE_W-1:0] i_job_phase,     // job count modulo the window
    input  logic                          i_locked,
    input  logic        [      ACC_W-1:0] i_long_avg,
    input  logic        [  HIT_SUM_W-1:0] i_sum_a,
    input  logic        [  HIT_SUM_W-1:0] i_sum_b,
    input  logic        [HIT_COUNT_W-1:0] i_big_a,
    input  logic        [HIT_COUNT_W-1:0] i_big_b,
    input  logic signed [ QUAD_SUM_W-1:0] i_quad_a,
    input  logic signed [ QUAD_SUM_W-1:0] i_quad_b,
    input  logic                          i_loud_last,
    // job settings, at A + 2
    input  logic        [            7:0] i_ratio,
    // error power, outer decision and job settings, at A + 3
    input  logic        [    POWER_W-1:0] i_power,
    input  logic                          i_outer,
    input  logic        [RADIUS_SQ_W-1:0] i_square,
    // job settings, at A + 5
    input  state_e                        i_state,
    input  logic        [HIT_COUNT_W-1:0] i_outer_needed,
    // fourth power and job settings, at A + 6
    input  logic signed [   2*QUAD_W-1:0] i_quad,
    input  mod_e                          i_modulation,
    // new context and phase hit, at A + 8
    output logic        [  HIT_SUM_W-1:0] o_sum_a,
    output logic        [  HIT_SUM_W-1:0] o_sum_b,
    output logic        [HIT_COUNT_W-1:0] o_big_a,
    output logic        [HIT_COUNT_W-1:0] o_big_b,
    output logic signed [ QUAD_SUM_W-1:0] o_quad_a,
    output logic signed [ QUAD_SUM_W-1:0] o_quad_b,
    output logic                          o_loud_last,
    output logic                          o_phase_hit,
    output logic                          o_spike
);

  // CONTEXT
  logic [HIT_SUM_W-1:0] sum_a_3_r;
  logic [HIT_SUM_W-1:0] sum_b_3_r;
  logic [HIT_COUNT_W-1:0] big_a_4;
  logic [HIT_COUNT_W-1:0] big_b_4;
  logic locked_5;
  logic signed [QUAD_SUM_W-1:0] quad_a_6;
  logic signed [QUAD_SUM_W-1:0] quad_b_6;

  always_ff @(posedge i_clk) begin
    sum_a_3_r <= i_sum_a;
    sum_b_3_r <= i_sum_b;
  end

  sdm_delay #(
      .WIDTH(2 * HIT_COUNT_W),
      .DEPTH(2)
  ) u_big_delay (
      .i_clk (i_clk),
      .i_data({i_big_a, i_big_b}),
      .o_data({big_a_4, big_b_4})
  );

  sdm_delay #(
      .WIDTH(1),
      .DEPTH(3)
  ) u_locked_delay (
      .i_clk (i_clk),
      .i_data(i_locked),
      .o_data(locked_5)
  );

  sdm_delay #(
      .WIDTH(2 * QUAD_SUM_W),
      .DEPTH(4)
  ) u_quad_delay (
      .i_clk (i_clk),
      .i_data({i_quad_a, i_quad_b}),
      .o_data({quad_a_6, quad_b_6})
  );

  // WINDOW ENDS
  logic end_a_3_r;
  logic end_b_3_r;
  logic end_a_4_r;
  logic end_b_4_r;
  logic end_a_5_r;
  logic end_b_5_r;
  logic end_a_6_r;
  logic end_b_6_r;
  logic end_a_7_r;
  logic end_b_7_r;

  always_ff @(posedge i_clk) begin
    end_a_3_r <= i_job_phase == HIT_PHASE_W'(HIT_WINDOW - 1);
    end_b_3_r <= i_job_phase == HIT_PHASE_W'(HIT_WINDOW / 2 - 1);
    end_a_4_r <= end_a_3_r;
    end_b_4_r <= end_b_3_r;
    end_a_5_r <= end_a_4_r;
    end_b_5_r <= end_b_4_r;
    end_a_6_r <= end_a_5_r;
    end_b_6_r <= end_b_5_r;
    end_a_7_r <= end_a_6_r;
    end_b_7_r <= end_b_6_r;
  end

  // ADD THE POWER
  // The threshold product is formed on each half of the long average in the
  // input stage and summed a cycle later, because an 8 x 32 multiply and its
  // 40-bit final add do not fit one stage.
  localparam int HALF_W = ACC_W / 2;
  localparam int PART_W = 8 + HALF_W;
  logic [7:0] ratio_r;
  logic [PART_W-1:0] product_low_r;  // ratio x long average, bits 15:0
  logic [PART_W-1:0] product_high_r;  // ratio x long average, bits 31:16
  logic [7:0] ratio_4_r;
  logic [HIT_PRODUCT_W-1:0] product_r;
  logic [HIT_SUM_W-1:0] sum_a_r;
  logic [HIT_SUM_W-1:0] sum_b_r;
  logic big_r;

  always_ff @(posedge i_clk) begin
    ratio_r <= i_ratio;
    product_low_r <= i_ratio * i_long_avg[HALF_W-1:0];
    product_high_r <= i_ratio * i_long_avg[ACC_W-1:HALF_W];
  end

  always_ff @(posedge i_clk) begin
    ratio_4_r <= ratio_r;
    product_r <= {product_high_r, HALF_W'(0)} + HIT_PRODUCT_W'(product_low_r);
    sum_a_r <= sum_a_3_r + HIT_SUM_W'(i_power);
    sum_b_r <= sum_b_3_r + HIT_SUM_W'(i_power);
    big_r <= i_outer && i_power > i_square;
  end

  // COMPARE AND COUNT
  localparam logic [HIT_COUNT_W-1:0] BIG_MAX = '1;
  logic [HIT_SUM_W-1:0] threshold;
  logic power_a_r;
  logic power_b_r;
  logic [HIT_COUNT_W-1:0] big_a_r;
  logic [HIT_COUNT_W-1:0] big_b_r;
  logic [HIT_SUM_W-1:0] sum_a_5_r;
  logic [HIT_SUM_W-1:0] sum_b_5_r;

  // The product stays below 2^40, so the threshold fits the width of a window sum.
  assign threshold = HIT_SUM_W'(product_r >> HIT_RATIO_SHIFT);

  always_ff @(posedge i_clk) begin
    power_a_r <= ratio_4_r != '0 && sum_a_r > threshold;
    power_b_r <= ratio_4_r != '0 && sum_b_r > threshold;
    big_a_r   <= big_a_4 == BIG_MAX ? BIG_MAX : big_a_4 + HIT_COUNT_W'(big_r);
    big_b_r   <= big_b_4 == BIG_MAX ? BIG_MAX : big_b_4 + HIT_COUNT_W'(big_r);
    sum_a_5_r <= end_a_4_r ? '0 : sum_a_r;
    sum_b_5_r <= end_b_4_r ? '0 : sum_b_r;
  end

  // CANDIDATES
  logic track_5;
  logic count_a;
  logic count_b;
  logic hit_a_r;
  logic hit_b_r;
  logic [HIT_COUNT_W-1:0] big_a_6_r;
  logic [HIT_COUNT_W-1:0] big_b_6_r;

  assign track_5 = i_state == ST_TRACK;
  assign count_a = i_outer_needed != '0 && big_a_r >= i_outer_needed;
  assign count_b = i_outer_needed != '0 && big_b_r >= i_outer_needed;

  always_ff @(posedge i_clk) begin
    hit_a_r   <= track_5 && locked_5 && end_a_5_r && (power_a_r || count_a);
    hit_b_r   <= track_5 && locked_5 && end_b_5_r && (power_b_r || count_b);
    big_a_6_r <= end_a_5_r ? '0 : big_a_r;
    big_b_6_r <= end_b_5_r ? '0 : big_b_r;
  end

  // FOURTH-POWER VETO
  logic signed [QUAD_SUM_W-1:0] hit_term;
  logic signed [QUAD_SUM_W-1:0] neg_veto_r;
  logic hit_a_7_r;
  logic hit_b_7_r;
  logic signed [QUAD_SUM_W-1:0] quad_a_7_r;
  logic signed [QUAD_SUM_W-1:0] quad_b_7_r;

  assign hit_term = i_quad >>> HIT_QUAD_SHIFT;

  always_ff @(posedge i_clk) begin
    neg_veto_r <= -$signed(quad_half(i_modulation) + (quad_half(i_modulation) >> 1));
    hit_a_7_r  <= hit_a_r;
    hit_b_7_r  <= hit_b_r;
    quad_a_7_r <= quad_a_6 + hit_term;
    quad_b_7_r <= quad_b_6 + hit_term;
  end

  always_ff @(posedge i_clk) begin
    o_phase_hit <= (hit_a_7_r && quad_a_7_r > neg_veto_r) || (hit_b_7_r && quad_b_7_r > neg_veto_r);
    o_quad_a <= end_a_7_r ? '0 : quad_a_7_r;
    o_quad_b <= end_b_7_r ? '0 : quad_b_7_r;
  end

  // SPIKE TEST
  // A quarter turn leaves the fourth-power sum locked, so this test has no veto.
  logic [ACC_W-1:0] spike_limit_r;
  logic [ACC_W-1:0] pair_limit_r;
  logic loud_last_3_r;
  logic spike_4_r;
  logic loud_4_r;
  logic loud_last_4_r;
  logic spike_5_r;
  logic spike_6_r;

  always_ff @(posedge i_clk) begin
    spike_limit_r <= i_long_avg >> SPIKE_SHIFT;
    pair_limit_r <= i_long_avg >> PAIR_SHIFT;
    loud_last_3_r <= i_loud_last;
    spike_4_r <= ACC_W'(i_power) > spike_limit_r;
    loud_4_r <= ACC_W'(i_power) > pair_limit_r;
    loud_last_4_r <= loud_last_3_r;
    spike_5_r <= spike_4_r || (loud_4_r && loud_last_4_r);
    spike_6_r <= track_5 && locked_5 && spike_5_r;
  end

  sdm_delay #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_spike_delay (
      .i_clk (i_clk),
      .i_data(spike_6_r),
      .o_data(o_spike)
  );

  // WINDOWS AT A + 8
  sdm_delay #(
      .WIDTH(2 * HIT_SUM_W),
      .DEPTH(3)
  ) u_sum_delay (
      .i_clk (i_clk),
      .i_data({sum_a_5_r, sum_b_5_r}),
      .o_data({o_sum_a, o_sum_b})
  );

  sdm_delay #(
      .WIDTH(1),
      .DEPTH(4)
  ) u_loud_delay (
      .i_clk (i_clk),
      .i_data(loud_4_r),
      .o_data(o_loud_last)
  );

  sdm_delay #(
      .WIDTH(2 * HIT_COUNT_W),
      .DEPTH(2)
  ) u_big_out_delay (
      .i_clk (i_clk),
      .i_data({big_a_6_r, big_b_6_r}),
      .o_data({o_big_a, o_big_b})
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  windows_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(end_a_3_r && end_b_3_r));
  hit_at_window_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_phase_hit |-> $past(
      end_a_7_r || end_b_7_r
  ));
`endif

endmodule
