// Complex multiply of a sample by a carrier phasor, rounded to the grid.
module sdm_carrier_cmul
  import sdm_pkg::*;
  import sdm_carrier_pkg::*;
#(
    parameter bit CONJ = 1'b1  // multiply by cos - j sin
) (
    input  logic                     i_clk,
    input  logic signed [DATA_W-1:0] i_x_i,
    input  logic signed [DATA_W-1:0] i_x_q,
    input  logic signed [TRIG_W-1:0] i_sin,
    input  logic signed [TRIG_W-1:0] i_cos,
    output logic signed [DATA_W-1:0] o_y_i,
    output logic signed [DATA_W-1:0] o_y_q
);

  localparam int CUT = TRIG_W / 2;  // trig low part width
  localparam int HIGH_W = TRIG_W - CUT;
  localparam int PART_W = DATA_W + HIGH_W;  // both part products fit
  localparam int SUM_W = DATA_W + TRIG_W;
  localparam logic [SUM_W-1:0] HALF = SUM_W'(2 ** (TRIG_FRAC_W - 1));
  localparam logic [SUM_W-1:0] NEGATE = SUM_W'(2);  // two +1 of the inverted parts
  localparam logic signed [SUM_W-1:0] DATA_MAX = 2 ** (DATA_W - 1) - 1;
  localparam logic signed [SUM_W-1:0] DATA_MIN = -(2 ** (DATA_W - 1));

  typedef struct packed {
    logic [SUM_W-1:0] sum;
    logic [SUM_W-1:0] carry;
  } redundant_t;

  // INPUT REGISTERS
  // Every multiplier has its own copy of both operands, because a register
  // shared by two multipliers misses the period on its fanout. The keep
  // attribute stops synthesis from merging the copies back.
  logic signed [DATA_W-1:0] x_i_cos_r;
  logic signed [DATA_W-1:0] x_i_sin_r;
  logic signed [DATA_W-1:0] x_q_cos_r;
  logic signed [DATA_W-1:0] x_q_sin_r;
  logic signed [TRIG_W-1:0] sin_i_r;
  logic signed [TRIG_W-1:0] sin_q_r;
  logic signed [TRIG_W-1:0] cos_i_r;
  logic signed [TRIG_W-1:0] cos_q_r;

  (* keep *)
  always_ff @(posedge i_clk) begin
    x_i_cos_r <= i_x_i;
    x_i_sin_r <= i_x_i;
    x_q_cos_r <= i_x_q;
    x_q_sin_r <= i_x_q;
    sin_i_r   <= i_sin;
    sin_q_r   <= i_sin;
    cos_i_r   <= i_cos;
    cos_q_r   <= i_cos;
  end

  // PART PRODUCTS
  // The trig operand is cut into a signed high and an unsigned low part.
  typedef logic signed [CUT:0] factor_t;

  function automatic logic signed [PART_W-1:0] part(logic signed [DATA_W-1:0] x, factor_t factor);
    return PART_W'(x) * PART_W'(factor);
  endfunction

  logic signed [PART_W-1:0] i_cos_high_r;
  logic signed [PART_W-1:0] i_cos_low_r;
  logic signed [PART_W-1:0] q_sin_high_r;
  logic signed [PART_W-1:0] q_sin_low_r;
  logic signed [PART_W-1:0] q_cos_high_r;
  logic signed [PART_W-1:0] q_cos_low_r;
  logic signed [PART_W-1:0] i_sin_high_r;
  logic signed [PART_W-1:0] i_sin_low_r;

  always_ff @(posedge i_clk) begin
    i_cos_high_r <= part(x_i_cos_r, factor_t'($signed(cos_i_r[TRIG_W-1:CUT])));
    i_cos_low_r  <= part(x_i_cos_r, {1'b0, cos_i_r[CUT-1:0]});
    q_sin_high_r <= part(x_q_sin_r, factor_t'($signed(sin_q_r[TRIG_W-1:CUT])));
    q_sin_low_r  <= part(x_q_sin_r, {1'b0, sin_q_r[CUT-1:0]});
    q_cos_high_r <= part(x_q_cos_r, factor_t'($signed(cos_q_r[TRIG_W-1:CUT])));
    q_cos_low_r  <= part(x_q_cos_r, {1'b0, cos_q_r[CUT-1:0]});
    i_sin_high_r <= part(x_i_sin_r, factor_t'($signed(sin_i_r[TRIG_W-1:CUT])));
    i_sin_low_r  <= part(x_i_sin_r, {1'b0, sin_i_r[CUT-1:0]});
  end

  // CARRY-SAVE SUMS
  // The four parts and the rounding half are reduced to a sum and a carry
  // word without a carry-propagate add, so the next stage holds the only
  // add. A subtracted product enters as its inverted parts plus two.
  function automatic redundant_t compress(logic [SUM_W-1:0] a, logic [SUM_W-1:0] b,
                                          logic [SUM_W-1:0] c);
    redundant_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  function automatic redundant_t reduce(
      logic signed [PART_W-1:0] plus_high, logic signed [PART_W-1:0] plus_low,
      logic signed [PART_W-1:0] other_high, logic signed [PART_W-1:0] other_low, logic subtract);
    logic [SUM_W-1:0] high_a;
    logic [SUM_W-1:0] low_a;
    logic [SUM_W-1:0] high_b;
    logic [SUM_W-1:0] low_b;
    logic [SUM_W-1:0] constant;
    redundant_t first;
    redundant_t second;
    redundant_t third;

    high_a   = SUM_W'(plus_high) << CUT;
    low_a    = SUM_W'(plus_low);
    high_b   = SUM_W'(other_high) << CUT;
    low_b    = SUM_W'(other_low);
    constant = HALF;
    if (subtract) begin
      high_b   = ~high_b;
      low_b    = ~low_b;
      constant = HALF + NEGATE;
    end

    first  = compress(high_a, low_a, high_b);
    second = compress(first.sum, first.carry, low_b);
    third  = compress(second.sum, second.carry, constant);
    return third;
  endfunction

  redundant_t sum_i_r;
  redundant_t sum_q_r;

  always_ff @(posedge i_clk) begin
    sum_i_r <= reduce(i_cos_high_r, i_cos_low_r, q_sin_high_r, q_sin_low_r, !CONJ);
    sum_q_r <= reduce(q_cos_high_r, q_cos_low_r, i_sin_high_r, i_sin_low_r, CONJ);
  end

  // ROUND AND SATURATE
  function automatic logic signed [DATA_W-1:0] round_sat(redundant_t value);
    logic signed [ SUM_W-1:0] rounded;
    logic signed [DATA_W-1:0] limited;
    rounded = $signed(value.sum + value.carry) >>> TRIG_FRAC_W;
    if (rounded > DATA_MAX) begin
      limited = DATA_W'(DATA_MAX);
    end else if (rounded < DATA_MIN) begin
      limited = DATA_W'(DATA_MIN);
    end else begin
      limited = DATA_W'(rounded);
    end
    return limited;
  endfunction

  always_ff @(posedge i_clk) begin
    o_y_i <= round_sat(sum_i_r);
    o_y_q <= round_sat(sum_q_r);
  end

endmodule
