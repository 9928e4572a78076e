// Second-order carrier loop update with a window-limited integrator.
module sdm_carrier_loop
  import sdm_pkg::*;
  import sdm_carrier_pkg::*;
(
    input  logic                      i_clk,
    input  logic signed [ PERR_W-1:0] i_err,
    input  logic                      i_freeze,  // zero error, phase keeps stepping
    input  logic                      i_hold,    // zero error, phase held
    input  logic        [ GAIN_W-1:0] i_kp,
    input  logic        [ GAIN_W-1:0] i_ki,
    input  logic        [PHASE_W-1:0] i_phase,
    input  logic signed [ FREQ_W-1:0] i_dev,     // integrator minus the centre
    input  logic signed [PHASE_W-1:0] i_centre,
    input  logic        [PHASE_W-1:0] i_window,
    input  logic signed [PHASE_W-1:0] i_mean,    // leaky mean of the proportional step
    input  logic        [  PIN_W-1:0] i_pin,     // jobs left pinned at the window edge
    output logic        [PHASE_W-1:0] o_phase,
    output logic signed [ FREQ_W-1:0] o_dev,
    output logic signed [PHASE_W-1:0] o_freq,
    output logic signed [PHASE_W-1:0] o_mean,
    output logic        [  PIN_W-1:0] o_pin,
    output logic signed [PHASE_W-1:0] o_applied  // loop frequency plus the mean step
);

  localparam int LOW_W = FREQ_FRAC_W;
  localparam int HIGH_W = PHASE_W;
  localparam int MEAN_STEP_W = PHASE_W - MEAN_SHIFT + 1;  // trunc(prop - mean, 8)
  localparam int WINDOW_LIMIT_BIT = PHASE_W - 2;  // half-width at most 2^30, a quarter of Rs

  // GAIN SHIFTS
  logic signed [PERR_W-1:0] err;
  logic signed [PHASE_W-1:0] prop_r;
  logic signed [FREQ_W-1:0] inc_r;
  logic hold_0_r;
  logic [PHASE_W-1:0] phase_0_r;
  logic signed [FREQ_W-1:0] dev_0_r;
  logic signed [PHASE_W-1:0] centre_0_r;
  logic signed [PHASE_W-1:0] window_0_r;
  logic signed [PHASE_W-1:0] mean_0_r;
  logic [PIN_W-1:0] pin_0_r;

  always_comb begin
    err = (i_freeze || i_hold) ? PERR_W'(0) : i_err;
  end

  always_ff @(posedge i_clk) begin
    prop_r     <= $signed({err, {PROP_SHIFT{1'b0}}}) >>> i_kp;
    inc_r      <= FREQ_W'($signed({err, {INTEG_SHIFT{1'b0}}}) >>> i_ki);
    hold_0_r   <= i_hold;
    phase_0_r  <= i_phase;
    dev_0_r    <= i_dev;
    centre_0_r <= i_centre;
    mean_0_r   <= i_mean;
    pin_0_r    <= i_pin;
    if (i_window[PHASE_W-1:WINDOW_LIMIT_BIT] != '0) begin
      window_0_r <= 2 ** WINDOW_LIMIT_BIT;
    end else begin
      window_0_r <= $signed(i_window);
    end
  end

  // INTEGRATOR ADD, SPLIT AT THE FRACTION
  logic [LOW_W:0] low_sum_r;
  logic signed [HIGH_W-1:0] high_part_r;
  logic [PHASE_W-1:0] phase_prop_r;
  logic signed [PHASE_W-1:0] window_1_r;
  logic signed [PHASE_W-1:0] window_neg_1_r;
  logic hold_1_r;
  logic [PHASE_W-1:0] phase_1_r;
  logic signed [PHASE_W-1:0] centre_1_r;
  logic signed [MEAN_STEP_W-1:0] mean_step_r;  // step of the mean less one
  logic mean_carry_r;  // low bytes of prop and mean leave no borrow
  logic signed [PHASE_W-1:0] mean_1_r;
  logic [PIN_W-1:0] pin_1_r;

  // The mean step trunc(prop - mean, 8) is split at bit 8. The high parts give the step less
  // one as high(prop) + ~high(mean), and the compare of the low bytes adds the one back as the
  // carry into the mean's add.
  logic signed [MEAN_STEP_W-1:0] prop_high;
  logic signed [MEAN_STEP_W-1:0] mean_high_not;

  assign prop_high = {prop_r[PHASE_W-1], prop_r[PHASE_W-1:MEAN_SHIFT]};
  assign mean_high_not = ~{mean_0_r[PHASE_W-1], mean_0_r[PHASE_W-1:MEAN_SHIFT]};

  always_ff @(posedge i_clk) begin
    low_sum_r      <= {1'b0, dev_0_r[LOW_W-1:0]} + {1'b0, inc_r[LOW_W-1:0]};
    high_part_r    <= dev_0_r[FREQ_W-1:LOW_W] + inc_r[FREQ_W-1:LOW_W];
    phase_prop_r   <= phase_0_r + prop_r;
    window_1_r     <= window_0_r;
    window_neg_1_r <= -window_0_r;
    hold_1_r       <= hold_0_r;
    phase_1_r      <= phase_0_r;
    centre_1_r     <= centre_0_r;
    mean_step_r    <= prop_high + mean_high_not;
    mean_carry_r   <= prop_r[MEAN_SHIFT-1:0] >= mean_0_r[MEAN_SHIFT-1:0];
    mean_1_r       <= mean_0_r;
    pin_1_r        <= (pin_0_r == '0) ? '0 : pin_0_r - PIN_W'(1);
  end

  // CARRY INTO THE INTEGER PART
  logic signed [HIGH_W-1:0] high_2_r;
  logic [LOW_W-1:0] low_2_r;
  logic [PHASE_W-1:0] phase_prop_2_r;
  logic signed [PHASE_W-1:0] window_2_r;
  logic signed [PHASE_W-1:0] window_neg_2_r;
  logic hold_2_r;
  logic [PHASE_W-1:0] phase_2_r;
  logic signed [PHASE_W-1:0] centre_2_r;
  logic signed [PHASE_W-1:0] mean_2_r;
  logic [PIN_W-1:0] pin_2_r;

  always_ff @(posedge i_clk) begin
    high_2_r       <= high_part_r + HIGH_W'(low_sum_r[LOW_W]);
    low_2_r        <= low_sum_r[LOW_W-1:0];
    phase_prop_2_r <= phase_prop_r;
    window_2_r     <= window_1_r;
    window_neg_2_r <= window_neg_1_r;
    hold_2_r       <= hold_1_r;
    phase_2_r      <= phase_1_r;
    centre_2_r     <= centre_1_r;
    mean_2_r       <= mean_1_r + PHASE_W'(mean_step_r) + PHASE_W'(mean_carry_r);
    pin_2_r        <= pin_1_r;
  end

  // WINDOW COMPARE
  logic above_r;
  logic below_r;
  logic signed [FREQ_W-1:0] dev_3_r;
  logic [PHASE_W-1:0] phase_prop_3_r;
  logic signed [PHASE_W-1:0] window_3_r;
  logic signed [PHASE_W-1:0] window_neg_3_r;
  logic hold_3_r;
  logic [PHASE_W-1:0] phase_3_r;
  logic signed [PHASE_W-1:0] centre_3_r;
  logic signed [PHASE_W-1:0] mean_3_r;
  logic [PIN_W-1:0] pin_3_r;

  always_ff @(posedge i_clk) begin
    above_r        <= high_2_r > window_2_r;
    below_r        <= high_2_r < window_neg_2_r;
    dev_3_r        <= {high_2_r, low_2_r};
    phase_prop_3_r <= phase_prop_2_r;
    window_3_r     <= window_2_r;
    window_neg_3_r <= window_neg_2_r;
    hold_3_r       <= hold_2_r;
    phase_3_r      <= phase_2_r;
    centre_3_r     <= centre_2_r;
    mean_3_r       <= mean_2_r;
    pin_3_r        <= pin_2_r;
  end

  // CLAMP
  logic signed [FREQ_W-1:0] dev_4_r;
  logic [PHASE_W-1:0] phase_prop_4_r;
  logic hold_4_r;
  logic [PHASE_W-1:0] phase_4_r;
  logic signed [PHASE_W-1:0] centre_4_r;
  logic signed [PHASE_W-1:0] mean_4_r;
  logic [PIN_W-1:0] pin_4_r;

  always_ff @(posedge i_clk) begin
    if (above_r) begin
      dev_4_r <= {window_3_r, {LOW_W{1'b1}}};
    end else if (below_r) begin
      dev_4_r <= {window_neg_3_r, {LOW_W{1'b0}}};
    end else begin
      dev_4_r <= dev_3_r;
    end
    phase_prop_4_r <= phase_prop_3_r;
    hold_4_r       <= hold_3_r;
    phase_4_r      <= phase_3_r;
    centre_4_r     <= centre_3_r;
    mean_4_r       <= mean_3_r;
    pin_4_r        <= (above_r || below_r) ? PIN_HOLD : pin_3_r;
  end

  // LOOP FREQUENCY
  logic signed [PHASE_W-1:0] freq_5_r;
  logic signed [FREQ_W-1:0] dev_5_r;
  logic [PHASE_W-1:0] phase_prop_5_r;
  logic hold_5_r;
  logic [PHASE_W-1:0] phase_5_r;
  logic signed [PHASE_W-1:0] mean_5_r;
  logic [PIN_W-1:0] pin_5_r;

  always_ff @(posedge i_clk) begin
    freq_5_r       <= centre_4_r + dev_4_r[FREQ_W-1:LOW_W];
    dev_5_r        <= dev_4_r;
    phase_prop_5_r <= phase_prop_4_r;
    hold_5_r       <= hold_4_r;
    phase_5_r      <= phase_4_r;
    mean_5_r       <= mean_4_r;
    pin_5_r        <= pin_4_r;
  end

  // PHASE STEP
  always_ff @(posedge i_clk) begin
    o_phase   <= hold_5_r ? phase_5_r : phase_prop_5_r + freq_5_r;
    o_dev     <= dev_5_r;
    o_freq    <= freq_5_r;
    o_mean    <= mean_5_r;
    o_pin     <= pin_5_r;
    o_applied <= freq_5_r + mean_5_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The loop has no reset, so every check starts one cycle after the first edge.
  logic signed [    PHASE_W:0] mean_diff;
  logic        [MEAN_STEP_W:0] mean_split;
  logic        [MEAN_STEP_W:0] mean_full;
  logic signed [   HIGH_W-1:0] dev_high_4;

  assign mean_diff  = {prop_r[PHASE_W-1], prop_r} - {mean_0_r[PHASE_W-1], mean_0_r};
  assign mean_split = (MEAN_STEP_W + 1)'(mean_step_r) + (MEAN_STEP_W + 1)'(mean_carry_r);
  assign mean_full  = (MEAN_STEP_W + 1)'(mean_diff >>> MEAN_SHIFT);
  assign dev_high_4 = dev_4_r[FREQ_W-1:LOW_W];

  a_mean_split :
  assert property (@(posedge i_clk) 1'b1 |=> mean_split == $past(mean_full));

  // Pin count saturation, its hold at a clamp and its decay inside the window
  a_pin_floor :
  assert property (@(posedge i_clk) pin_0_r == '0 |=> pin_1_r == '0);
  a_pin_decay :
  assert property (@(posedge i_clk) pin_0_r != '0 |=> pin_1_r == $past(pin_0_r) - PIN_W'(1));
  a_pin_hold :
  assert property (@(posedge i_clk) above_r || below_r |=> pin_4_r == PIN_HOLD);
  a_pin_above :
  assert property (@(posedge i_clk) above_r |=> dev_high_4 == $past(window_3_r));
  a_pin_below :
  assert property (@(posedge i_clk) below_r && !above_r |=> dev_high_4 == $past(window_neg_3_r));
  a_pin_inside :
  assert property (@(posedge i_clk) !above_r && !below_r |=> pin_4_r == $past(pin_3_r));
  a_pin_inside_not_held :
  assert property (@(posedge i_clk) !above_r && !below_r |=> pin_4_r != PIN_HOLD);
`endif

endmodule
