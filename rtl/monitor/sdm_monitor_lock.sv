// Fourth-power lock detector of the monitor unit and its lock window verdict.
module sdm_monitor_lock
  import sdm_pkg::*;
  import sdm_monitor_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // slicer decision and error, at A
    input  logic signed [      DEC_W-1:0] i_dec_i,
    input  logic signed [      DEC_W-1:0] i_dec_q,
    input  logic signed [      ERR_W-1:0] i_err_i,
    input  logic signed [      ERR_W-1:0] i_err_q,
    // context, at A + 2
    input  logic        [JOB_COUNT_W-1:0] i_job_count,
    input  logic signed [ QUAD_SUM_W-1:0] i_quad_sum,
    input  logic                          i_quad_mixed,
    // job settings, at A + 2
    input  mod_e                          i_modulation,
    // job settings, at A + 6
    input  state_e                        i_state,
    // fourth power for the phase-hit detectors, at A + 6
    output logic signed [   2*QUAD_W-1:0] o_quad,
    // new context and verdict, at A + 8
    output logic signed [ QUAD_SUM_W-1:0] o_quad_sum,
    output logic                          o_quad_mixed,
    output logic                          o_pass,
    output logic                          o_fail,
    output logic                          o_false
);

  // MODULATION AND CONTEXT
  mod_e modulation_at[3:6];
  logic signed [QUAD_SUM_W-1:0] quad_sum_6;
  logic quad_mixed_6;

  always_ff @(posedge i_clk) begin
    modulation_at[3] <= i_modulation;
    for (int stage = 4; stage <= 6; stage++) begin
      modulation_at[stage] <= modulation_at[stage-1];
    end
  end

  sdm_delay #(
      .WIDTH(QUAD_SUM_W + 1),
      .DEPTH(4)
  ) u_ctx_delay (
      .i_clk (i_clk),
      .i_data({i_quad_sum, i_quad_mixed}),
      .o_data({quad_sum_6, quad_mixed_6})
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

  logic signed [2*QUAD_W-1:0] square_x_r;
  logic signed [2*QUAD_W-1:0] square_y_r;
  logic signed [2*QUAD_W-1:0] cross_r;

  always_ff @(posedge i_clk) begin
    square_x_r <= quad_x_r * quad_x_r;
    square_y_r <= quad_y_r * quad_y_r;
    cross_r <= quad_x_r * quad_y_r;
  end

  logic signed [2*QUAD_W-1:0] quad_u_r;
  logic signed [2*QUAD_W-1:0] quad_v_r;

  always_ff @(posedge i_clk) begin
    quad_u_r <= square_x_r - square_y_r;
    quad_v_r <= cross_r;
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

  logic signed [2*QUAD_W-1:0] quad_uu_r;
  logic signed [2*QUAD_W-1:0] quad_vv_r;

  always_ff @(posedge i_clk) begin
    quad_uu_r <= quad_us_r * quad_us_r;
    quad_vv_r <= quad_vs_r * quad_vs_r;
  end

  always_ff @(posedge i_clk) begin
    o_quad <= quad_uu_r - quad_vv_r;
  end

  // WINDOW END
  logic lock_end_3_r;
  logic lock_end_7;

  always_ff @(posedge i_clk) begin
    lock_end_3_r <= cross_window(i_modulation) ? &i_job_count[LOCK_LONG-1:0] :
        &i_job_count[LOCK_SHORT-1:0];
  end

  sdm_delay #(
      .WIDTH(1),
      .DEPTH(4)
  ) u_end_delay (
      .i_clk (i_clk),
      .i_data(lock_end_3_r),
      .o_data(lock_end_7)
  );

  // LOCK WINDOW
  logic signed [QUAD_SUM_W-1:0] quad_term;
  logic quad_mixed;
  logic signed [QUAD_SUM_W-1:0] half_r;
  logic signed [QUAD_SUM_W-1:0] neg_half_r;
  logic signed [QUAD_SUM_W-1:0] quad_sum_7_r;
  logic quad_mixed_7_r;

  assign quad_term  = cross_window(modulation_at[6]) ? o_quad >>> LOCK_LONG : o_quad >>> LOCK_SHORT;
  assign quad_mixed = quad_mixed_6 || !(i_state == ST_NARROW || i_state == ST_TRACK);

  always_ff @(posedge i_clk) begin
    half_r <= $signed(quad_half(modulation_at[6]));
    neg_half_r <= -$signed(quad_half(modulation_at[6]));
    quad_sum_7_r <= quad_sum_6 + quad_term;
    quad_mixed_7_r <= quad_mixed;
  end

  // LOCK VERDICT
  logic lock_clean;
  logic lock_below;
  logic lock_above;

  assign lock_clean = lock_end_7 && !quad_mixed_7_r;
  assign lock_below = quad_sum_7_r <= neg_half_r;
  assign lock_above = quad_sum_7_r >= half_r;

  always_ff @(posedge i_clk) begin
    o_pass <= lock_clean && lock_below;
    o_fail <= lock_clean && !lock_below;
    o_false <= lock_clean && lock_above;
    o_quad_sum <= lock_end_7 ? '0 : quad_sum_7_r;
    o_quad_mixed <= lock_end_7 ? 1'b0 : quad_mixed_7_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  verdict_one_of :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_pass && o_fail));
  false_lock_fails :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_false |-> o_fail);
`endif

endmodule
