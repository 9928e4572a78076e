// Fourth-power lock detector of the monitor unit and its lock window verdict.
module sdm_monitor_lock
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
    // context, at A + 2
    input  logic        [LOCK_COUNT_W-1:0] i_lock_jobs,
    input  logic signed [  QUAD_SUM_W-1:0] i_quad_sum,
    // job settings, at A + 2
    input  mod_e                           i_modulation,
    // job settings, at A + 6
    input  state_e                         i_state,
    // fourth power for the phase-hit detectors, at A + 6
    output logic signed [    2*QUAD_W-1:0] o_quad,
    // new context and verdict, at A + 8
    output logic signed [  QUAD_SUM_W-1:0] o_quad_sum,
    output logic        [LOCK_COUNT_W-1:0] o_lock_jobs,
    output logic                           o_pass,
    output logic                           o_fail,
    output logic                           o_false
);

  // MODULATION AND CONTEXT
  mod_e modulation_at[3:6];
  logic signed [QUAD_SUM_W-1:0] quad_sum_6;

  always_ff @(posedge i_clk) begin
    modulation_at[3] <= i_modulation;
    for (int stage = 4; stage <= 6; stage++) begin
      modulation_at[stage] <= modulation_at[stage-1];
    end
  end

  sdm_delay #(
      .WIDTH(QUAD_SUM_W),
      .DEPTH(4)
  ) u_ctx_delay (
      .i_clk (i_clk),
      .i_data(i_quad_sum),
      .o_data(quad_sum_6)
  );

  // FOURTH POWER OF THE SYMBOL
  localparam logic signed [QUAD_W-1:0] QUAD_MAX = {1'b0, {(QUAD_W - 1) {1'b1}}};
  localparam logic signed [QUAD_W-1:0] QUAD_MIN = {1'b1, {(QUAD_W - 1) {1'b0}}};
  logic signed [  QUAD_W:0] symbol_i;
  logic signed [  QUAD_W:0] symbol_q;
  logic signed [QUAD_W-1:0] quad_x_r;
  logic signed [QUAD_W-1:0] quad_y_r;

  function automatic logic signed [QUAD_W-1:0] saturate(input logic signed [2*QUAD_W+1:0] value);
    logic signed [QUAD_W-1:0] limited;
    if (value > (2 * QUAD_W + 2)'(QUAD_MAX)) limited = QUAD_MAX;
    else if (value < (2 * QUAD_W + 2)'(QUAD_MIN)) limited = QUAD_MIN;
    else limited = value[QUAD_W-1:0];
    return limited;
  endfunction

  assign symbol_i = (QUAD_W + 1)'(i_dec_i) * (QUAD_W + 1)'(2 ** LEVEL_SHIFT) + (QUAD_W + 1)'(i_err_i);
  assign symbol_q = (QUAD_W + 1)'(i_dec_q) * (QUAD_W + 1)'(2 ** LEVEL_SHIFT) + (QUAD_W + 1)'(i_err_q);

  always_ff @(posedge i_clk) begin
    quad_x_r <= saturate((2 * QUAD_W + 2)'(symbol_i));
    quad_y_r <= saturate((2 * QUAD_W + 2)'(symbol_q));
  end

  // Square parts
  // Every square is cut at CUT into a signed high and an unsigned low half, so that
  // s^2 = h^2 2^(2 CUT) + h l 2^(CUT + 1) + l^2. The first and the last of the three small
  // products do not overlap and are placed side by side. The cross product x y is formed
  // as x times the high and the low half of y.
  localparam int CUT = QUAD_W / 2;  // low half width
  localparam int HIGH_W = QUAD_W - CUT;
  localparam int MIDDLE_W = HIGH_W + CUT + 1;
  localparam int PART_W = QUAD_W + HIGH_W;  // both cross parts fit
  localparam int PRODUCT_W = 2 * QUAD_W;

  typedef struct packed {
    logic [2*HIGH_W-2:0]        high;    // h^2, at most 2^(2 HIGH_W - 2)
    logic signed [MIDDLE_W-1:0] middle;  // h l
    logic [2*CUT-1:0]           low;     // l^2
  } square_parts_t;

  typedef struct packed {
    logic [PRODUCT_W-1:0] sum;
    logic [PRODUCT_W-1:0] carry;
  } redundant_t;

  function automatic square_parts_t square_parts(logic signed [QUAD_W-1:0] value);
    logic signed [HIGH_W-1:0] high;
    logic [CUT-1:0] low;
    square_parts_t result;
    high = value[QUAD_W-1:CUT];
    low = value[CUT-1:0];
    result.high = (2 * HIGH_W - 1)'($unsigned((2 * HIGH_W)'(high) * (2 * HIGH_W)'(high)));
    result.middle = MIDDLE_W'(high) * $signed({1'b0, low});
    result.low = (2 * CUT)'(low) * (2 * CUT)'(low);
    return result;
  endfunction

  function automatic redundant_t compress(logic [PRODUCT_W-1:0] a, logic [PRODUCT_W-1:0] b,
                                          logic [PRODUCT_W-1:0] c);
    redundant_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // Difference of two squares
  // The four terms are reduced in carry-save form ahead of the one carry-propagate add.
  // Each subtracted term enters inverted, and its +1 takes the free bit 0 of a carry word.
  function automatic logic signed [PRODUCT_W-1:0] difference(square_parts_t plus,
                                                             square_parts_t minus);
    logic [PRODUCT_W-1:0] plus_outer;
    logic [PRODUCT_W-1:0] plus_middle;
    logic [PRODUCT_W-1:0] minus_outer;
    logic [PRODUCT_W-1:0] minus_middle;
    redundant_t first;
    redundant_t second;
    plus_outer = PRODUCT_W'({plus.high, plus.low});
    plus_middle = PRODUCT_W'($signed(plus.middle)) << (CUT + 1);
    minus_outer = PRODUCT_W'({minus.high, minus.low});
    minus_middle = PRODUCT_W'($signed(minus.middle)) << (CUT + 1);
    first = compress(plus_outer, plus_middle, ~minus_outer);
    first.carry[0] = 1'b1;
    second = compress(first.sum, first.carry, ~minus_middle);
    second.carry[0] = 1'b1;
    return $signed(second.sum + second.carry);
  endfunction

  square_parts_t parts_x_r;
  square_parts_t parts_y_r;
  logic signed [PART_W-1:0] cross_high_r;
  logic signed [PART_W-1:0] cross_low_r;

  always_ff @(posedge i_clk) begin
    parts_x_r <= square_parts(quad_x_r);
    parts_y_r <= square_parts(quad_y_r);
    cross_high_r <= PART_W'(quad_x_r) * PART_W'($signed(quad_y_r[QUAD_W-1:CUT]));
    cross_low_r <= PART_W'(quad_x_r) * PART_W'($signed({1'b0, quad_y_r[CUT-1:0]}));
  end

  // Second power
  logic signed [PRODUCT_W-1:0] quad_u_r;
  logic signed [PRODUCT_W-1:0] quad_v_r;

  always_ff @(posedge i_clk) begin
    quad_u_r <= difference(parts_x_r, parts_y_r);
    quad_v_r <= (PRODUCT_W'(cross_high_r) <<< CUT) + PRODUCT_W'(cross_low_r);
  end

  // The v shift is one less, which doubles x y
  logic [3:0] quad_k;
  logic signed [QUAD_W-1:0] quad_us_r;
  logic signed [QUAD_W-1:0] quad_vs_r;

  assign quad_k = quad_shift(modulation_at[3]);

  always_ff @(posedge i_clk) begin
    quad_us_r <= saturate((2 * QUAD_W + 2)'(quad_u_r >>> quad_k));
    quad_vs_r <= saturate((2 * QUAD_W + 2)'(quad_v_r >>> (quad_k - 4'd1)));
  end

  // Fourth power
  square_parts_t parts_u_r;
  square_parts_t parts_v_r;

  always_ff @(posedge i_clk) begin
    parts_u_r <= square_parts(quad_us_r);
    parts_v_r <= square_parts(quad_vs_r);
  end

  always_ff @(posedge i_clk) begin
    o_quad <= difference(parts_u_r, parts_v_r);
  end

  // WINDOW COUNT AND END
  // The count wraps at the window of the job's modulation, so a change of modulation
  // without a restart still ends a window within 2^W jobs.
  logic long_window;
  logic [LOCK_COUNT_W-1:0] lock_jobs_3_r;
  logic lock_end_3_r;
  logic [LOCK_COUNT_W-1:0] lock_jobs_7;
  logic lock_end_7;

  assign long_window = cross_window(i_modulation);

  always_ff @(posedge i_clk) begin
    lock_jobs_3_r <= long_window ? i_lock_jobs + 1'b1 :
        LOCK_COUNT_W'(i_lock_jobs[LOCK_SHORT-1:0] + 1'b1);
    lock_end_3_r <= long_window ? &i_lock_jobs[LOCK_LONG-1:0] : &i_lock_jobs[LOCK_SHORT-1:0];
  end

  sdm_delay #(
      .WIDTH(LOCK_COUNT_W + 1),
      .DEPTH(4)
  ) u_end_delay (
      .i_clk (i_clk),
      .i_data({lock_jobs_3_r, lock_end_3_r}),
      .o_data({lock_jobs_7, lock_end_7})
  );

  // LOCK WINDOW
  logic signed [QUAD_SUM_W-1:0] quad_term;
  logic signed [QUAD_SUM_W-1:0] half_r;
  logic signed [QUAD_SUM_W-1:0] neg_half_r;
  logic signed [QUAD_SUM_W-1:0] quad_sum_7_r;
  logic counted_7_r;

  assign quad_term = cross_window(modulation_at[6]) ? o_quad >>> LOCK_LONG : o_quad >>> LOCK_SHORT;

  always_ff @(posedge i_clk) begin
    half_r <= $signed(quad_half(modulation_at[6]));
    neg_half_r <= -$signed(quad_half(modulation_at[6]));
    quad_sum_7_r <= quad_sum_6 + quad_term;
    counted_7_r <= i_state == ST_NARROW || i_state == ST_TRACK;
  end

  // LOCK VERDICT
  // A job outside NARROW and TRACK restarts the window, so every window that ends is clean.
  logic window_end;
  logic window_on;
  logic lock_below;
  logic lock_above;

  assign window_end = counted_7_r && lock_end_7;
  assign window_on  = counted_7_r && !lock_end_7;
  assign lock_below = quad_sum_7_r <= neg_half_r;
  assign lock_above = quad_sum_7_r >= half_r;

  always_ff @(posedge i_clk) begin
    o_pass <= window_end && lock_below;
    o_fail <= window_end && !lock_below;
    o_false <= window_end && lock_above;
    o_quad_sum <= window_on ? quad_sum_7_r : '0;
    o_lock_jobs <= window_on ? lock_jobs_7 : '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  verdict_one_of :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_pass && o_fail));
  false_lock_fails :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_false |-> o_fail);

  function automatic logic signed [PRODUCT_W-1:0] full_difference(logic signed [QUAD_W-1:0] plus,
                                                                  logic signed [QUAD_W-1:0] minus);
    return PRODUCT_W'(plus) * PRODUCT_W'(plus) - PRODUCT_W'(minus) * PRODUCT_W'(minus);
  endfunction

  function automatic logic signed [PRODUCT_W-1:0] full_product(logic signed [QUAD_W-1:0] a,
                                                               logic signed [QUAD_W-1:0] b);
    return PRODUCT_W'(a) * PRODUCT_W'(b);
  endfunction

  second_power_full_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quad_u_r == full_difference(
      $past(quad_x_r, 2), $past(quad_y_r, 2)
  ));

  cross_full_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quad_v_r == full_product(
      $past(quad_x_r, 2), $past(quad_y_r, 2)
  ));

  fourth_power_full_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_quad == full_difference(
      $past(quad_us_r, 2), $past(quad_vs_r, 2)
  ));
`endif

endmodule
