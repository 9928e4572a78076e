// Polarity-decision phase detector behind a power gate.
module sdm_pd_detector
  import sdm_pkg::*;
  import sdm_carrier_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  logic signed [DATA_W-1:0] i_q_i,
    input  logic signed [DATA_W-1:0] i_q_q,
    input  logic        [ TAU_W-1:0] i_tau,
    input  mod_e                     i_mod,
    output logic                     o_valid,
    output logic                     o_active,
    output logic signed [PERR_W-1:0] o_err
);

  localparam int LATENCY = 5;
  localparam int POWER_W = 2 * DATA_W;
  localparam int CROSS_W = DATA_W;  // q_Q - q_I or q_Q + q_I
  localparam int GAIN_S_W = PD_GAIN_W + 1;
  localparam int PRODUCT_W = CROSS_W + PD_GAIN_W;  // the gain is at most 2^(PD_GAIN_W - 1)
  localparam int ROUND_SHIFT = 12;
  localparam int ROUNDED_W = PRODUCT_W - ROUND_SHIFT;
  localparam logic [PRODUCT_W-1:0] HALF_DOWN = PRODUCT_W'(2 ** (ROUND_SHIFT - 1) - 1);

  // Squares are cut at SQUARE_CUT into a high and an unsigned low half, h^2 2^(2 CUT) +
  // h l 2^(CUT + 1) + l^2. The first and the last do not overlap, so they sit side by side.
  localparam int SQUARE_CUT = DATA_W / 2;
  localparam int SQUARE_HIGH_W = DATA_W - SQUARE_CUT;
  localparam int MIDDLE_W = SQUARE_HIGH_W + SQUARE_CUT + 1;

  // The signed gain is cut at GAIN_CUT into a signed high and an unsigned low part.
  localparam int GAIN_CUT = PD_GAIN_W / 2;
  localparam int PART_W = CROSS_W + GAIN_CUT;  // the high part is at most 2^(GAIN_CUT - 1)

  typedef struct packed {
    logic [2*SQUARE_HIGH_W-1:0] high;
    logic signed [MIDDLE_W-1:0] middle;
    logic [2*SQUARE_CUT-1:0]    low;
  } square_parts_t;

  typedef struct packed {
    logic [POWER_W-1:0] outer;
    logic [POWER_W-1:0] middle;
  } square_words_t;

  typedef struct packed {
    logic [POWER_W-1:0] sum;
    logic [POWER_W-1:0] carry;
  } power_redundant_t;

  function automatic square_parts_t signed_parts(logic signed [DATA_W-1:0] value);
    logic signed [SQUARE_HIGH_W-1:0] high;
    logic [SQUARE_CUT-1:0] low;
    square_parts_t result;
    high = value[DATA_W-1:SQUARE_CUT];
    low = value[SQUARE_CUT-1:0];
    result.high = $unsigned((2 * SQUARE_HIGH_W)'(high) * (2 * SQUARE_HIGH_W)'(high));
    result.middle = MIDDLE_W'(high) * $signed({1'b0, low});
    result.low = (2 * SQUARE_CUT)'(low) * (2 * SQUARE_CUT)'(low);
    return result;
  endfunction

  function automatic square_parts_t unsigned_parts(logic [DATA_W-1:0] value);
    logic [SQUARE_HIGH_W-1:0] high;
    logic [SQUARE_CUT-1:0] low;
    square_parts_t result;
    high = value[DATA_W-1:SQUARE_CUT];
    low = value[SQUARE_CUT-1:0];
    result.high = (2 * SQUARE_HIGH_W)'(high) * (2 * SQUARE_HIGH_W)'(high);
    result.middle = $signed(MIDDLE_W'(high) * MIDDLE_W'(low));
    result.low = (2 * SQUARE_CUT)'(low) * (2 * SQUARE_CUT)'(low);
    return result;
  endfunction

  function automatic square_words_t words(square_parts_t value);
    square_words_t result;
    result.outer  = {value.high, value.low};
    result.middle = POWER_W'(value.middle) << (SQUARE_CUT + 1);
    return result;
  endfunction

  function automatic power_redundant_t compress(logic [POWER_W-1:0] a, logic [POWER_W-1:0] b,
                                                logic [POWER_W-1:0] c);
    power_redundant_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  logic [LATENCY-1:0] valid_r;

  // INPUT REGISTERS
  logic signed [DATA_W-1:0] q_i_r;
  logic signed [DATA_W-1:0] q_q_r;
  logic [TAU_W-1:0] tau_r;
  logic [PD_GAIN_W-1:0] gain_r;

  always_ff @(posedge i_clk) begin
    q_i_r  <= i_q_i;
    q_q_r  <= i_q_q;
    tau_r  <= i_tau;
    gain_r <= pd_gain(i_mod);
  end

  // SQUARE PARTS AND POLARITY CROSS TERM
  // d = s_I q_Q - s_Q q_I is split as s_I (q_Q -+ q_I). The sign s_I goes
  // into the gain, so that the multiply absorbs the negation. The cross term
  // subtracts the magnitudes of q_Q and q_I, so it fits the data width.
  square_parts_t parts_i_r;
  square_parts_t parts_q_r;
  square_parts_t parts_tau_r;
  logic signed [CROSS_W:0] cross_sum;
  logic signed [CROSS_W-1:0] cross_r;
  logic signed [GAIN_S_W-1:0] gain_signed_nxt;
  logic signed [GAIN_S_W-1:0] gain_signed_r;

  always_comb begin
    if (q_i_r[DATA_W-1] == q_q_r[DATA_W-1]) begin
      cross_sum = (CROSS_W + 1)'(q_q_r) - (CROSS_W + 1)'(q_i_r);
    end else begin
      cross_sum = (CROSS_W + 1)'(q_q_r) + (CROSS_W + 1)'(q_i_r);
    end
    if (q_i_r[DATA_W-1]) begin
      gain_signed_nxt = -$signed({1'b0, gain_r});
    end else begin
      gain_signed_nxt = $signed({1'b0, gain_r});
    end
  end

  always_ff @(posedge i_clk) begin
    parts_i_r     <= signed_parts(q_i_r);
    parts_q_r     <= signed_parts(q_q_r);
    parts_tau_r   <= unsigned_parts(tau_r);
    cross_r       <= CROSS_W'(cross_sum);
    gain_signed_r <= gain_signed_nxt;
  end

  // POWER, GATE AND GAIN PARTS
  // The power adds four words, reduced in carry-save form to one add. The
  // sums wrap at POWER_W bits, which is exact because both results fit.
  typedef logic signed [GAIN_CUT:0] factor_t;

  function automatic logic signed [PART_W-1:0] part(logic signed [CROSS_W-1:0] term,
                                                    factor_t factor);
    return PART_W'(term) * PART_W'(factor);
  endfunction

  square_words_t words_i;
  square_words_t words_q;
  square_words_t words_tau;
  power_redundant_t power_first;
  power_redundant_t power_second;
  logic [POWER_W-1:0] tau_square;
  logic [POWER_W-1:0] power_r;
  logic [POWER_W-1:0] gate_r;
  logic signed [PART_W-1:0] gain_high_r;
  logic signed [PART_W-1:0] gain_low_r;
  logic negative_r;

  always_comb begin
    words_i = words(parts_i_r);
    words_q = words(parts_q_r);
    words_tau = words(parts_tau_r);
    power_first = compress(words_i.outer, words_q.outer, words_i.middle);
    power_second = compress(power_first.sum, power_first.carry, words_q.middle);
    tau_square = words_tau.outer + words_tau.middle;
  end

  always_ff @(posedge i_clk) begin
    power_r <= power_second.sum + power_second.carry;
    gate_r <= tau_square >> 2;
    gain_high_r <= part(cross_r, factor_t'(gain_signed_r[GAIN_S_W-1:GAIN_CUT]));
    gain_low_r <= part(cross_r, {1'b0, gain_signed_r[GAIN_CUT-1:0]});
    negative_r <= cross_r != '0 && gain_signed_r != '0 &&
        cross_r[CROSS_W-1] != gain_signed_r[GAIN_S_W-1];
  end

  // GATE AND ROUNDING
  // Half away from zero, so a symmetric constellation sums to exactly zero.
  // The bias is 2^11 - 1 plus one for a positive product, which takes the
  // free low bit of the carry word.
  logic [PRODUCT_W-1:0] high_shifted;
  logic [PRODUCT_W-1:0] low_extended;
  logic [PRODUCT_W-1:0] round_sum;
  logic [PRODUCT_W-1:0] round_carry;
  logic signed [PRODUCT_W-1:0] biased;
  logic active_r;
  logic signed [ROUNDED_W-1:0] rounded_r;

  always_comb begin
    high_shifted = PRODUCT_W'(gain_high_r) << GAIN_CUT;
    low_extended = PRODUCT_W'(gain_low_r);
    round_sum = high_shifted ^ low_extended ^ HALF_DOWN;
    round_carry = ((high_shifted & low_extended) | (high_shifted & HALF_DOWN) |
        (low_extended & HALF_DOWN)) << 1;
    round_carry[0] = !negative_r;
    biased = $signed(round_sum + round_carry);
  end

  always_ff @(posedge i_clk) begin
    active_r  <= power_r > gate_r;
    rounded_r <= ROUNDED_W'(biased >>> ROUND_SHIFT);
  end

  // SATURATION AND OUTPUT
  logic signed [PERR_W-1:0] err;

  always_comb begin
    if (rounded_r > ROUNDED_W'(PERR_MAX)) begin
      err = PERR_MAX;
    end else if (rounded_r < ROUNDED_W'(PERR_MIN)) begin
      err = PERR_MIN;
    end else begin
      err = PERR_W'(rounded_r);
    end
  end

  always_ff @(posedge i_clk) begin
    o_active <= active_r;
    o_err    <= active_r ? err : PERR_W'(0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[LATENCY-1];

`ifndef SYNTHESIS
  idle_output_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !o_active |-> o_err == '0);
  cross_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cross_sum[CROSS_W] == cross_sum[CROSS_W-1]);
  gain_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gain_r <= PD_GAIN_W'(2 ** (PD_GAIN_W - 1)));
  fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid);
`endif

endmodule
