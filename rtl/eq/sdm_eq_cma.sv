// Constant-modulus error of the on-time FFE output.
module sdm_eq_cma
  import sdm_pkg::*;
  import sdm_eq_pkg::*;
(
    input  logic  i_clk,
    // cycle T, y from a register
    input  cplx_t i_y,
    input  mod_e  i_modulation,
    // cycle T + 7
    output cplx_t o_error
);

  localparam int POWER_W = 2 * DATA_W;  // unsigned
  localparam int DIFF_W = POWER_W + 2;
  localparam int PROD_W = 2 * DATA_W;

  typedef logic signed [DIFF_W-1:0] diff_t;

  function automatic logic signed [DATA_W-1:0] sat_data(diff_t value);
    if (value > DIFF_W'((2 ** (DATA_W - 1)) - 1)) return {1'b0, {(DATA_W - 1) {1'b1}}};
    if (value < -DIFF_W'(2 ** (DATA_W - 1))) return {1'b1, {(DATA_W - 1) {1'b0}}};
    return value[DATA_W-1:0];
  endfunction

  // Y DELAY TO THE SECOND MULTIPLY
  cplx_t y_r[5];

  always_ff @(posedge i_clk) begin
    y_r[0] <= i_y;
    for (int stage = 1; stage < 5; stage++) y_r[stage] <= y_r[stage-1];
  end

  // SQUARES AND TABLE
  logic [POWER_W-1:0] square_re_r;
  logic [POWER_W-1:0] square_im_r;
  logic [31:0] modulus_r;
  logic [3:0] shift_1_r;

  always_ff @(posedge i_clk) begin
    square_re_r <= POWER_W'(PROD_W'(i_y.i) * PROD_W'(i_y.i));
    square_im_r <= POWER_W'(PROD_W'(i_y.q) * PROD_W'(i_y.q));
    modulus_r   <= cma_modulus(i_modulation);
    shift_1_r   <= cma_shift(i_modulation);
  end

  // POWER
  logic [POWER_W-1:0] power_r;
  logic [31:0] modulus_2_r;
  logic [3:0] shift_2_r;

  always_ff @(posedge i_clk) begin
    power_r <= square_re_r + square_im_r;
    modulus_2_r <= modulus_r;
    shift_2_r <= shift_1_r;
  end

  // DISTANCE FROM THE MODULUS
  diff_t diff_r;
  logic [3:0] shift_3_r;

  always_ff @(posedge i_clk) begin
    diff_r <= diff_t'({2'b00, power_r}) - diff_t'({2'b00, modulus_2_r});
    shift_3_r <= shift_2_r;
  end

  // ROUNDING
  diff_t diff_round_r;
  logic [3:0] shift_4_r;

  always_ff @(posedge i_clk) begin
    diff_round_r <= diff_r + (DIFF_W'(1) <<< (shift_3_r - 4'd1));
    shift_4_r <= shift_3_r;
  end

  // MODULUS ERROR
  logic signed [DATA_W-1:0] scale_r;

  always_ff @(posedge i_clk) begin
    scale_r <= sat_data(diff_round_r >>> shift_4_r);
  end

  // ERROR PRODUCTS
  logic signed [PROD_W-1:0] error_re_r;
  logic signed [PROD_W-1:0] error_im_r;

  always_ff @(posedge i_clk) begin
    error_re_r <= PROD_W'(y_r[4].i) * PROD_W'(scale_r);
    error_im_r <= PROD_W'(y_r[4].q) * PROD_W'(scale_r);
  end

  // ROUND AND SATURATE
  cplx_t error_r;

  always_ff @(posedge i_clk) begin
    error_r.i <= sat_data(
        (DIFF_W'(error_re_r) + (DIFF_W'(1) <<< (CMA_OUT_SHIFT - 1))) >>> CMA_OUT_SHIFT
    );
    error_r.q <= sat_data(
        (DIFF_W'(error_im_r) + (DIFF_W'(1) <<< (CMA_OUT_SHIFT - 1))) >>> CMA_OUT_SHIFT
    );
  end

  assign o_error = error_r;

endmodule
