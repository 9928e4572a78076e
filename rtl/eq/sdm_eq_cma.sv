// Constant-modulus error of the on-time FFE output.
module sdm_eq_cma
  import sdm_pkg::*;
  import sdm_eq_pkg::*;
(
    input  logic  i_clk,
    // cycle T, y from a register
    input  cplx_t i_y,
    input  mod_e  i_modulation,
    // cycle T + 8
    output cplx_t o_error
);

  localparam int POWER_W = 2 * DATA_W;  // unsigned
  localparam int DIFF_W = POWER_W + 2;
  localparam int CUT = DATA_W / 2;  // every product is split at the middle of one operand
  localparam int HIGH_W = 2 * DATA_W - CUT;
  localparam int LOW_W = DATA_W + CUT + 1;
  localparam int PART_SUM_W = LOW_W + 1;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [HIGH_W-1:0] high_t;
  typedef logic signed [LOW_W-1:0] low_t;
  typedef logic signed [PART_SUM_W-1:0] part_sum_t;

  function automatic logic signed [DATA_W-1:0] sat_data(diff_t value);
    logic signed [DATA_W-1:0] limited;
    if (value > DIFF_W'((2 ** (DATA_W - 1)) - 1)) limited = {1'b0, {(DATA_W - 1) {1'b1}}};
    else if (value < -DIFF_W'(2 ** (DATA_W - 1))) limited = {1'b1, {(DATA_W - 1) {1'b0}}};
    else limited = value[DATA_W-1:0];
    return limited;
  endfunction

  function automatic high_t high(logic signed [DATA_W-1:0] left,
                                 logic signed [DATA_W-CUT-1:0] right_high);
    return HIGH_W'(left) * HIGH_W'(right_high);
  endfunction

  function automatic low_t low(logic signed [DATA_W-1:0] left, logic [CUT-1:0] right_low);
    return LOW_W'(left) * LOW_W'($signed({1'b0, right_low}));
  endfunction

  // Y DELAY TO THE SECOND MULTIPLY
  cplx_t y_r[5];

  always_ff @(posedge i_clk) begin
    y_r[0] <= i_y;
    for (int stage = 1; stage < 5; stage++) y_r[stage] <= y_r[stage-1];
  end

  // SQUARE PARTS AND TABLE
  high_t square_re_high_r;
  low_t square_re_low_r;
  high_t square_im_high_r;
  low_t square_im_low_r;
  logic [31:0] modulus_r;
  logic [3:0] shift_1_r;

  always_ff @(posedge i_clk) begin
    square_re_high_r <= high(i_y.i, i_y.i[DATA_W-1:CUT]);
    square_re_low_r <= low(i_y.i, i_y.i[CUT-1:0]);
    square_im_high_r <= high(i_y.q, i_y.q[DATA_W-1:CUT]);
    square_im_low_r <= low(i_y.q, i_y.q[CUT-1:0]);
    modulus_r <= cma_modulus_rounded(i_modulation);
    shift_1_r <= cma_shift(i_modulation);
  end

  // PART SUMS
  diff_t power_high_r;
  part_sum_t power_low_r;
  logic [31:0] modulus_2_r;
  logic [3:0] shift_2_r;

  always_ff @(posedge i_clk) begin
    power_high_r <= DIFF_W'(square_re_high_r) + DIFF_W'(square_im_high_r);
    power_low_r <= PART_SUM_W'(square_re_low_r) + PART_SUM_W'(square_im_low_r);
    modulus_2_r <= modulus_r;
    shift_2_r <= shift_1_r;
  end

  // POWER
  diff_t power_r;
  logic [31:0] modulus_3_r;
  logic [3:0] shift_3_r;

  always_ff @(posedge i_clk) begin
    power_r <= (power_high_r <<< CUT) + DIFF_W'(power_low_r);
    modulus_3_r <= modulus_2_r;
    shift_3_r <= shift_2_r;
  end

  // DISTANCE FROM THE MODULUS, ROUNDING HALF INCLUDED
  diff_t diff_round_r;
  logic [3:0] shift_4_r;

  always_ff @(posedge i_clk) begin
    diff_round_r <= power_r - diff_t'({2'b00, modulus_3_r});
    shift_4_r <= shift_3_r;
  end

  // MODULUS ERROR
  logic signed [DATA_W-1:0] scale_r;

  always_ff @(posedge i_clk) begin
    scale_r <= sat_data(diff_round_r >>> shift_4_r);
  end

  // ERROR
  cplx_t scale;

  assign scale.i = scale_r;
  assign scale.q = scale_r;

  sdm_eq_error_product u_product (
      .i_clk  (i_clk),
      .i_value(y_r[4]),
      .i_scale(scale),
      .o_error(o_error)
  );

endmodule
