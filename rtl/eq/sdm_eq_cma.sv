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

  localparam int PART_SUM_W = DATA_LOW_W + 1;

  typedef logic signed [PART_SUM_W-1:0] part_sum_t;

  // Y DELAY TO THE SECOND MULTIPLY
  cplx_t y_r[5];

  always_ff @(posedge i_clk) begin
    y_r[0] <= i_y;
    for (int stage = 1; stage < 5; stage++) y_r[stage] <= y_r[stage-1];
  end

  // SQUARE PARTS AND TABLE
  data_high_t square_re_high_r;
  data_low_t square_re_low_r;
  data_high_t square_im_high_r;
  data_low_t square_im_low_r;
  logic [31:0] modulus_r;
  logic [3:0] shift_1_r;

  always_ff @(posedge i_clk) begin
    square_re_high_r <= split_high(i_y.i, i_y.i[DATA_W-1:DATA_CUT]);
    square_re_low_r <= split_low(i_y.i, i_y.i[DATA_CUT-1:0]);
    square_im_high_r <= split_high(i_y.q, i_y.q[DATA_W-1:DATA_CUT]);
    square_im_low_r <= split_low(i_y.q, i_y.q[DATA_CUT-1:0]);
    modulus_r <= cma_modulus_rounded(i_modulation);
    shift_1_r <= cma_shift(i_modulation);
  end

  // PART SUMS
  data_wide_t power_high_r;
  part_sum_t power_low_r;
  logic [31:0] modulus_2_r;
  logic [3:0] shift_2_r;

  always_ff @(posedge i_clk) begin
    power_high_r <= DATA_WIDE_W'(square_re_high_r) + DATA_WIDE_W'(square_im_high_r);
    power_low_r <= PART_SUM_W'(square_re_low_r) + PART_SUM_W'(square_im_low_r);
    modulus_2_r <= modulus_r;
    shift_2_r <= shift_1_r;
  end

  // POWER
  data_wide_t power_r;
  logic [31:0] modulus_3_r;
  logic [3:0] shift_3_r;

  always_ff @(posedge i_clk) begin
    power_r <= (power_high_r <<< DATA_CUT) + DATA_WIDE_W'(power_low_r);
    modulus_3_r <= modulus_2_r;
    shift_3_r <= shift_2_r;
  end

  // DISTANCE FROM THE MODULUS, ROUNDING HALF INCLUDED
  data_wide_t diff_round_r;
  logic [3:0] shift_4_r;

  always_ff @(posedge i_clk) begin
    diff_round_r <= power_r - data_wide_t'({2'b00, modulus_3_r});
    shift_4_r <= shift_3_r;
  end

  // MODULUS ERROR
  logic signed [DATA_W-1:0] scale_r;

  always_ff @(posedge i_clk) begin
    scale_r <= sat_wide(diff_round_r >>> shift_4_r);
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
