// Blind error of a complex value from a modulus error per part.
module sdm_eq_error_product
  import sdm_pkg::*;
  import sdm_eq_pkg::*;
(
    input  logic  i_clk,
    // cycle T, both from registers
    input  cplx_t i_value,
    input  cplx_t i_scale,
    // cycle T + 3
    output cplx_t o_error
);

  localparam int PRODUCT_W = 2 * DATA_W + 2;
  localparam int CUT = DATA_W / 2;  // every product is split at the middle of one operand
  localparam int HIGH_W = 2 * DATA_W - CUT;
  localparam int LOW_W = DATA_W + CUT + 1;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [HIGH_W-1:0] high_t;
  typedef logic signed [LOW_W-1:0] low_t;

  function automatic logic signed [DATA_W-1:0] sat_data(product_t value);
    logic signed [DATA_W-1:0] limited;
    if (value > PRODUCT_W'((2 ** (DATA_W - 1)) - 1)) limited = {1'b0, {(DATA_W - 1) {1'b1}}};
    else if (value < -PRODUCT_W'(2 ** (DATA_W - 1))) limited = {1'b1, {(DATA_W - 1) {1'b0}}};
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

  // ERROR PARTS
  high_t error_re_high_r;
  low_t  error_re_low_r;
  high_t error_im_high_r;
  low_t  error_im_low_r;

  always_ff @(posedge i_clk) begin
    error_re_high_r <= high(i_value.i, i_scale.i[DATA_W-1:CUT]);
    error_re_low_r  <= low(i_value.i, i_scale.i[CUT-1:0]);
    error_im_high_r <= high(i_value.q, i_scale.q[DATA_W-1:CUT]);
    error_im_low_r  <= low(i_value.q, i_scale.q[CUT-1:0]);
  end

  // ERROR PRODUCTS
  product_t error_re_r;
  product_t error_im_r;

  always_ff @(posedge i_clk) begin
    error_re_r <= (PRODUCT_W'(error_re_high_r) <<< CUT) + PRODUCT_W'(error_re_low_r);
    error_im_r <= (PRODUCT_W'(error_im_high_r) <<< CUT) + PRODUCT_W'(error_im_low_r);
  end

  // ROUND AND SATURATE
  cplx_t error_r;

  always_ff @(posedge i_clk) begin
    error_r.i <= sat_data((error_re_r + (PRODUCT_W'(1) <<< (CMA_OUT_SHIFT - 1))) >>> CMA_OUT_SHIFT);
    error_r.q <= sat_data((error_im_r + (PRODUCT_W'(1) <<< (CMA_OUT_SHIFT - 1))) >>> CMA_OUT_SHIFT);
  end

  assign o_error = error_r;

endmodule
