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

  // ERROR PARTS
  data_high_t error_re_high_r;
  data_low_t  error_re_low_r;
  data_high_t error_im_high_r;
  data_low_t  error_im_low_r;

  always_ff @(posedge i_clk) begin
    error_re_high_r <= split_high(i_value.i, i_scale.i[DATA_W-1:DATA_CUT]);
    error_re_low_r  <= split_low(i_value.i, i_scale.i[DATA_CUT-1:0]);
    error_im_high_r <= split_high(i_value.q, i_scale.q[DATA_W-1:DATA_CUT]);
    error_im_low_r  <= split_low(i_value.q, i_scale.q[DATA_CUT-1:0]);
  end

  // ERROR PRODUCTS
  data_wide_t error_re_r;
  data_wide_t error_im_r;

  always_ff @(posedge i_clk) begin
    error_re_r <= (DATA_WIDE_W'(error_re_high_r) <<< DATA_CUT) + DATA_WIDE_W'(error_re_low_r);
    error_im_r <= (DATA_WIDE_W'(error_im_high_r) <<< DATA_CUT) + DATA_WIDE_W'(error_im_low_r);
  end

  // ROUND AND SATURATE
  cplx_t error_r;

  always_ff @(posedge i_clk) begin
    error_r.i <= sat_wide(
        (error_re_r + (DATA_WIDE_W'(1) <<< (CMA_OUT_SHIFT - 1))) >>> CMA_OUT_SHIFT
    );
    error_r.q <= sat_wide(
        (error_im_r + (DATA_WIDE_W'(1) <<< (CMA_OUT_SHIFT - 1))) >>> CMA_OUT_SHIFT
    );
  end

  assign o_error = error_r;

endmodule
