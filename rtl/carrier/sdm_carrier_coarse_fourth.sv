// Leaky average of the fourth power of the lag-T product of the on-time FFE inputs.
module sdm_carrier_coarse_fourth
  import sdm_pkg::*;
  import sdm_carrier_pkg::*;
(
    input  logic                       i_clk,
    input  logic signed [  DATA_W-1:0] i_ontime_i,
    input  logic signed [  DATA_W-1:0] i_ontime_q,
    input  logic signed [  DATA_W-1:0] i_prev_i,    // on-time of the previous symbol
    input  logic signed [  DATA_W-1:0] i_prev_q,
    input  logic        [         4:0] i_shift,     // u to v
    input  logic signed [FOURTH_W-1:0] i_line_i,
    input  logic signed [FOURTH_W-1:0] i_line_q,
    output logic signed [FOURTH_W-1:0] o_line_i,
    output logic signed [FOURTH_W-1:0] o_line_q
);

  localparam int CUT = DATA_W / 2;
  localparam int HIGH_W = DATA_W - CUT;
  localparam int PART_W = DATA_W + HIGH_W;
  localparam int HIGH_SHIFT = CUT - COARSE_PROD_TRUNC;
  localparam int PAIR_W = CORR_W;
  localparam int V_W = FOURTH_DATA_W;
  localparam int SQUARE_W = 2 * V_W;
  localparam int DIFF_W = FOURTH_W + 1;
  localparam int LINE_DELAY = 7;
  localparam int SHIFT_DELAY = 2;
  localparam logic [PAIR_W-1:0] NEGATE = PAIR_W'(2);
  localparam logic signed [V_W-1:0] V_MAX = (2 ** (V_W - 1)) - 1;
  localparam logic signed [V_W-1:0] V_MIN = -(2 ** (V_W - 1));

  // INPUT REGISTERS
  // Every multiplier has its own copy of both operands, as in the lag-T/2 products.
  logic signed [DATA_W-1:0] ii_ontime_r;
  logic signed [DATA_W-1:0] ii_prev_r;
  logic signed [DATA_W-1:0] qq_ontime_r;
  logic signed [DATA_W-1:0] qq_prev_r;
  logic signed [DATA_W-1:0] qi_ontime_r;
  logic signed [DATA_W-1:0] qi_prev_r;
  logic signed [DATA_W-1:0] iq_ontime_r;
  logic signed [DATA_W-1:0] iq_prev_r;
  logic [4:0] shift_r;
  logic signed [2*FOURTH_W-1:0] line_r;

  (* keep *)
  always_ff @(posedge i_clk) begin
    ii_ontime_r <= i_ontime_i;
    ii_prev_r   <= i_prev_i;
    qq_ontime_r <= i_ontime_q;
    qq_prev_r   <= i_prev_q;
    qi_ontime_r <= i_ontime_q;
    qi_prev_r   <= i_prev_i;
    iq_ontime_r <= i_ontime_i;
    iq_prev_r   <= i_prev_q;
  end

  always_ff @(posedge i_clk) begin
    shift_r <= i_shift;
    line_r  <= {i_line_q, i_line_i};
  end

  // PART PRODUCTS
  typedef logic signed [CUT:0] factor_t;

  typedef struct packed {
    logic signed [PART_W-1:0] high;
    logic signed [PART_W-1:0] low;
  } split_t;

  function automatic logic signed [PART_W-1:0] part(logic signed [DATA_W-1:0] x, factor_t factor);
    return PART_W'(x) * PART_W'(factor);
  endfunction

  function automatic split_t split(logic signed [DATA_W-1:0] x, logic signed [DATA_W-1:0] y);
    split_t result;
    result.high = part(x, factor_t'($signed(y[DATA_W-1:CUT])));
    result.low  = part(x, {1'b0, y[CUT-1:0]});
    return result;
  endfunction

  split_t ii_r;
  split_t qq_r;
  split_t qi_r;
  split_t iq_r;

  always_ff @(posedge i_clk) begin
    ii_r <= split(ii_ontime_r, ii_prev_r);
    qq_r <= split(qq_ontime_r, qq_prev_r);
    qi_r <= split(qi_ontime_r, qi_prev_r);
    iq_r <= split(iq_ontime_r, iq_prev_r);
  end

  // LAG-T PRODUCT
  // Each real product is truncated by 3 bits as in the lag-T/2 pair sums.
  typedef struct packed {
    logic [PAIR_W-1:0] sum;
    logic [PAIR_W-1:0] carry;
  } redundant_t;

  function automatic redundant_t compress(logic [PAIR_W-1:0] a, logic [PAIR_W-1:0] b,
                                          logic [PAIR_W-1:0] c);
    redundant_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  function automatic logic signed [PAIR_W-1:0] pair(split_t plus, split_t other, logic subtract);
    logic [PAIR_W-1:0] high_a;
    logic [PAIR_W-1:0] low_a;
    logic [PAIR_W-1:0] high_b;
    logic [PAIR_W-1:0] low_b;
    logic [PAIR_W-1:0] constant;
    redundant_t first;
    redundant_t second;
    redundant_t third;

    high_a   = PAIR_W'(plus.high) << HIGH_SHIFT;
    low_a    = PAIR_W'(plus.low >>> COARSE_PROD_TRUNC);
    high_b   = PAIR_W'(other.high) << HIGH_SHIFT;
    low_b    = PAIR_W'(other.low >>> COARSE_PROD_TRUNC);
    constant = '0;
    if (subtract) begin
      high_b   = ~high_b;
      low_b    = ~low_b;
      constant = NEGATE;
    end

    first  = compress(high_a, low_a, high_b);
    second = compress(first.sum, first.carry, low_b);
    third  = compress(second.sum, second.carry, constant);
    return $signed(third.sum + third.carry);
  endfunction

  logic signed [PAIR_W-1:0] u_i_r;
  logic signed [PAIR_W-1:0] u_q_r;
  logic [4:0] shift_d;

  always_ff @(posedge i_clk) begin
    u_i_r <= pair(ii_r, qq_r, 1'b0);
    u_q_r <= pair(qi_r, iq_r, 1'b1);
  end

  sdm_delay #(
      .WIDTH(5),
      .DEPTH(SHIFT_DELAY)
  ) u_shift_delay (
      .i_clk (i_clk),
      .i_data(shift_r),
      .o_data(shift_d)
  );

  // SCALING
  function automatic logic signed [V_W-1:0] clip(logic signed [PAIR_W-1:0] value);
    if (value > PAIR_W'(V_MAX)) return V_MAX;
    if (value < PAIR_W'(V_MIN)) return V_MIN;
    return V_W'(value);
  endfunction

  logic signed [V_W-1:0] v_i_r;
  logic signed [V_W-1:0] v_q_r;

  always_ff @(posedge i_clk) begin
    v_i_r <= clip(u_i_r >>> shift_d);
    v_q_r <= clip(u_q_r >>> shift_d);
  end

  // FIRST SQUARE
  logic signed [SQUARE_W-1:0] vii_r;
  logic signed [SQUARE_W-1:0] vqq_r;
  logic signed [SQUARE_W-1:0] viq_r;
  logic signed [V_W-1:0] w_i_r;
  logic signed [V_W-1:0] w_q_r;

  always_ff @(posedge i_clk) begin
    vii_r <= v_i_r * v_i_r;
    vqq_r <= v_q_r * v_q_r;
    viq_r <= v_i_r * v_q_r;
  end

  always_ff @(posedge i_clk) begin
    w_i_r <= clip(PAIR_W'((SQUARE_W + 1)'(vii_r) - (SQUARE_W + 1)'(vqq_r)) >>> 8);
    w_q_r <= clip(PAIR_W'(viq_r) >>> 7);
  end

  // SECOND SQUARE
  logic signed [SQUARE_W-1:0] wii_r;
  logic signed [SQUARE_W-1:0] wqq_r;
  logic signed [SQUARE_W-1:0] wiq_r;
  logic signed [FOURTH_W-1:0] q_i_r;
  logic signed [FOURTH_W-1:0] q_q_r;

  always_ff @(posedge i_clk) begin
    wii_r <= w_i_r * w_i_r;
    wqq_r <= w_q_r * w_q_r;
    wiq_r <= w_i_r * w_q_r;
  end

  always_ff @(posedge i_clk) begin
    q_i_r <= FOURTH_W'(wii_r) - FOURTH_W'(wqq_r);
    q_q_r <= FOURTH_W'(wiq_r) <<< 1;
  end

  // LEAKY AVERAGE
  logic signed [2*FOURTH_W-1:0] line_d;
  logic signed [  FOURTH_W-1:0] old_i;
  logic signed [  FOURTH_W-1:0] old_q;
  logic signed [    DIFF_W-1:0] diff_i_r;
  logic signed [    DIFF_W-1:0] diff_q_r;
  logic signed [  FOURTH_W-1:0] old_i_r;
  logic signed [  FOURTH_W-1:0] old_q_r;

  sdm_delay #(
      .WIDTH(2 * FOURTH_W),
      .DEPTH(LINE_DELAY)
  ) u_line_delay (
      .i_clk (i_clk),
      .i_data(line_r),
      .o_data(line_d)
  );

  assign old_i = line_d[FOURTH_W-1:0];
  assign old_q = line_d[2*FOURTH_W-1:FOURTH_W];

  always_ff @(posedge i_clk) begin
    diff_i_r <= DIFF_W'(q_i_r) - DIFF_W'(old_i);
    diff_q_r <= DIFF_W'(q_q_r) - DIFF_W'(old_q);
    old_i_r  <= old_i;
    old_q_r  <= old_q;
  end

  // The step is rounded through the carry-in of the add. A truncated step
  // pulls a weak line towards -1 - j and turns its angle.
  logic [FOURTH_W-1:0] round_i;
  logic [FOURTH_W-1:0] round_q;

  assign round_i = FOURTH_W'(diff_i_r[FOURTH_SHIFT-1]);
  assign round_q = FOURTH_W'(diff_q_r[FOURTH_SHIFT-1]);

  always_ff @(posedge i_clk) begin
    o_line_i <= old_i_r + FOURTH_W'(diff_i_r >>> FOURTH_SHIFT) + $signed(round_i);
    o_line_q <= old_q_r + FOURTH_W'(diff_q_r >>> FOURTH_SHIFT) + $signed(round_q);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The unit has no reset, so every check starts one cycle after the first edge.
  localparam int PRODUCT_W = 2 * DATA_W;

  function automatic logic signed [PRODUCT_W-1:0] joined(split_t value);
    return (PRODUCT_W'(value.high) <<< CUT) + PRODUCT_W'(value.low);
  endfunction

  logic signed [PRODUCT_W-1:0] ii_full_r;
  logic signed [PRODUCT_W-1:0] qq_full_r;
  logic signed [PRODUCT_W-1:0] qi_full_r;
  logic signed [PRODUCT_W-1:0] iq_full_r;

  always_ff @(posedge i_clk) begin
    ii_full_r <= PRODUCT_W'(ii_ontime_r) * PRODUCT_W'(ii_prev_r);
    qq_full_r <= PRODUCT_W'(qq_ontime_r) * PRODUCT_W'(qq_prev_r);
    qi_full_r <= PRODUCT_W'(qi_ontime_r) * PRODUCT_W'(qi_prev_r);
    iq_full_r <= PRODUCT_W'(iq_ontime_r) * PRODUCT_W'(iq_prev_r);
  end

  ii_split :
  assert property (@(posedge i_clk) 1'b1 |=> joined(ii_r) == ii_full_r);
  qq_split :
  assert property (@(posedge i_clk) 1'b1 |=> joined(qq_r) == qq_full_r);
  qi_split :
  assert property (@(posedge i_clk) 1'b1 |=> joined(qi_r) == qi_full_r);
  iq_split :
  assert property (@(posedge i_clk) 1'b1 |=> joined(iq_r) == iq_full_r);
`endif

endmodule
