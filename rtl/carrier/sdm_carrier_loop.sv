// Second-order carrier loop update with a window-limited integrator.
module sdm_carrier_loop
  import sdm_pkg::*;
  import sdm_carrier_pkg::*;
(
    input  logic                          i_clk,
    input  logic signed [     PERR_W-1:0] i_err,
    input  logic        [LOOP_MANT_W-1:0] i_gain,    // zero when frozen or held
    input  logic                          i_hold,    // phase held
    input  logic        [SHIFT_SUM_W-1:0] i_kp,      // Kp plus the gain shift
    input  logic        [SHIFT_SUM_W-1:0] i_ki,      // Ki plus the gain shift
    input  logic        [    PHASE_W-1:0] i_phase,
    input  logic signed [     FREQ_W-1:0] i_dev,     // integrator minus the centre
    input  logic signed [    PHASE_W-1:0] i_centre,
    input  logic        [    PHASE_W-1:0] i_window,
    output logic        [    PHASE_W-1:0] o_phase,
    output logic signed [     FREQ_W-1:0] o_dev,
    output logic signed [    PHASE_W-1:0] o_freq
);

  localparam int LOW_W = FREQ_FRAC_W;
  localparam int HIGH_W = PHASE_W;
  localparam int WINDOW_LIMIT_BIT = PHASE_W - 2;  // half-width at most 2^30, a quarter of Rs

  // INPUT GAIN
  logic signed [LOOP_PROD_W-1:0] product_r;
  logic [SHIFT_SUM_W-1:0] kp_r;
  logic [SHIFT_SUM_W-1:0] ki_r;
  logic hold_0_r;
  logic [PHASE_W-1:0] phase_0_r;
  logic signed [FREQ_W-1:0] dev_0_r;
  logic signed [PHASE_W-1:0] centre_0_r;
  logic signed [PHASE_W-1:0] window_0_r;

  always_ff @(posedge i_clk) begin
    product_r  <= i_err * $signed({1'b0, i_gain});
    kp_r       <= i_kp;
    ki_r       <= i_ki;
    hold_0_r   <= i_hold;
    phase_0_r  <= i_phase;
    dev_0_r    <= i_dev;
    centre_0_r <= i_centre;
    if (i_window[PHASE_W-1:WINDOW_LIMIT_BIT] != '0) begin
      window_0_r <= 2 ** WINDOW_LIMIT_BIT;
    end else begin
      window_0_r <= $signed(i_window);
    end
  end

  // GAIN SHIFTS
  logic signed [PHASE_W-1:0] prop_r;
  logic signed [FREQ_W-1:0] inc_r;
  logic hold_1_r;
  logic [PHASE_W-1:0] phase_1_r;
  logic signed [FREQ_W-1:0] dev_1_r;
  logic signed [PHASE_W-1:0] centre_1_r;
  logic signed [PHASE_W-1:0] window_1_r;

  always_ff @(posedge i_clk) begin
    prop_r     <= PHASE_W'($signed({product_r, {PROP_SHIFT{1'b0}}}) >>> kp_r);
    inc_r      <= $signed({product_r, {INTEG_SHIFT{1'b0}}}) >>> ki_r;
    hold_1_r   <= hold_0_r;
    phase_1_r  <= phase_0_r;
    dev_1_r    <= dev_0_r;
    centre_1_r <= centre_0_r;
    window_1_r <= window_0_r;
  end

  // INTEGRATOR ADD, SPLIT AT THE FRACTION
  logic [LOW_W:0] low_sum_r;
  logic signed [HIGH_W-1:0] high_part_r;
  logic [PHASE_W-1:0] phase_prop_r;
  logic signed [PHASE_W-1:0] window_2_r;
  logic signed [PHASE_W-1:0] window_neg_2_r;
  logic hold_2_r;
  logic [PHASE_W-1:0] phase_2_r;
  logic signed [PHASE_W-1:0] centre_2_r;

  always_ff @(posedge i_clk) begin
    low_sum_r      <= {1'b0, dev_1_r[LOW_W-1:0]} + {1'b0, inc_r[LOW_W-1:0]};
    high_part_r    <= dev_1_r[FREQ_W-1:LOW_W] + inc_r[FREQ_W-1:LOW_W];
    phase_prop_r   <= phase_1_r + prop_r;
    window_2_r     <= window_1_r;
    window_neg_2_r <= -window_1_r;
    hold_2_r       <= hold_1_r;
    phase_2_r      <= phase_1_r;
    centre_2_r     <= centre_1_r;
  end

  // CARRY INTO THE INTEGER PART
  logic signed [HIGH_W-1:0] high_3_r;
  logic [LOW_W-1:0] low_3_r;
  logic [PHASE_W-1:0] phase_prop_3_r;
  logic signed [PHASE_W-1:0] window_3_r;
  logic signed [PHASE_W-1:0] window_neg_3_r;
  logic hold_3_r;
  logic [PHASE_W-1:0] phase_3_r;
  logic signed [PHASE_W-1:0] centre_3_r;

  always_ff @(posedge i_clk) begin
    high_3_r       <= high_part_r + HIGH_W'(low_sum_r[LOW_W]);
    low_3_r        <= low_sum_r[LOW_W-1:0];
    phase_prop_3_r <= phase_prop_r;
    window_3_r     <= window_2_r;
    window_neg_3_r <= window_neg_2_r;
    hold_3_r       <= hold_2_r;
    phase_3_r      <= phase_2_r;
    centre_3_r     <= centre_2_r;
  end

  // WINDOW COMPARE
  logic above_r;
  logic below_r;
  logic signed [FREQ_W-1:0] dev_4_r;
  logic [PHASE_W-1:0] phase_prop_4_r;
  logic signed [PHASE_W-1:0] window_4_r;
  logic signed [PHASE_W-1:0] window_neg_4_r;
  logic hold_4_r;
  logic [PHASE_W-1:0] phase_4_r;
  logic signed [PHASE_W-1:0] centre_4_r;

  always_ff @(posedge i_clk) begin
    above_r        <= high_3_r > window_3_r;
    below_r        <= high_3_r < window_neg_3_r;
    dev_4_r        <= {high_3_r, low_3_r};
    phase_prop_4_r <= phase_prop_3_r;
    window_4_r     <= window_3_r;
    window_neg_4_r <= window_neg_3_r;
    hold_4_r       <= hold_3_r;
    phase_4_r      <= phase_3_r;
    centre_4_r     <= centre_3_r;
  end

  // CLAMP AND LOOP FREQUENCY
  // The clamp saturates the integer part at the window, ahead of the one
  // add of this stage.
  logic signed [HIGH_W-1:0] high_clamped;
  logic signed [PHASE_W-1:0] freq_5_r;
  logic signed [FREQ_W-1:0] dev_5_r;
  logic [PHASE_W-1:0] phase_prop_5_r;
  logic hold_5_r;
  logic [PHASE_W-1:0] phase_5_r;

  always_comb begin
    if (above_r) begin
      high_clamped = window_4_r;
    end else if (below_r) begin
      high_clamped = window_neg_4_r;
    end else begin
      high_clamped = dev_4_r[FREQ_W-1:LOW_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (above_r) begin
      dev_5_r <= {window_4_r, {LOW_W{1'b1}}};
    end else if (below_r) begin
      dev_5_r <= {window_neg_4_r, {LOW_W{1'b0}}};
    end else begin
      dev_5_r <= dev_4_r;
    end
    freq_5_r       <= centre_4_r + high_clamped;
    phase_prop_5_r <= phase_prop_4_r;
    hold_5_r       <= hold_4_r;
    phase_5_r      <= phase_4_r;
  end

  // PHASE STEP
  always_ff @(posedge i_clk) begin
    o_phase <= hold_5_r ? phase_5_r : phase_prop_5_r + freq_5_r;
    o_dev   <= dev_5_r;
    o_freq  <= freq_5_r;
  end

endmodule
