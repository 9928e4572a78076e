// Multimodulus error of the slicer input, one axis modulus per part.
module sdm_eq_mma
  import sdm_pkg::*;
  import sdm_eq_pkg::*;
(
    input  logic  i_clk,
    // cycle T, q from a register
    input  cplx_t i_q,
    // cycle T + MMA_LATENCY
    output cplx_t o_error
);

  // Q DELAY TO THE SECOND MULTIPLY
  cplx_t q_r[4];

  always_ff @(posedge i_clk) begin
    q_r[0] <= i_q;
    for (int stage = 1; stage < 4; stage++) q_r[stage] <= q_r[stage-1];
  end

  // SQUARE PARTS
  data_high_t square_re_high_r;
  data_low_t  square_re_low_r;
  data_high_t square_im_high_r;
  data_low_t  square_im_low_r;

  always_ff @(posedge i_clk) begin
    square_re_high_r <= split_high(i_q.i, i_q.i[DATA_W-1:DATA_CUT]);
    square_re_low_r  <= split_low(i_q.i, i_q.i[DATA_CUT-1:0]);
    square_im_high_r <= split_high(i_q.q, i_q.q[DATA_W-1:DATA_CUT]);
    square_im_low_r  <= split_low(i_q.q, i_q.q[DATA_CUT-1:0]);
  end

  // SQUARES
  data_wide_t square_re_r;
  data_wide_t square_im_r;

  always_ff @(posedge i_clk) begin
    square_re_r <= (DATA_WIDE_W'(square_re_high_r) <<< DATA_CUT) + DATA_WIDE_W'(square_re_low_r);
    square_im_r <= (DATA_WIDE_W'(square_im_high_r) <<< DATA_CUT) + DATA_WIDE_W'(square_im_low_r);
  end

  // DISTANCE FROM THE AXIS MODULUS, ROUNDING HALF INCLUDED
  data_wide_t diff_re_r;
  data_wide_t diff_im_r;

  always_ff @(posedge i_clk) begin
    diff_re_r <= square_re_r - DATA_WIDE_W'(MMA_MODULUS_ROUNDED);
    diff_im_r <= square_im_r - DATA_WIDE_W'(MMA_MODULUS_ROUNDED);
  end

  // MODULUS ERRORS
  logic signed [DATA_W-1:0] scale_re_r;
  logic signed [DATA_W-1:0] scale_im_r;

  always_ff @(posedge i_clk) begin
    scale_re_r <= sat_wide(diff_re_r >>> MMA_SHIFT);
    scale_im_r <= sat_wide(diff_im_r >>> MMA_SHIFT);
  end

  // ERROR
  cplx_t scale;

  assign scale.i = scale_re_r;
  assign scale.q = scale_im_r;

  sdm_eq_error_product u_product (
      .i_clk  (i_clk),
      .i_value(q_r[3]),
      .i_scale(scale),
      .o_error(o_error)
  );

endmodule
