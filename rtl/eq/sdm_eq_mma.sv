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

  localparam int SQUARE_W = 2 * DATA_W + 2;
  localparam int CUT = DATA_W / 2;  // every product is split at the middle of one operand
  localparam int HIGH_W = 2 * DATA_W - CUT;
  localparam int LOW_W = DATA_W + CUT + 1;

  typedef logic signed [SQUARE_W-1:0] wide_t;
  typedef logic signed [HIGH_W-1:0] high_t;
  typedef logic signed [LOW_W-1:0] low_t;

  function automatic logic signed [DATA_W-1:0] sat_data(wide_t value);
    logic signed [DATA_W-1:0] limited;
    if (value > SQUARE_W'((2 ** (DATA_W - 1)) - 1)) limited = {1'b0, {(DATA_W - 1) {1'b1}}};
    else if (value < -SQUARE_W'(2 ** (DATA_W - 1))) limited = {1'b1, {(DATA_W - 1) {1'b0}}};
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

  // Q DELAY TO THE SECOND MULTIPLY
  cplx_t q_r[4];

  always_ff @(posedge i_clk) begin
    q_r[0] <= i_q;
    for (int stage = 1; stage < 4; stage++) q_r[stage] <= q_r[stage-1];
  end

  // SQUARE PARTS
  high_t square_re_high_r;
  low_t  square_re_low_r;
  high_t square_im_high_r;
  low_t  square_im_low_r;

  always_ff @(posedge i_clk) begin
    square_re_high_r <= high(i_q.i, i_q.i[DATA_W-1:CUT]);
    square_re_low_r  <= low(i_q.i, i_q.i[CUT-1:0]);
    square_im_high_r <= high(i_q.q, i_q.q[DATA_W-1:CUT]);
    square_im_low_r  <= low(i_q.q, i_q.q[CUT-1:0]);
  end

  // SQUARES
  wide_t square_re_r;
  wide_t square_im_r;

  always_ff @(posedge i_clk) begin
    square_re_r <= (SQUARE_W'(square_re_high_r) <<< CUT) + SQUARE_W'(square_re_low_r);
    square_im_r <= (SQUARE_W'(square_im_high_r) <<< CUT) + SQUARE_W'(square_im_low_r);
  end

  // DISTANCE FROM THE AXIS MODULUS, ROUNDING HALF INCLUDED
  wide_t diff_re_r;
  wide_t diff_im_r;

  always_ff @(posedge i_clk) begin
    diff_re_r <= square_re_r - SQUARE_W'(MMA_MODULUS_ROUNDED);
    diff_im_r <= square_im_r - SQUARE_W'(MMA_MODULUS_ROUNDED);
  end

  // MODULUS ERRORS
  logic signed [DATA_W-1:0] scale_re_r;
  logic signed [DATA_W-1:0] scale_im_r;

  always_ff @(posedge i_clk) begin
    scale_re_r <= sat_data(diff_re_r >>> MMA_SHIFT);
    scale_im_r <= sat_data(diff_im_r >>> MMA_SHIFT);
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
