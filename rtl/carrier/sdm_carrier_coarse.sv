// Leaky lag-T/2 or lag-3T/2 autocorrelation of the FFE input stream for the coarse frequency.
module sdm_carrier_coarse
  import sdm_pkg::*;
  import sdm_carrier_pkg::*;
(
    input  logic                     i_clk,
    input  logic signed [DATA_W-1:0] i_ontime_i,  // on-time
    input  logic signed [DATA_W-1:0] i_ontime_q,
    input  logic signed [DATA_W-1:0] i_mid_i,     // mid
    input  logic signed [DATA_W-1:0] i_mid_q,
    input  logic signed [DATA_W-1:0] i_prev_i,    // on-time, lag T or 2T
    input  logic signed [DATA_W-1:0] i_prev_q,
    input  logic signed [DATA_W-1:0] i_ref_i,     // mid, lag 0 or T
    input  logic signed [DATA_W-1:0] i_ref_q,
    input  logic signed [CORR_W-1:0] i_corr_i,
    input  logic signed [CORR_W-1:0] i_corr_q,
    output logic signed [CORR_W-1:0] o_corr_i,
    output logic signed [CORR_W-1:0] o_corr_q
);

  localparam int PRODUCT_W = 2 * DATA_W;
  localparam int CUT = DATA_W / 2;  // second operand low part width
  localparam int HIGH_W = DATA_W - CUT;
  localparam int PART_W = DATA_W + HIGH_W;  // both part products fit
  localparam int HIGH_SHIFT = CUT - COARSE_PROD_TRUNC;
  localparam int PAIR_W = CORR_W;
  localparam int DIFF_W = CORR_W + 1;
  localparam int CORR_DELAY = 3;
  localparam logic [PAIR_W-1:0] NEGATE = PAIR_W'(2);  // two +1 of the inverted terms

  // INPUT REGISTERS
  // Every multiplier has its own copy of both operands, because a register
  // shared by two or four multipliers misses the period on its fanout. The
  // keep attribute stops synthesis from merging the copies back.
  logic signed [  DATA_W-1:0] mid_prev_ii_mid_r;
  logic signed [  DATA_W-1:0] mid_prev_ii_prev_r;
  logic signed [  DATA_W-1:0] mid_prev_qq_mid_r;
  logic signed [  DATA_W-1:0] mid_prev_qq_prev_r;
  logic signed [  DATA_W-1:0] mid_prev_qi_mid_r;
  logic signed [  DATA_W-1:0] mid_prev_qi_prev_r;
  logic signed [  DATA_W-1:0] mid_prev_iq_mid_r;
  logic signed [  DATA_W-1:0] mid_prev_iq_prev_r;
  logic signed [  DATA_W-1:0] ontime_mid_ii_ontime_r;
  logic signed [  DATA_W-1:0] ontime_mid_ii_mid_r;
  logic signed [  DATA_W-1:0] ontime_mid_qq_ontime_r;
  logic signed [  DATA_W-1:0] ontime_mid_qq_mid_r;
  logic signed [  DATA_W-1:0] ontime_mid_qi_ontime_r;
  logic signed [  DATA_W-1:0] ontime_mid_qi_mid_r;
  logic signed [  DATA_W-1:0] ontime_mid_iq_ontime_r;
  logic signed [  DATA_W-1:0] ontime_mid_iq_mid_r;
  logic signed [2*CORR_W-1:0] corr_r;

  (* keep *)
  always_ff @(posedge i_clk) begin
    mid_prev_ii_mid_r      <= i_mid_i;
    mid_prev_ii_prev_r     <= i_prev_i;
    mid_prev_qq_mid_r      <= i_mid_q;
    mid_prev_qq_prev_r     <= i_prev_q;
    mid_prev_qi_mid_r      <= i_mid_q;
    mid_prev_qi_prev_r     <= i_prev_i;
    mid_prev_iq_mid_r      <= i_mid_i;
    mid_prev_iq_prev_r     <= i_prev_q;
    ontime_mid_ii_ontime_r <= i_ontime_i;
    ontime_mid_ii_mid_r    <= i_ref_i;
    ontime_mid_qq_ontime_r <= i_ontime_q;
    ontime_mid_qq_mid_r    <= i_ref_q;
    ontime_mid_qi_ontime_r <= i_ontime_q;
    ontime_mid_qi_mid_r    <= i_ref_i;
    ontime_mid_iq_ontime_r <= i_ontime_i;
    ontime_mid_iq_mid_r    <= i_ref_q;
  end

  always_ff @(posedge i_clk) begin
    corr_r <= {i_corr_q, i_corr_i};
  end

  // PART PRODUCTS
  // mid x conj(prev) and y x conj(ref), with the second operand cut into a
  // signed high and an unsigned low part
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

  split_t mid_prev_ii_r;
  split_t mid_prev_qq_r;
  split_t mid_prev_qi_r;
  split_t mid_prev_iq_r;
  split_t ontime_mid_ii_r;
  split_t ontime_mid_qq_r;
  split_t ontime_mid_qi_r;
  split_t ontime_mid_iq_r;

  always_ff @(posedge i_clk) begin
    mid_prev_ii_r   <= split(mid_prev_ii_mid_r, mid_prev_ii_prev_r);
    mid_prev_qq_r   <= split(mid_prev_qq_mid_r, mid_prev_qq_prev_r);
    mid_prev_qi_r   <= split(mid_prev_qi_mid_r, mid_prev_qi_prev_r);
    mid_prev_iq_r   <= split(mid_prev_iq_mid_r, mid_prev_iq_prev_r);
    ontime_mid_ii_r <= split(ontime_mid_ii_ontime_r, ontime_mid_ii_mid_r);
    ontime_mid_qq_r <= split(ontime_mid_qq_ontime_r, ontime_mid_qq_mid_r);
    ontime_mid_qi_r <= split(ontime_mid_qi_ontime_r, ontime_mid_qi_mid_r);
    ontime_mid_iq_r <= split(ontime_mid_iq_ontime_r, ontime_mid_iq_mid_r);
  end

  // PAIR SUMS
  // Each product is truncated by 3 bits as its high part shifted to the cut
  // less 3 plus its low part truncated by 3, which is exact because the
  // high part has no bits below the cut. The four terms of a pair are
  // reduced in carry-save form and added once. A subtracted product enters
  // as its inverted terms plus two.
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

  logic signed [PAIR_W-1:0] first_i_r;
  logic signed [PAIR_W-1:0] first_q_r;
  logic signed [PAIR_W-1:0] second_i_r;
  logic signed [PAIR_W-1:0] second_q_r;

  always_ff @(posedge i_clk) begin
    first_i_r  <= pair(mid_prev_ii_r, mid_prev_qq_r, 1'b0);
    first_q_r  <= pair(mid_prev_qi_r, mid_prev_iq_r, 1'b1);
    second_i_r <= pair(ontime_mid_ii_r, ontime_mid_qq_r, 1'b0);
    second_q_r <= pair(ontime_mid_qi_r, ontime_mid_iq_r, 1'b1);
  end

  // SYMBOL CORRELATION
  logic signed [CORR_W-1:0] sample_i_r;
  logic signed [CORR_W-1:0] sample_q_r;

  always_ff @(posedge i_clk) begin
    sample_i_r <= first_i_r + second_i_r;
    sample_q_r <= first_q_r + second_q_r;
  end

  // LEAKY AVERAGE
  logic signed [2*CORR_W-1:0] corr_d;
  logic signed [  CORR_W-1:0] old_i;
  logic signed [  CORR_W-1:0] old_q;
  logic signed [  DIFF_W-1:0] diff_i_r;
  logic signed [  DIFF_W-1:0] diff_q_r;
  logic signed [  CORR_W-1:0] old_i_r;
  logic signed [  CORR_W-1:0] old_q_r;

  sdm_delay #(
      .WIDTH(2 * CORR_W),
      .DEPTH(CORR_DELAY)
  ) u_corr_delay (
      .i_clk (i_clk),
      .i_data(corr_r),
      .o_data(corr_d)
  );

  assign old_i = corr_d[CORR_W-1:0];
  assign old_q = corr_d[2*CORR_W-1:CORR_W];

  always_ff @(posedge i_clk) begin
    diff_i_r <= DIFF_W'(sample_i_r) - DIFF_W'(old_i);
    diff_q_r <= DIFF_W'(sample_q_r) - DIFF_W'(old_q);
    old_i_r  <= old_i;
    old_q_r  <= old_q;
  end

  always_ff @(posedge i_clk) begin
    o_corr_i <= old_i_r + CORR_W'(diff_i_r >>> COARSE_SHIFT);
    o_corr_q <= old_q_r + CORR_W'(diff_q_r >>> COARSE_SHIFT);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The unit has no reset, so every check starts one cycle after the first edge.
  function automatic logic signed [PRODUCT_W-1:0] joined(split_t value);
    return (PRODUCT_W'(value.high) <<< CUT) + PRODUCT_W'(value.low);
  endfunction

  logic signed [PRODUCT_W-1:0] mid_prev_ii_full_r;
  logic signed [PRODUCT_W-1:0] mid_prev_qq_full_r;
  logic signed [PRODUCT_W-1:0] mid_prev_qi_full_r;
  logic signed [PRODUCT_W-1:0] mid_prev_iq_full_r;
  logic signed [PRODUCT_W-1:0] ontime_mid_ii_full_r;
  logic signed [PRODUCT_W-1:0] ontime_mid_qq_full_r;
  logic signed [PRODUCT_W-1:0] ontime_mid_qi_full_r;
  logic signed [PRODUCT_W-1:0] ontime_mid_iq_full_r;

  always_ff @(posedge i_clk) begin
    mid_prev_ii_full_r   <= PRODUCT_W'(mid_prev_ii_mid_r) * PRODUCT_W'(mid_prev_ii_prev_r);
    mid_prev_qq_full_r   <= PRODUCT_W'(mid_prev_qq_mid_r) * PRODUCT_W'(mid_prev_qq_prev_r);
    mid_prev_qi_full_r   <= PRODUCT_W'(mid_prev_qi_mid_r) * PRODUCT_W'(mid_prev_qi_prev_r);
    mid_prev_iq_full_r   <= PRODUCT_W'(mid_prev_iq_mid_r) * PRODUCT_W'(mid_prev_iq_prev_r);
    ontime_mid_ii_full_r <= PRODUCT_W'(ontime_mid_ii_ontime_r) * PRODUCT_W'(ontime_mid_ii_mid_r);
    ontime_mid_qq_full_r <= PRODUCT_W'(ontime_mid_qq_ontime_r) * PRODUCT_W'(ontime_mid_qq_mid_r);
    ontime_mid_qi_full_r <= PRODUCT_W'(ontime_mid_qi_ontime_r) * PRODUCT_W'(ontime_mid_qi_mid_r);
    ontime_mid_iq_full_r <= PRODUCT_W'(ontime_mid_iq_ontime_r) * PRODUCT_W'(ontime_mid_iq_mid_r);
  end

  mid_prev_ii_split :
  assert property (@(posedge i_clk) 1'b1 |=> joined(mid_prev_ii_r) == mid_prev_ii_full_r);
  mid_prev_qq_split :
  assert property (@(posedge i_clk) 1'b1 |=> joined(mid_prev_qq_r) == mid_prev_qq_full_r);
  mid_prev_qi_split :
  assert property (@(posedge i_clk) 1'b1 |=> joined(mid_prev_qi_r) == mid_prev_qi_full_r);
  mid_prev_iq_split :
  assert property (@(posedge i_clk) 1'b1 |=> joined(mid_prev_iq_r) == mid_prev_iq_full_r);
  ontime_mid_ii_split :
  assert property (@(posedge i_clk) 1'b1 |=> joined(ontime_mid_ii_r) == ontime_mid_ii_full_r);
  ontime_mid_qq_split :
  assert property (@(posedge i_clk) 1'b1 |=> joined(ontime_mid_qq_r) == ontime_mid_qq_full_r);
  ontime_mid_qi_split :
  assert property (@(posedge i_clk) 1'b1 |=> joined(ontime_mid_qi_r) == ontime_mid_qi_full_r);
  ontime_mid_iq_split :
  assert property (@(posedge i_clk) 1'b1 |=> joined(ontime_mid_iq_r) == ontime_mid_iq_full_r);
`endif

endmodule
