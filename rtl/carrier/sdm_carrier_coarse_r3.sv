// Angle of the new R1 and the lag-3T/2 frequency resolved by it.
module sdm_carrier_coarse_r3
  import sdm_pkg::*;
  import sdm_carrier_pkg::*;
(
    input  logic                      i_clk,
    input  logic signed [ CORR_W-1:0] i_r1_i,
    input  logic signed [ CORR_W-1:0] i_r1_q,
    input  logic signed [ CORR_W-1:0] i_r3_i,
    input  logic signed [ CORR_W-1:0] i_r3_q,
    output logic        [PHASE_W-1:0] o_angle,  // a, CORDIC_LATENCY cycles after the inputs
    output logic signed [PHASE_W-1:0] o_freq    // R3_FREQ, R3_LATENCY cycles after the inputs
);

  localparam int R3_READY = R3_STEPS + 1;
  localparam int THIRD_W = PHASE_W - 3;  // h, about d / 12

  if (R3_READY > CORDIC_LATENCY) begin : g_steps_check
    $error("sdm_carrier_coarse_r3: angle of R3 later than the angle of R1");
  end
  if (R3_LATENCY != CORDIC_LATENCY + 3) begin : g_latency_check
    $error("sdm_carrier_coarse_r3: R3_LATENCY does not match the pipeline");
  end

  // ANGLES
  logic [PHASE_W-1:0] angle;
  logic [PHASE_W-1:0] angle3;
  logic [PHASE_W-1:0] angle3_d;
  logic unused_fold;

  sdm_carrier_cordic u_cordic (
      .i_clk  (i_clk),
      .i_x    (i_r1_i),
      .i_y    (i_r1_q),
      .o_angle(angle)
  );

  // The fold leaves the angle of R3 unchanged in half turns, so -R3 and R3
  // give the same three candidates.
  sdm_carrier_cordic_fourth #(
      .IN_W (CORR_W),
      .STEPS(R3_STEPS)
  ) u_r3_cordic (
      .i_clk  (i_clk),
      .i_x    (i_r3_i),
      .i_y    (i_r3_q),
      .o_angle(angle3),
      .o_fold (unused_fold)
  );

  sdm_delay #(
      .WIDTH(PHASE_W),
      .DEPTH(CORDIC_LATENCY - R3_READY)
  ) u_angle3_delay (
      .i_clk (i_clk),
      .i_data(angle3),
      .o_data(angle3_d)
  );

  assign o_angle = angle;

  // CARRY-SAVE SUMS
  typedef logic [PHASE_W-1:0] word_t;

  typedef struct packed {
    word_t sum;
    word_t carry;
  } redundant_t;

  function automatic redundant_t compress(word_t a, word_t b, word_t c);
    redundant_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  function automatic word_t sum4(word_t a, word_t b, word_t c, word_t d);
    redundant_t first;
    redundant_t second;
    first  = compress(a, b, c);
    second = compress(first.sum, first.carry, d);
    return second.sum + second.carry;
  endfunction

  function automatic word_t sum5(word_t a, word_t b, word_t c, word_t d, word_t e);
    redundant_t first;
    redundant_t second;
    redundant_t third;
    first  = compress(a, b, c);
    second = compress(first.sum, first.carry, d);
    third  = compress(second.sum, second.carry, e);
    return third.sum + third.carry;
  endfunction

  // OFFSET OF THE NEAREST CANDIDATE
  // d = wrap32(angle3 - 3 a), with -3 a as two inverted terms plus 2
  word_t difference_r;
  word_t angle_1_r;

  always_ff @(posedge i_clk) begin
    difference_r <= sum4(angle3_d, ~angle, ~(angle << 1), word_t'(2));
    angle_1_r    <= angle;
  end

  // DIVISION BY 3
  // The constant floor(2^32 / 3) is taken as 0x55 here and 0x01010101 in the
  // add to a.
  logic signed [PHASE_W-1:0] difference;
  logic signed [THIRD_W-1:0] third_r;
  word_t angle_2_r;

  assign difference = $signed(difference_r);

  always_ff @(posedge i_clk) begin
    third_r <= THIRD_W'(sum4(
        word_t'(difference >>> 4),
        word_t'(difference >>> 6),
        word_t'(difference >>> 8),
        word_t'(difference >>> 10)
    ));
    angle_2_r <= angle_1_r;
  end

  // RESULT
  logic signed [PHASE_W-1:0] third;

  assign third = PHASE_W'(third_r);

  always_ff @(posedge i_clk) begin
    o_freq <= sum5(
        angle_2_r,
        word_t'(third <<< 2),
        word_t'(third >>> 6),
        word_t'(third >>> 14),
        word_t'(third >>> 22)
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The unit has no reset, so every check starts after the stages that it
  // reads have been loaded from earlier ones.
  localparam longint SHORTFALL = 57;  // largest of 3 a + d - 3 R3_FREQ

  function automatic longint signed_word(word_t value);
    return longint'($signed(value));
  endfunction

  a_difference :
  assert property (@(posedge i_clk) 1'b1 |=>
      difference_r == word_t'($past(angle3_d) - 3 * $past(angle)));
  a_third_width :
  assert property (@(posedge i_clk) 1'b1 |=>
      longint'(third_r) == (signed_word($past(difference_r)) >>> 4) +
      (signed_word($past(difference_r)) >>> 6) + (signed_word($past(difference_r)) >>> 8) +
      (signed_word($past(difference_r)) >>> 10));
  // R3_FREQ - a is d / 3 less at most 19 units, so it is the nearest candidate
  function automatic logic nearest(word_t freq, word_t angle_in, word_t offset);
    longint shortfall;
    shortfall = signed_word(offset) - 3 * signed_word(freq - angle_in);
    return shortfall >= 0 && shortfall <= SHORTFALL;
  endfunction

  a_nearest :
  assert property (@(posedge i_clk) 1'b1 |-> ##3
      nearest(o_freq, $past(angle_2_r), $past(difference_r, 2)));
`endif

endmodule
