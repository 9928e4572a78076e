// Error power and outer decision of every job, its two averages and the MER of the short one.
module sdm_monitor_average
  import sdm_pkg::*;
  import sdm_monitor_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // slicer decision and error, and the job's modulation, at A
    input  logic signed [  DEC_W-1:0] i_dec_i,
    input  logic signed [  DEC_W-1:0] i_dec_q,
    input  logic signed [  ERR_W-1:0] i_err_i,
    input  logic signed [  ERR_W-1:0] i_err_q,
    input  mod_e                      i_modulation,
    // context, at A + 2
    input  logic        [  ACC_W-1:0] i_mer_avg,
    input  logic        [  ACC_W-1:0] i_long_avg,
    input  logic                      i_locked,
    // job state, at A + 5
    input  state_e                    i_state,
    // error power and outer decision, at A + 3
    output logic        [POWER_W-1:0] o_power,
    output logic                      o_outer,
    // new averages, at A + 6
    output logic        [  ACC_W-1:0] o_mer_avg,
    output logic        [  ACC_W-1:0] o_long_avg,
    // MER, at A + 10
    output logic        [  MER_W-1:0] o_mer
);

  // ERROR POWER AND OUTER DECISION
  // An error of 2^(NARROW_W - 1) or more in either part saturates the power, so the squarers
  // take NARROW_W bits and a flag forces the saturation. Each square is cut at CUT into a
  // signed high and an unsigned low half, h^2 2^(2 CUT) + h l 2^(CUT + 1) + l^2, whose three
  // small products take the error straight from the slicer's output register. The first and
  // the last do not overlap, so the next stage places them side by side and adds the middle one.
  localparam logic [POWER_W-1:0] POWER_MAX = '1;
  localparam int NARROW_W = (POWER_W + 1) / 2 + 1;
  localparam int CUT = NARROW_W / 2;  // low half width
  localparam int HIGH_W = NARROW_W - CUT;
  localparam int SQUARE_W = 2 * NARROW_W;  // signed, holds 2^(2 NARROW_W - 2)
  localparam int MIDDLE_W = HIGH_W + CUT + 1;

  typedef struct packed {
    logic [2*HIGH_W-2:0]        high;    // h^2, at most 2^(2 HIGH_W - 2)
    logic signed [MIDDLE_W-1:0] middle;  // h l
    logic [2*CUT-1:0]           low;     // l^2
  } square_parts_t;

  function automatic logic out_of_range(logic [ERR_W-NARROW_W:0] top);
    return top != '0 && top != '1;
  endfunction

  function automatic square_parts_t parts(logic signed [NARROW_W-1:0] error);
    logic signed [HIGH_W-1:0] high;
    logic [CUT-1:0] low;
    square_parts_t result;
    high = error[NARROW_W-1:CUT];
    low = error[CUT-1:0];
    result.high = (2 * HIGH_W - 1)'($unsigned((2 * HIGH_W)'(high) * (2 * HIGH_W)'(high)));
    result.middle = MIDDLE_W'(high) * $signed({1'b0, low});
    result.low = (2 * CUT)'(low) * (2 * CUT)'(low);
    return result;
  endfunction

  function automatic logic signed [SQUARE_W-1:0] square_of(square_parts_t value);
    return $signed(SQUARE_W'({value.high, value.low})) + (SQUARE_W'(value.middle) <<< (CUT + 1));
  endfunction

  logic [ERR_W-NARROW_W:0] top_i;  // down to the narrow sign bit
  logic [ERR_W-NARROW_W:0] top_q;
  logic signed [DEC_W-1:0] outer_pos;
  logic signed [DEC_W-1:0] outer_neg;

  assign outer_pos = DEC_W'(outer_level(i_modulation));
  assign outer_neg = -outer_pos;
  assign top_i = i_err_i[ERR_W-1:NARROW_W-1];
  assign top_q = i_err_q[ERR_W-1:NARROW_W-1];

  // Square parts
  square_parts_t parts_i_r;
  square_parts_t parts_q_r;
  logic big_1_r;
  logic outer_1_r;

  always_ff @(posedge i_clk) begin
    parts_i_r <= parts(i_err_i[NARROW_W-1:0]);
    parts_q_r <= parts(i_err_q[NARROW_W-1:0]);
    big_1_r <= out_of_range(top_i) || out_of_range(top_q);
    outer_1_r <= i_dec_i == outer_pos || i_dec_i == outer_neg ||
        i_dec_q == outer_pos || i_dec_q == outer_neg;
  end

  // Squares
  logic signed [SQUARE_W-1:0] square_i_r;
  logic signed [SQUARE_W-1:0] square_q_r;
  logic big_2_r;
  logic outer_2_r;

  always_ff @(posedge i_clk) begin
    square_i_r <= square_of(parts_i_r);
    square_q_r <= square_of(parts_q_r);
    big_2_r    <= big_1_r;
    outer_2_r  <= outer_1_r;
  end

  // Power
  logic [SQUARE_W:0] power_sum;

  assign power_sum = {1'b0, $unsigned(square_i_r)} + {1'b0, $unsigned(square_q_r)};

  always_ff @(posedge i_clk) begin
    if (big_2_r || power_sum > (SQUARE_W + 1)'(POWER_MAX)) o_power <= POWER_MAX;
    else o_power <= POWER_W'(power_sum);
    o_outer <= outer_2_r;
  end

  // MODULATION AT A + 5
  logic [$bits(mod_e)-1:0] modulation_5;

  sdm_delay #(
      .WIDTH($bits(mod_e)),
      .DEPTH(5)
  ) u_modulation_delay (
      .i_clk (i_clk),
      .i_data(i_modulation),
      .o_data(modulation_5)
  );

  // DECAY
  logic [ACC_W-1:0] mer_keep_r;
  logic [ACC_W-1:0] long_keep_r;
  logic [ACC_W-1:0] clip_r;

  always_ff @(posedge i_clk) begin
    mer_keep_r <= i_mer_avg - (i_mer_avg >> MER_SHIFT);
    long_keep_r <= i_long_avg - (i_long_avg >> LONG_SHIFT);
    clip_r <= i_long_avg >> CLIP_SHIFT;
  end

  // ADD THE POWER
  logic [ACC_W-1:0] mer_new_r;
  logic [ACC_W-1:0] clipped_r;
  logic [ACC_W-1:0] long_keep_4_r;

  always_ff @(posedge i_clk) begin
    mer_new_r <= mer_keep_r + ACC_W'(o_power);
    clipped_r <= ACC_W'(o_power) < clip_r ? ACC_W'(o_power) : clip_r;
    long_keep_4_r <= long_keep_r;
  end

  // BIAS, SATURATE AND COPY
  localparam logic [ACC_W-1:0] MER_BIAS = ACC_W'(2 ** (MER_SHIFT - 1));
  localparam logic [ACC_W-1:0] COPY_LIMIT = ACC_W'(2 ** (ACC_W - LONG_COPY_SHIFT));
  logic [  ACC_W:0] long_sum;
  logic [ACC_W-1:0] power_avg_r;
  logic [ACC_W-1:0] long_track_r;
  logic [ACC_W-1:0] long_copy_r;
  logic [ACC_W-1:0] mer_avg_5_r;

  assign long_sum = {1'b0, long_keep_4_r} + {1'b0, clipped_r};

  always_ff @(posedge i_clk) begin
    power_avg_r  <= mer_new_r > MER_BIAS ? mer_new_r - MER_BIAS : '0;
    long_track_r <= long_sum[ACC_W] ? '1 : long_sum[ACC_W-1:0];
    long_copy_r  <= mer_new_r >= COPY_LIMIT ? '1 : mer_new_r << LONG_COPY_SHIFT;
    mer_avg_5_r  <= mer_new_r;
  end

  // LONG AVERAGE OF THE JOB STATE
  // The long average restarts from the MER average until the lock is qualified, because the
  // equalizer is still converging when TRACK is entered and would leave it several times high.
  logic locked_3_r;
  logic locked_4_r;
  logic locked_5_r;

  always_ff @(posedge i_clk) begin
    locked_3_r <= i_locked;
    locked_4_r <= locked_3_r;
    locked_5_r <= locked_4_r;
  end

  always_ff @(posedge i_clk) begin
    o_mer_avg  <= mer_avg_5_r;
    o_long_avg <= i_state == ST_TRACK && locked_5_r ? long_track_r : long_copy_r;
  end

  // MER
  sdm_monitor_log u_log (
      .i_clk       (i_clk),
      .i_power     (power_avg_r),
      .i_modulation(mod_e'(modulation_5)),
      .o_mer       (o_mer)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic [POWER_W-1:0] full_power(logic signed [ERR_W-1:0] error_i,
                                                    logic signed [ERR_W-1:0] error_q);
    logic signed [2*ERR_W+1:0] wide_i;
    logic signed [2*ERR_W+1:0] wide_q;
    logic signed [2*ERR_W+1:0] sum;
    wide_i = (2 * ERR_W + 2)'(error_i);
    wide_q = (2 * ERR_W + 2)'(error_q);
    sum = wide_i * wide_i + wide_q * wide_q;
    return sum > (2 * ERR_W + 2)'(POWER_MAX) ? POWER_MAX : POWER_W'(sum);
  endfunction

  power_full_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_power == full_power(
      $past(i_err_i, 3), $past(i_err_q, 3)
  ));

  // The decay leaves room for a full-scale power, so the sum never wraps.
  mer_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mer_new_r >= $past(mer_keep_r));
`endif

endmodule
