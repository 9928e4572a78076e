// Leaky lag-T/2 autocorrelation of the FFE input stream for the coarse frequency.
module sdm_carrier_coarse
  import sdm_pkg::*;
  import sdm_carrier_pkg::*;
(
    input  logic                     i_clk,
    input  logic signed [DATA_W-1:0] i_ontime_i,  // on-time
    input  logic signed [DATA_W-1:0] i_ontime_q,
    input  logic signed [DATA_W-1:0] i_mid_i,     // mid
    input  logic signed [DATA_W-1:0] i_mid_q,
    input  logic signed [DATA_W-1:0] i_prev_i,    // on-time of the previous symbol
    input  logic signed [DATA_W-1:0] i_prev_q,
    input  logic signed [CORR_W-1:0] i_corr_i,
    input  logic signed [CORR_W-1:0] i_corr_q,
    output logic signed [CORR_W-1:0] o_corr_i,
    output logic signed [CORR_W-1:0] o_corr_q
);

  localparam int PRODUCT_W = 2 * DATA_W;
  localparam int PAIR_W = CORR_W;
  localparam int DIFF_W = CORR_W + 1;
  localparam int CORR_DELAY = 3;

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
    ontime_mid_ii_mid_r    <= i_mid_i;
    ontime_mid_qq_ontime_r <= i_ontime_q;
    ontime_mid_qq_mid_r    <= i_mid_q;
    ontime_mid_qi_ontime_r <= i_ontime_q;
    ontime_mid_qi_mid_r    <= i_mid_i;
    ontime_mid_iq_ontime_r <= i_ontime_i;
    ontime_mid_iq_mid_r    <= i_mid_q;
  end

  always_ff @(posedge i_clk) begin
    corr_r <= {i_corr_q, i_corr_i};
  end

  // PRODUCTS
  // mid x conj(prev) and y x conj(mid), each product truncated by 3 bits
  logic signed [PRODUCT_W-1:0] mid_prev_ii_r;
  logic signed [PRODUCT_W-1:0] mid_prev_qq_r;
  logic signed [PRODUCT_W-1:0] mid_prev_qi_r;
  logic signed [PRODUCT_W-1:0] mid_prev_iq_r;
  logic signed [PRODUCT_W-1:0] ontime_mid_ii_r;
  logic signed [PRODUCT_W-1:0] ontime_mid_qq_r;
  logic signed [PRODUCT_W-1:0] ontime_mid_qi_r;
  logic signed [PRODUCT_W-1:0] ontime_mid_iq_r;

  always_ff @(posedge i_clk) begin
    mid_prev_ii_r   <= mid_prev_ii_mid_r * mid_prev_ii_prev_r;
    mid_prev_qq_r   <= mid_prev_qq_mid_r * mid_prev_qq_prev_r;
    mid_prev_qi_r   <= mid_prev_qi_mid_r * mid_prev_qi_prev_r;
    mid_prev_iq_r   <= mid_prev_iq_mid_r * mid_prev_iq_prev_r;
    ontime_mid_ii_r <= ontime_mid_ii_ontime_r * ontime_mid_ii_mid_r;
    ontime_mid_qq_r <= ontime_mid_qq_ontime_r * ontime_mid_qq_mid_r;
    ontime_mid_qi_r <= ontime_mid_qi_ontime_r * ontime_mid_qi_mid_r;
    ontime_mid_iq_r <= ontime_mid_iq_ontime_r * ontime_mid_iq_mid_r;
  end

  function automatic logic signed [PAIR_W-1:0] term(logic signed [PRODUCT_W-1:0] product);
    return PAIR_W'(product >>> COARSE_PROD_TRUNC);
  endfunction

  // PAIR SUMS
  logic signed [PAIR_W-1:0] first_i_r;
  logic signed [PAIR_W-1:0] first_q_r;
  logic signed [PAIR_W-1:0] second_i_r;
  logic signed [PAIR_W-1:0] second_q_r;

  always_ff @(posedge i_clk) begin
    first_i_r  <= term(mid_prev_ii_r) + term(mid_prev_qq_r);
    first_q_r  <= term(mid_prev_qi_r) - term(mid_prev_iq_r);
    second_i_r <= term(ontime_mid_ii_r) + term(ontime_mid_qq_r);
    second_q_r <= term(ontime_mid_qi_r) - term(ontime_mid_iq_r);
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

endmodule
