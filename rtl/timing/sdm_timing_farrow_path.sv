// One cubic Lagrange Farrow datapath in Horner form, for I and Q.
module sdm_timing_farrow_path
  import sdm_pkg::*;
  import sdm_timing_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  iq_t             i_xm1,
    input  iq_t             i_x0,
    input  iq_t             i_x1,
    input  iq_t             i_x2,
    input  logic [MU_W-1:0] i_mu,
    output iq_t             o_y
);

  localparam int SIXTH_W = sdm_timing_coef_pkg::FARROW_SIXTH_FRAC_W;
  localparam int SCALE_SHIFT = SIXTH_W - MU_SHIFT;
  localparam int MU_PARTS = 4;
  localparam int MU_PART_W = MU_W / MU_PARTS;

  // One sixth cut at the product shift, so the high part's product needs no shift
  localparam logic [SIXTH_W-2:0] SIXTH = sdm_timing_coef_pkg::FARROW_SIXTH;
  localparam int SIXTH_HIGH = int'(SIXTH[SIXTH_W-2:SCALE_SHIFT]);
  localparam int SIXTH_LOW = int'(SIXTH[SCALE_SHIFT-1:0]);

  typedef logic signed [PRE_W-1:0] diff_t;
  typedef logic signed [HORNER_W-1:0] horner_t;
  typedef logic signed [HORNER_W+MU_W:0] product_t;
  typedef logic signed [HORNER_W+MU_W-MU_SHIFT:0] partial_t;
  typedef logic signed [HORNER_W+MU_PART_W:0] part_t;  // product of one part of mu
  typedef part_t [MU_PARTS-1:0] parts_t;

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
  horner_t k2_i_r[4:5];  // k2 for the first Horner add
  horner_t k2_q_r[4:5];
  horner_t k1_i_r[4:8];
  horner_t k1_q_r[4:8];
  horner_t k0_i_r[4:11];
  horner_t k0_q_r[4:11];
  parts_t q_parts_i_r;
  parts_t q_parts_q_r;
  parts_t q2_parts_i_r;
  parts_t q2_parts_q_r;
  parts_t q1_parts_i_r;
  parts_t q1_parts_q_r;
  partial_t q0_high_i_r;
  partial_t q0_high_q_r;
  partial_t q0_low_i_r;
  partial_t q0_low_q_r;
  partial_t q_i_r;
  partial_t q_q_r;
  logic [9:1][MU_W-1:0] mu_i_r;  // phase for the I multipliers
  logic [9:1][MU_W-1:0] mu_q_r;  // phase for the Q multipliers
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

  // Horner part products of stages 4, 7 and 10, their sum in stages 5, 8 and 11, and the add
  // of stages 6, 9 and 12. Quarters of mu keep each product four rows deep, because the halves
  // missed 575 MHz in the full design. The sum keeps every bit below the product shift, so it
  // is the whole product shifted.
  function automatic parts_t horner_parts(horner_t value, logic [MU_W-1:0] mu);
    parts_t parts;
    for (int part = 0; part < MU_PARTS; part++) begin
      parts[part] = value * $signed({1'b0, mu[part*MU_PART_W+:MU_PART_W]});
    end
    return parts;
  endfunction

  function automatic partial_t horner_sum(parts_t parts);
    product_t sum;
    sum = '0;
    for (int part = 0; part < MU_PARTS; part++) begin
      sum += product_t'(parts[part]) <<< (part * MU_PART_W);
    end
    return partial_t'(sum >>> MU_SHIFT);
  endfunction

  function automatic horner_t horner_add(partial_t q, horner_t coefficient);
    partial_t sum;
    sum = q + ((partial_t'(coefficient) <<< MU_SHIFT) | partial_t'(1 <<< (MU_SHIFT - 1)));
    return horner_t'(sum >>> MU_SHIFT);
  endfunction

  // Scale product halves of stage 13 and their sum in stage 14
  function automatic partial_t scale_high(horner_t value);
    return partial_t'(value) * partial_t'(SIXTH_HIGH);
  endfunction

  function automatic partial_t scale_low(horner_t value);
    product_t product;
    product = product_t'(value) * product_t'(SIXTH_LOW);
    return partial_t'(product >>> SCALE_SHIFT);
  endfunction

  function automatic logic signed [DATA_W-1:0] scale_round(partial_t q);
    partial_t rounded;
    logic signed [DATA_W-1:0] limited;
    rounded = (q + partial_t'(1 <<< (MU_SHIFT - 1))) >>> MU_SHIFT;
    if (rounded > partial_t'(2 ** (DATA_W - 1) - 1)) limited = DATA_W'(2 ** (DATA_W - 1) - 1);
    else if (rounded < -partial_t'(2 ** (DATA_W - 1))) limited = DATA_W'(-(2 ** (DATA_W - 1)));
    else limited = rounded[DATA_W-1:0];
    return limited;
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
    for (int n = 2; n < 10; n++) mu_i_r[n] <= mu_i_r[n-1];
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    mu_q_r[1] <= i_mu;
    for (int n = 2; n < 10; n++) mu_q_r[n] <= mu_q_r[n-1];
  end

  // HORNER STEPS
  always_ff @(posedge i_clk) begin
    // stage 4: k3 x mu, k1 formed beside it
    q_parts_i_r <= horner_parts(s3_i_r.k3, mu_i_r[3]);
    q_parts_q_r <= horner_parts(s3_q_r.k3, mu_q_r[3]);
    k1_i_r[4]   <= s3_i_r.g - s3_i_r.k2;
    k1_q_r[4]   <= s3_q_r.g - s3_q_r.k2;
    k2_i_r[4]   <= s3_i_r.k2;
    k2_q_r[4]   <= s3_q_r.k2;
    k0_i_r[4]   <= s3_i_r.k0;
    k0_q_r[4]   <= s3_q_r.k0;
    k2_i_r[5]   <= k2_i_r[4];
    k2_q_r[5]   <= k2_q_r[4];
    for (int n = 5; n < 9; n++) begin
      k1_i_r[n] <= k1_i_r[n-1];
      k1_q_r[n] <= k1_q_r[n-1];
    end
    for (int n = 5; n < 12; n++) begin
      k0_i_r[n] <= k0_i_r[n-1];
      k0_q_r[n] <= k0_q_r[n-1];
    end
  end

  always_ff @(posedge i_clk) begin
    q_i_r <= horner_sum(q_parts_i_r);
    q_q_r <= horner_sum(q_parts_q_r);

    h2_i_r <= horner_add(q_i_r, k2_i_r[5]);
    h2_q_r <= horner_add(q_q_r, k2_q_r[5]);

    q2_parts_i_r <= horner_parts(h2_i_r, mu_i_r[6]);
    q2_parts_q_r <= horner_parts(h2_q_r, mu_q_r[6]);

    q2_i_r <= horner_sum(q2_parts_i_r);
    q2_q_r <= horner_sum(q2_parts_q_r);

    h1_i_r <= horner_add(q2_i_r, k1_i_r[8]);
    h1_q_r <= horner_add(q2_q_r, k1_q_r[8]);

    q1_parts_i_r <= horner_parts(h1_i_r, mu_i_r[9]);
    q1_parts_q_r <= horner_parts(h1_q_r, mu_q_r[9]);

    q1_i_r <= horner_sum(q1_parts_i_r);
    q1_q_r <= horner_sum(q1_parts_q_r);

    h0_i_r <= horner_add(q1_i_r, k0_i_r[11]);
    h0_q_r <= horner_add(q1_q_r, k0_q_r[11]);

    q0_high_i_r <= scale_high(h0_i_r);
    q0_high_q_r <= scale_high(h0_q_r);
    q0_low_i_r <= scale_low(h0_i_r);
    q0_low_q_r <= scale_low(h0_q_r);

    q0_i_r <= q0_high_i_r + q0_low_i_r;
    q0_q_r <= q0_high_q_r + q0_low_q_r;

    y_r.i <= scale_round(q0_i_r);
    y_r.q <= scale_round(q0_q_r);
  end

  assign o_y = y_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic settled_r;  // the product halves were loaded since reset
  partial_t q_whole_i_r;  // whole products, beside the halves
  partial_t q_whole_q_r;
  partial_t q2_whole_i_r;
  partial_t q2_whole_q_r;
  partial_t q1_whole_i_r;
  partial_t q1_whole_q_r;
  partial_t q0_whole_i_r;
  partial_t q0_whole_q_r;

  function automatic partial_t horner_whole(horner_t value, logic [MU_W-1:0] mu);
    product_t product;
    product = value * $signed({1'b0, mu});
    return partial_t'(product >>> MU_SHIFT);
  endfunction

  function automatic partial_t scale_whole(horner_t value);
    product_t product;
    product = product_t'(value) * product_t'(sdm_timing_coef_pkg::FARROW_SIXTH);
    return partial_t'(product >>> SCALE_SHIFT);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) settled_r <= 1'b0;
    else settled_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    q_whole_i_r  <= horner_whole(s3_i_r.k3, mu_i_r[3]);
    q_whole_q_r  <= horner_whole(s3_q_r.k3, mu_q_r[3]);
    q2_whole_i_r <= horner_whole(h2_i_r, mu_i_r[6]);
    q2_whole_q_r <= horner_whole(h2_q_r, mu_q_r[6]);
    q1_whole_i_r <= horner_whole(h1_i_r, mu_i_r[9]);
    q1_whole_q_r <= horner_whole(h1_q_r, mu_q_r[9]);
    q0_whole_i_r <= scale_whole(h0_i_r);
    q0_whole_q_r <= scale_whole(h0_q_r);
  end

  partial_t q_split_i;
  partial_t q_split_q;
  partial_t q2_split_i;
  partial_t q2_split_q;
  partial_t q1_split_i;
  partial_t q1_split_q;

  always_comb begin
    q_split_i  = horner_sum(q_parts_i_r);
    q_split_q  = horner_sum(q_parts_q_r);
    q2_split_i = horner_sum(q2_parts_i_r);
    q2_split_q = horner_sum(q2_parts_q_r);
    q1_split_i = horner_sum(q1_parts_i_r);
    q1_split_q = horner_sum(q1_parts_q_r);
  end

  a_horner_products :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      settled_r |-> q_split_i == q_whole_i_r && q_split_q == q_whole_q_r
      && q2_split_i == q2_whole_i_r && q2_split_q == q2_whole_q_r
      && q1_split_i == q1_whole_i_r && q1_split_q == q1_whole_q_r);

  a_scale_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      settled_r |-> q0_high_i_r + q0_low_i_r == q0_whole_i_r
      && q0_high_q_r + q0_low_q_r == q0_whole_q_r);
`endif

endmodule
