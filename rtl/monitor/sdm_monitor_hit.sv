// Fast phase-hit detectors of the monitor unit on two windows half a window apart, the burst detector and the single-symbol test.
module sdm_monitor_hit
  import sdm_pkg::*;
  import sdm_monitor_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // context, at A + 2
    input  logic        [HIT_PHASE_W-1:0] i_job_phase,       // job count modulo the window
    input  logic                          i_locked,
    input  logic        [      ACC_W-1:0] i_long_avg,
    input  logic        [  HIT_SUM_W-1:0] i_sum_a,
    input  logic        [  HIT_SUM_W-1:0] i_sum_b,
    input  logic        [HIT_COUNT_W-1:0] i_big_a,
    input  logic        [HIT_COUNT_W-1:0] i_big_b,
    input  logic signed [ QUAD_SUM_W-1:0] i_quad_a,
    input  logic signed [ QUAD_SUM_W-1:0] i_quad_b,
    input  logic        [      ACC_W-1:0] i_mer_avg,
    input  logic        [      ACC_W-1:0] i_burst_ref,
    input  logic        [     GEAR_W-1:0] i_gear,
    input  logic        [    POWER_W-1:0] i_previous_power,
    input  logic        [    POWER_W-1:0] i_earlier_power,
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
    output logic        [      ACC_W-1:0] o_burst_ref,
    output logic        [    POWER_W-1:0] o_previous_power,
    output logic        [    POWER_W-1:0] o_earlier_power,
    output logic                          o_loud_last,
    output logic                          o_phase_hit,
    output logic                          o_burst,
    output logic                          o_single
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

  // RATIO PRODUCTS
  // Each product is formed on the two halves of its average in the input
  // stage and summed a cycle later, because an 8 x 32 multiply and its 40-bit
  // final add do not fit one stage.
  localparam int PRODUCTS = 2;
  localparam int LONG = 0;  // ratio x long average, for the window threshold
  localparam int BURST = 1;  // ratio x burst reference, for the burst limit
  localparam int HALF_W = ACC_W / 2;
  localparam int PART_W = 8 + HALF_W;
  logic [PRODUCTS-1:0][ACC_W-1:0] average;
  logic [PRODUCTS-1:0][PART_W-1:0] part_low_r;  // ratio x average bits 15:0
  logic [PRODUCTS-1:0][PART_W-1:0] part_high_r;  // ratio x average bits 31:16
  logic [PRODUCTS-1:0][HIT_PRODUCT_W-1:0] product_r;

  assign average[LONG]  = i_long_avg;
  assign average[BURST] = i_burst_ref;

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < PRODUCTS; index++) begin
      part_low_r[index]  <= i_ratio * average[index][HALF_W-1:0];
      part_high_r[index] <= i_ratio * average[index][ACC_W-1:HALF_W];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < PRODUCTS; index++) begin
      product_r[index] <= {part_high_r[index], HALF_W'(0)} + HIT_PRODUCT_W'(part_low_r[index]);
    end
  end

  // ADD THE POWER
  logic [7:0] ratio_r;
  logic [7:0] ratio_4_r;
  logic [HIT_SUM_W-1:0] sum_a_r;
  logic [HIT_SUM_W-1:0] sum_b_r;
  logic big_r;

  always_ff @(posedge i_clk) begin
    ratio_r <= i_ratio;
  end

  always_ff @(posedge i_clk) begin
    ratio_4_r <= ratio_r;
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
  assign threshold = HIT_SUM_W'(product_r[LONG] >> HIT_RATIO_SHIFT);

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

  // BURST DETECTOR
  // A quarter turn leaves the fourth-power sum locked, so this test has no veto.
  localparam int BURST_SUM_W = POWER_W + 2;
  localparam logic [ACC_W-1:0] COPY_LIMIT = ACC_W'(2 ** (ACC_W - BURST_COPY_SHIFT));
  logic [  ACC_W-1:0] burst_ref_3_r;
  logic [  ACC_W-1:0] burst_drop_r;
  logic [  ACC_W-1:0] burst_clip_r;
  logic [  ACC_W-1:0] burst_copy_r;
  logic [  POWER_W:0] pair_r;
  logic [  ACC_W-1:0] earlier_up_r;
  logic [POWER_W-1:0] previous_3_r;
  logic               low_gear_3_r;
  logic [        3:0] burst_shift;

  // The reference shift is min(5 + g, 8). Both operands of the clip take the input's gear
  // shift here, which leaves no variable shift ahead of the compare or the add.
  assign burst_shift = i_gear < GEAR_W'(BURST_SHIFT - GEAR_BASE_SHIFT) ?
      4'(GEAR_BASE_SHIFT) + 4'(i_gear) : 4'(BURST_SHIFT);

  always_ff @(posedge i_clk) begin
    burst_ref_3_r <= i_burst_ref;
    burst_drop_r <= i_burst_ref >> burst_shift;
    burst_clip_r <= (i_burst_ref >> BURST_CLIP_SHIFT) << (4'(BURST_SHIFT) - burst_shift);
    burst_copy_r <= i_mer_avg >= COPY_LIMIT ? '1 : i_mer_avg << BURST_COPY_SHIFT;
    pair_r <= {1'b0, i_previous_power} + {1'b0, i_earlier_power};
    earlier_up_r <= ACC_W'(i_earlier_power) << (4'(BURST_SHIFT) - burst_shift);
    previous_3_r <= i_previous_power;
    low_gear_3_r <= i_gear < GEAR_W'(BURST_LIMIT_GEAR);
  end

  // Window sum and leaving power
  logic [      ACC_W-1:0] leaving_r;
  logic [      ACC_W-1:0] burst_keep_4_r;
  logic [      ACC_W-1:0] burst_copy_4_r;
  logic [BURST_SUM_W-1:0] burst_sum_r;
  logic [    POWER_W-1:0] power_4_r;
  logic [    POWER_W-1:0] previous_4_r;
  logic                   low_gear_4_r;

  always_ff @(posedge i_clk) begin
    leaving_r <= earlier_up_r < burst_clip_r ? earlier_up_r : burst_clip_r;
    burst_keep_4_r <= burst_ref_3_r - burst_drop_r;
    burst_copy_4_r <= burst_copy_r;
    burst_sum_r <= BURST_SUM_W'(pair_r) + BURST_SUM_W'(i_power);
    power_4_r <= i_power;
    previous_4_r <= previous_3_r;
    low_gear_4_r <= low_gear_3_r;
  end

  // Limit and new reference
  // The limit is (P >> 9) + (P >> 10) for the product P of ratio and reference, and the second
  // term is masked below BURST_LIMIT_GEAR. Masking the addend keeps the select ahead of the add.
  logic [ACC_W:0] burst_track_sum;
  logic [ACC_W-1:0] burst_limit_half;
  logic [ACC_W-1:0] burst_limit_r;
  logic [ACC_W-1:0] burst_track_r;
  logic [ACC_W-1:0] burst_copy_5_r;
  logic [BURST_SUM_W-1:0] burst_sum_5_r;
  logic ratio_5_r;

  assign burst_track_sum  = {1'b0, burst_keep_4_r} + {1'b0, leaving_r};
  assign burst_limit_half = low_gear_4_r ? '0 : ACC_W'(product_r[BURST] >> BURST_LIMIT_SHIFT);

  always_ff @(posedge i_clk) begin
    burst_limit_r <= ACC_W'(product_r[BURST] >> (BURST_LIMIT_SHIFT - 1)) + burst_limit_half;
    burst_track_r <= burst_track_sum[ACC_W] ? '1 : burst_track_sum[ACC_W-1:0];
    burst_copy_5_r <= burst_copy_4_r;
    burst_sum_5_r <= burst_sum_r;
    ratio_5_r <= ratio_4_r != '0;
  end

  // Compare on the job state
  logic burst_6_r;
  logic [ACC_W-1:0] burst_ref_6_r;

  always_ff @(posedge i_clk) begin
    burst_6_r <= track_5 && locked_5 && ratio_5_r && ACC_W'(burst_sum_5_r) > burst_limit_r;
    burst_ref_6_r <= track_5 && locked_5 ? burst_track_r : burst_copy_5_r;
  end

  sdm_delay #(
      .WIDTH(1 + ACC_W),
      .DEPTH(2)
  ) u_burst_delay (
      .i_clk (i_clk),
      .i_data({burst_6_r, burst_ref_6_r}),
      .o_data({o_burst, o_burst_ref})
  );

  sdm_delay #(
      .WIDTH(2 * POWER_W),
      .DEPTH(4)
  ) u_power_delay (
      .i_clk (i_clk),
      .i_data({power_4_r, previous_4_r}),
      .o_data({o_previous_power, o_earlier_power})
  );

  // SINGLE-SYMBOL TEST
  // Like the burst detector it has no veto. It compares against the long-term average, which
  // the burst reference does not follow once a hit has raised the error power.
  logic [ACC_W-1:0] single_limit_r;
  logic [ACC_W-1:0] pair_limit_r;
  logic loud_last_3_r;
  logic single_4_r;
  logic loud_4_r;
  logic loud_last_4_r;
  logic single_5_r;
  logic single_6_r;

  always_ff @(posedge i_clk) begin
    single_limit_r <= i_long_avg >> SINGLE_SHIFT;
    pair_limit_r <= i_long_avg >> PAIR_SHIFT;
    loud_last_3_r <= i_loud_last;
    single_4_r <= ACC_W'(i_power) > single_limit_r;
    loud_4_r <= ACC_W'(i_power) > pair_limit_r;
    loud_last_4_r <= loud_last_3_r;
    single_5_r <= single_4_r || (loud_4_r && loud_last_4_r);
    single_6_r <= track_5 && locked_5 && single_5_r;
  end

  sdm_delay #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_single_delay (
      .i_clk (i_clk),
      .i_data(single_6_r),
      .o_data(o_single)
  );

  sdm_delay #(
      .WIDTH(1),
      .DEPTH(4)
  ) u_loud_delay (
      .i_clk (i_clk),
      .i_data(loud_4_r),
      .o_data(o_loud_last)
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
  burst_in_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_6_r |-> $past(
      track_5 && locked_5 && ratio_5_r
  ));
  burst_ref_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_track_r >= $past(burst_keep_4_r));
  single_in_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) single_6_r |-> $past(
      track_5 && locked_5
  ));
  single_is_loud :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) single_4_r |-> loud_4_r);
  hit_at_window_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_phase_hit |-> $past(
      end_a_7_r || end_b_7_r
  ));

  // Limit against the gear read for the job
  logic [GEAR_W-1:0] gear_3_r;
  logic [GEAR_W-1:0] gear_4_r;
  logic [GEAR_W-1:0] gear_5_r;
  logic [ ACC_W-1:0] limit_single_5_r;
  logic [ ACC_W-1:0] limit_half_5_r;

  always_ff @(posedge i_clk) begin
    gear_3_r <= i_gear;
    gear_4_r <= gear_3_r;
    gear_5_r <= gear_4_r;
    limit_single_5_r <= ACC_W'(product_r[BURST] >> (BURST_LIMIT_SHIFT - 1));
    limit_half_5_r <= ACC_W'(product_r[BURST] >> BURST_LIMIT_SHIFT);
  end

  burst_limit_low_gear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gear_5_r < GEAR_W'(BURST_LIMIT_GEAR) |-> burst_limit_r == limit_single_5_r);
  burst_limit_two_terms :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gear_5_r >= GEAR_W'(BURST_LIMIT_GEAR)
      |-> {1'b0, burst_limit_r} == {1'b0, limit_single_5_r} + {1'b0, limit_half_5_r});
`endif

endmodule
