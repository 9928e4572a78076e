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
  localparam int CROSS_W = DATA_W + 1;  // q_Q - q_I or q_Q + q_I
  localparam int GAIN_S_W = PD_GAIN_W + 1;
  localparam int PRODUCT_W = CROSS_W + GAIN_S_W;
  localparam int ROUND_SHIFT = 12;
  localparam int ROUNDED_W = PRODUCT_W - ROUND_SHIFT + 1;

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

  // SQUARES AND POLARITY CROSS TERM
  // d = s_I q_Q - s_Q q_I is split as s_I (q_Q -+ q_I). The sign s_I goes
  // into the gain, so that the multiply absorbs the negation.
  logic [POWER_W-1:0] square_i_r;
  logic [POWER_W-1:0] square_q_r;
  logic [POWER_W-1:0] tau_square_r;
  logic signed [CROSS_W-1:0] cross_nxt;
  logic signed [CROSS_W-1:0] cross_r;
  logic signed [GAIN_S_W-1:0] gain_signed_nxt;
  logic signed [GAIN_S_W-1:0] gain_signed_r;

  always_comb begin
    if (q_i_r[DATA_W-1] == q_q_r[DATA_W-1]) begin
      cross_nxt = CROSS_W'(q_q_r) - CROSS_W'(q_i_r);
    end else begin
      cross_nxt = CROSS_W'(q_q_r) + CROSS_W'(q_i_r);
    end
    if (q_i_r[DATA_W-1]) begin
      gain_signed_nxt = -$signed({1'b0, gain_r});
    end else begin
      gain_signed_nxt = $signed({1'b0, gain_r});
    end
  end

  always_ff @(posedge i_clk) begin
    square_i_r    <= $unsigned(POWER_W'(q_i_r) * POWER_W'(q_i_r));
    square_q_r    <= $unsigned(POWER_W'(q_q_r) * POWER_W'(q_q_r));
    tau_square_r  <= POWER_W'(tau_r) * POWER_W'(tau_r);
    cross_r       <= cross_nxt;
    gain_signed_r <= gain_signed_nxt;
  end

  // POWER SUM AND GAIN MULTIPLY
  logic [POWER_W-1:0] power_r;
  logic [POWER_W-1:0] gate_r;
  logic signed [PRODUCT_W-1:0] product_r;

  always_ff @(posedge i_clk) begin
    power_r   <= square_i_r + square_q_r;
    gate_r    <= tau_square_r >> 2;
    product_r <= PRODUCT_W'(cross_r) * PRODUCT_W'(gain_signed_r);
  end

  // GATE AND ROUNDING
  logic active_r;
  logic signed [PRODUCT_W-1:0] bias;
  logic signed [ROUNDED_W-1:0] rounded;
  logic signed [PERR_W-1:0] err_nxt;
  logic signed [PERR_W-1:0] err_r;

  always_comb begin
    // Half away from zero, so a symmetric constellation sums to exactly zero
    bias = (PRODUCT_W'(1) <<< (ROUND_SHIFT - 1)) - ((product_r < 0) ? PRODUCT_W'(1) : '0);
    rounded = ROUNDED_W'((product_r + bias) >>> ROUND_SHIFT);
    if (rounded > ROUNDED_W'(PERR_MAX)) begin
      err_nxt = PERR_MAX;
    end else if (rounded < ROUNDED_W'(PERR_MIN)) begin
      err_nxt = PERR_MIN;
    end else begin
      err_nxt = PERR_W'(rounded);
    end
  end

  always_ff @(posedge i_clk) begin
    active_r <= power_r > gate_r;
    err_r    <= err_nxt;
  end

  // OUTPUT
  always_ff @(posedge i_clk) begin
    o_active <= active_r;
    o_err    <= active_r ? err_r : PERR_W'(0);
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
  fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid);
`endif

endmodule
