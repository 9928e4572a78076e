// Halfband evaluation on five symmetric sample pairs, for I and Q.
module sdm_timing_hb
  import sdm_pkg::*;
  import sdm_timing_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  hb_pairs_t i_pair_a,
    input  hb_pairs_t i_pair_b,
    input  iq_t       i_center,
    input  logic      i_interp,  // odd phase of the x2 interpolator, gain 2
    output iq_t       o_y
);

  localparam int PAIRS = sdm_timing_coef_pkg::HB_PAIRS;
  localparam int CUT_W = 8;  // low half of each tap
  localparam int TAP_W = sdm_timing_coef_pkg::HB_FRAC_W;
  localparam int HIGH_W = PRE_W + TAP_W - CUT_W;

  typedef logic signed [PRE_W-1:0] pre_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [HB_ACC_W-1:0] acc_t;
  typedef logic signed [PRE_W+sdm_timing_coef_pkg::HB_FRAC_W-1:0] full_t;

  pre_t pre_i_r[PAIRS];
  pre_t pre_q_r[PAIRS];
  acc_t center_i_r;
  acc_t center_q_r;
  logic [3:1] interp_r;
  logic signed [HIGH_W-1:0] high_i_r[PAIRS];
  logic signed [HIGH_W-1:0] high_q_r[PAIRS];
  logic signed [HIGH_W:0] low_i_r[PAIRS];
  logic signed [HIGH_W:0] low_q_r[PAIRS];
  acc_t center2_i_r;
  acc_t center2_q_r;
  prod_t prod_i_r[PAIRS];
  prod_t prod_q_r[PAIRS];
  acc_t center3_i_r;
  acc_t center3_q_r;
  acc_t sum01_i_r;
  acc_t sum23_i_r;
  acc_t sum4c_i_r;
  acc_t sum01_q_r;
  acc_t sum23_q_r;
  acc_t sum4c_q_r;
  acc_t sum0123_i_r;
  acc_t sum4c2_i_r;
  acc_t sum0123_q_r;
  acc_t sum4c2_q_r;
  iq_t y_r;

  // The rounding half is added with the center tap, which sits at the same bit weight, so it
  // goes in as c + 1. In interpolation mode the products are doubled before the adder tree.
  function automatic acc_t center_term(logic signed [DATA_W-1:0] center, logic interp);
    return interp ? acc_t'(1 <<< (HB_ROUND - 1)) : (acc_t'(center) + acc_t'(1)) <<< CENTER_SHIFT;
  endfunction

  function automatic acc_t doubled_if(prod_t value, logic enable);
    return enable ? acc_t'(value) <<< 1 : acc_t'(value);
  endfunction

  function automatic logic signed [DATA_W-1:0] shift_sat(acc_t value);
    acc_t shifted;
    logic signed [DATA_W-1:0] limited;
    shifted = value >>> HB_ROUND;
    if (shifted > acc_t'(2 ** (DATA_W - 1) - 1)) limited = DATA_W'(2 ** (DATA_W - 1) - 1);
    else if (shifted < -acc_t'(2 ** (DATA_W - 1))) limited = DATA_W'(-(2 ** (DATA_W - 1)));
    else limited = shifted[DATA_W-1:0];
    return limited;
  endfunction

  // PRE-ADD
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < PAIRS; k++) begin
      pre_i_r[k] <= PRE_W'(i_pair_a[k].i) + PRE_W'(i_pair_b[k].i);
      pre_q_r[k] <= PRE_W'(i_pair_a[k].q) + PRE_W'(i_pair_b[k].q);
    end
    center_i_r  <= center_term(i_center.i, i_interp);
    center_q_r  <= center_term(i_center.q, i_interp);
    interp_r[1] <= i_interp;
  end

  // CONSTANT MULTIPLY, HIGH AND LOW HALVES OF THE TAP
  function automatic logic signed [HIGH_W-1:0] tap_high(logic signed [CUT_W-1:0] half, pre_t value);
    return value * half;
  endfunction

  function automatic logic signed [HIGH_W:0] tap_low(logic [CUT_W-1:0] half, pre_t value);
    return value * $signed({1'b0, half});
  endfunction

  function automatic prod_t tap_sum(logic signed [HIGH_W-1:0] high, logic signed [HIGH_W:0] low);
    return PROD_W'(((full_t'(high) <<< CUT_W) + full_t'(low)) >>> PROD_SHIFT);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < PAIRS; k++) begin
      high_i_r[k] <= tap_high(sdm_timing_coef_pkg::HB_TAP[k][TAP_W-1:CUT_W], pre_i_r[k]);
      low_i_r[k]  <= tap_low(sdm_timing_coef_pkg::HB_TAP[k][CUT_W-1:0], pre_i_r[k]);
      high_q_r[k] <= tap_high(sdm_timing_coef_pkg::HB_TAP[k][TAP_W-1:CUT_W], pre_q_r[k]);
      low_q_r[k]  <= tap_low(sdm_timing_coef_pkg::HB_TAP[k][CUT_W-1:0], pre_q_r[k]);
    end
    center2_i_r <= center_i_r;
    center2_q_r <= center_q_r;
    interp_r[2] <= interp_r[1];
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < PAIRS; k++) begin
      prod_i_r[k] <= tap_sum(high_i_r[k], low_i_r[k]);
      prod_q_r[k] <= tap_sum(high_q_r[k], low_q_r[k]);
    end
    center3_i_r <= center2_i_r;
    center3_q_r <= center2_q_r;
    interp_r[3] <= interp_r[2];
  end

  // ADDER TREE
  always_ff @(posedge i_clk) begin
    sum01_i_r   <= doubled_if(prod_i_r[0], interp_r[3]) + doubled_if(prod_i_r[1], interp_r[3]);
    sum23_i_r   <= doubled_if(prod_i_r[2], interp_r[3]) + doubled_if(prod_i_r[3], interp_r[3]);
    sum4c_i_r   <= doubled_if(prod_i_r[4], interp_r[3]) + center3_i_r;
    sum01_q_r   <= doubled_if(prod_q_r[0], interp_r[3]) + doubled_if(prod_q_r[1], interp_r[3]);
    sum23_q_r   <= doubled_if(prod_q_r[2], interp_r[3]) + doubled_if(prod_q_r[3], interp_r[3]);
    sum4c_q_r   <= doubled_if(prod_q_r[4], interp_r[3]) + center3_q_r;

    sum0123_i_r <= sum01_i_r + sum23_i_r;
    sum0123_q_r <= sum01_q_r + sum23_q_r;
    sum4c2_i_r  <= sum4c_i_r;
    sum4c2_q_r  <= sum4c_q_r;
  end

  // LAST ADD, SHIFT AND SATURATE
  always_ff @(posedge i_clk) begin
    y_r.i <= shift_sat(sum0123_i_r + sum4c2_i_r);
    y_r.q <= shift_sat(sum0123_q_r + sum4c2_q_r);
  end

  assign o_y = y_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic settled_r;  // the product halves were loaded since reset
  prod_t whole_i_r[PAIRS];  // whole products, beside the halves
  prod_t whole_q_r[PAIRS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) settled_r <= 1'b0;
    else settled_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < PAIRS; k++) begin
      whole_i_r[k] <= PROD_W'((full_t'(sdm_timing_coef_pkg::HB_TAP[k]) * full_t'(pre_i_r[k]))
                              >>> PROD_SHIFT);
      whole_q_r[k] <= PROD_W'((full_t'(sdm_timing_coef_pkg::HB_TAP[k]) * full_t'(pre_q_r[k]))
                              >>> PROD_SHIFT);
    end
  end

  prod_t split_i[PAIRS];
  prod_t split_q[PAIRS];

  always_comb begin
    for (int k = 0; k < PAIRS; k++) begin
      split_i[k] = tap_sum(high_i_r[k], low_i_r[k]);
      split_q[k] = tap_sum(high_q_r[k], low_q_r[k]);
    end
  end

  for (genvar k = 0; k < PAIRS; k++) begin : g_check
    a_tap_product :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        settled_r |-> split_i[k] == whole_i_r[k] && split_q[k] == whole_q_r[k]);
  end
`endif

endmodule
