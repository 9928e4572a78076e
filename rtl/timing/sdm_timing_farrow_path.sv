// One cubic Lagrange Farrow datapath in Horner form, for I and Q.
module sdm_timing_farrow_path
  import sdm_pkg::*;
  import sdm_timing_pkg::*;
(
    input  logic            i_clk,
    input  iq_t             i_xm1,
    input  iq_t             i_x0,
    input  iq_t             i_x1,
    input  iq_t             i_x2,
    input  logic [MU_W-1:0] i_mu,
    output iq_t             o_y
);

  localparam int SIXTH_W = sdm_timing_coef_pkg::FARROW_SIXTH_FRAC_W;
  localparam int SCALE_SHIFT = SIXTH_W - MU_SHIFT;

  typedef logic signed [PRE_W-1:0] diff_t;
  typedef logic signed [HORNER_W-1:0] horner_t;
  typedef logic signed [HORNER_W+MU_W:0] product_t;
  typedef logic signed [HORNER_W+MU_W-MU_SHIFT:0] partial_t;

  typedef struct packed {
    horner_t e;
    horner_t d;
    horner_t s;
    horner_t x0;
  } stage1_t;

  typedef struct packed {
    horner_t e;
    horner_t t;
    horner_t d3;
    horner_t d9;
    horner_t x0;
  } stage2_t;

  typedef struct packed {
    horner_t k3;
    horner_t k2;
    horner_t g;
    horner_t k0;
  } stage3_t;

  stage1_t s1_i_r;
  stage1_t s1_q_r;
  stage2_t s2_i_r;
  stage2_t s2_q_r;
  stage3_t s3_i_r;
  stage3_t s3_q_r;
  horner_t k2_i_r;  // k2 for the first Horner add
  horner_t k2_q_r;
  horner_t k1_i_r[4:6];
  horner_t k1_q_r[4:6];
  horner_t k0_i_r[4:8];
  horner_t k0_q_r[4:8];
  partial_t q_i_r;
  partial_t q_q_r;
  logic [7:1][MU_W-1:0] mu_i_r;  // phase for the I multipliers
  logic [7:1][MU_W-1:0] mu_q_r;  // phase for the Q multipliers
  partial_t q2_i_r;
  partial_t q2_q_r;
  partial_t q1_i_r;
  partial_t q1_q_r;
  partial_t q0_i_r;
  partial_t q0_q_r;
  horner_t h2_i_r;
  horner_t h2_q_r;
  horner_t h1_i_r;
  horner_t h1_q_r;
  horner_t h0_i_r;
  horner_t h0_q_r;
  iq_t y_r;

  // Horner product of stage 4, 6 and 8, then the add of stage 5, 7 and 9
  function automatic partial_t horner_mul(horner_t value, logic [MU_W-1:0] mu);
    product_t product;
    product = value * $signed({1'b0, mu});
    return partial_t'(product >>> MU_SHIFT);
  endfunction

  function automatic horner_t horner_add(partial_t q, horner_t coefficient);
    partial_t sum;
    sum = q + ((partial_t'(coefficient) <<< MU_SHIFT) | partial_t'(1 <<< (MU_SHIFT - 1)));
    return horner_t'(sum >>> MU_SHIFT);
  endfunction

  function automatic partial_t scale_mul(horner_t value);
    product_t product;
    product = product_t'(value) * product_t'(sdm_timing_coef_pkg::FARROW_SIXTH);
    return partial_t'(product >>> SCALE_SHIFT);
  endfunction

  function automatic logic signed [DATA_W-1:0] scale_round(partial_t q);
    partial_t rounded;
    rounded = (q + partial_t'(1 <<< (MU_SHIFT - 1))) >>> MU_SHIFT;
    if (rounded > partial_t'(2 ** (DATA_W - 1) - 1)) return DATA_W'(2 ** (DATA_W - 1) - 1);
    if (rounded < -partial_t'(2 ** (DATA_W - 1))) return DATA_W'(-(2 ** (DATA_W - 1)));
    return rounded[DATA_W-1:0];
  endfunction

  function automatic stage1_t step1(logic signed [DATA_W-1:0] xm1, logic signed [DATA_W-1:0] x0,
                                    logic signed [DATA_W-1:0] x1, logic signed [DATA_W-1:0] x2);
    stage1_t out;
    out.e  = horner_t'(x2) - horner_t'(xm1);
    out.d  = horner_t'(x1) - horner_t'(x0);
    out.s  = horner_t'(xm1) + horner_t'(x1);
    out.x0 = horner_t'(x0);
    return out;
  endfunction

  function automatic stage2_t step2(stage1_t in);
    stage2_t out;
    out.e  = in.e;
    out.t  = in.s - (in.x0 <<< 1);
    out.d3 = in.d + (in.d <<< 1);
    out.d9 = in.d + (in.d <<< 3);
    out.x0 = in.x0;
    return out;
  endfunction

  function automatic stage3_t step3(stage2_t in);
    stage3_t out;
    out.k3 = in.e - in.d3;
    out.k2 = in.t + (in.t <<< 1);
    out.g  = in.d9 - in.e;
    out.k0 = (in.x0 <<< 1) + (in.x0 <<< 2);
    return out;
  endfunction

  // COEFFICIENTS
  always_ff @(posedge i_clk) begin
    s1_i_r <= step1(i_xm1.i, i_x0.i, i_x1.i, i_x2.i);
    s1_q_r <= step1(i_xm1.q, i_x0.q, i_x1.q, i_x2.q);

    s2_i_r <= step2(s1_i_r);
    s2_q_r <= step2(s1_q_r);

    s3_i_r <= step3(s2_i_r);
    s3_q_r <= step3(s2_q_r);
  end

  // PHASE DELAY
  // The I and Q multipliers each take mu from their own register chain, because one register
  // driving both missed 575 MHz. The keep attribute stops synthesis from merging the chains.
  (* keep *)
  always_ff @(posedge i_clk) begin
    mu_i_r[1] <= i_mu;
    for (int n = 2; n < 8; n++) mu_i_r[n] <= mu_i_r[n-1];
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    mu_q_r[1] <= i_mu;
    for (int n = 2; n < 8; n++) mu_q_r[n] <= mu_q_r[n-1];
  end

  // HORNER STEPS
  always_ff @(posedge i_clk) begin
    // stage 4: k3 x mu, k1 formed beside it
    q_i_r <= horner_mul(s3_i_r.k3, mu_i_r[3]);
    q_q_r <= horner_mul(s3_q_r.k3, mu_q_r[3]);
    k1_i_r[4] <= s3_i_r.g - s3_i_r.k2;
    k1_q_r[4] <= s3_q_r.g - s3_q_r.k2;
    k2_i_r <= s3_i_r.k2;
    k2_q_r <= s3_q_r.k2;
    k0_i_r[4] <= s3_i_r.k0;
    k0_q_r[4] <= s3_q_r.k0;
    for (int n = 5; n < 7; n++) begin
      k1_i_r[n] <= k1_i_r[n-1];
      k1_q_r[n] <= k1_q_r[n-1];
    end
    for (int n = 5; n < 9; n++) begin
      k0_i_r[n] <= k0_i_r[n-1];
      k0_q_r[n] <= k0_q_r[n-1];
    end
  end

  always_ff @(posedge i_clk) begin
    h2_i_r <= horner_add(q_i_r, k2_i_r);
    h2_q_r <= horner_add(q_q_r, k2_q_r);

    q2_i_r <= horner_mul(h2_i_r, mu_i_r[5]);
    q2_q_r <= horner_mul(h2_q_r, mu_q_r[5]);

    h1_i_r <= horner_add(q2_i_r, k1_i_r[6]);
    h1_q_r <= horner_add(q2_q_r, k1_q_r[6]);

    q1_i_r <= horner_mul(h1_i_r, mu_i_r[7]);
    q1_q_r <= horner_mul(h1_q_r, mu_q_r[7]);

    h0_i_r <= horner_add(q1_i_r, k0_i_r[8]);
    h0_q_r <= horner_add(q1_q_r, k0_q_r[8]);

    q0_i_r <= scale_mul(h0_i_r);
    q0_q_r <= scale_mul(h0_q_r);

    y_r.i  <= scale_round(q0_i_r);
    y_r.q  <= scale_round(q0_q_r);
  end

  assign o_y = y_r;

endmodule
