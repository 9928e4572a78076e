// Cycle slip and quadrant jump tracker on the detrended carrier phase.
module sdm_monitor_slip
  import sdm_pkg::*;
  import sdm_monitor_pkg::*;
(
    input  logic      i_clk,
    input  slip_ctx_t i_ctx,   // slice as read, the previous job's phase
    output slip_ctx_t o_ctx,   // four cycles later, last_* fields unchanged
    output logic      o_slip,
    output logic      o_jump
);

  localparam logic [PHASE_W-1:0] QUARTER = PHASE_W'(2 ** (PHASE_W - 2));
  localparam int LOW_W = REF_FREQ_W / 2;
  localparam int HIGH_W = REF_FREQ_W - LOW_W;

  // DEVIATION AND PREDICTIONS
  logic signed [PHASE_W-1:0] deviation_r;
  logic [PHASE_W-1:0] base_r;
  logic [PHASE_W-1:0] predict_r;
  logic run_1_r;
  logic init_1_r;
  slip_ctx_t ctx_1_r;

  always_ff @(posedge i_clk) begin
    deviation_r <= i_ctx.last_phase - i_ctx.ref_phase;
    base_r <= i_ctx.ref_phase + PHASE_W'(i_ctx.ref_freq >>> REF_FRAC_W);
    predict_r <= i_ctx.last_phase + i_ctx.last_freq;
    run_1_r <= i_ctx.armed && i_ctx.last_track;
    init_1_r <= !i_ctx.armed && i_ctx.last_track;
    ctx_1_r <= i_ctx;
  end

  // CROSSINGS, PULL AND FREQUENCY LOW HALF
  // A slip is a crossing of 45 degrees (bit 29 of the turn), and within 11.25 degrees (bit 27)
  // the phase counts as settled. Straight after a slip the deviation sits near the opposite
  // boundary, so a slip back needs 67.5 degrees to keep jitter from counting one crossing
  // again and again.
  logic up_near;
  logic up_far;
  logic down_near;
  logic down_far;
  logic up;
  logic down;
  logic settled;
  logic signed [REF_FREQ_W-1:0] step;
  logic signed [PHASE_W-1:0] adjust;
  logic up_r;
  logic down_r;
  logic settled_r;
  logic signed [PHASE_W-1:0] pull_r;
  logic [LOW_W:0] freq_low_r;
  logic [HIGH_W-1:0] step_high_r;
  logic [PHASE_W-1:0] base_2_r;
  logic [PHASE_W-1:0] predict_2_r;
  logic run_2_r;
  logic init_2_r;
  slip_ctx_t ctx_2_r;

  always_comb begin
    up_near = !deviation_r[31] && (deviation_r[30] || deviation_r[29]);
    up_far = !deviation_r[31] && (deviation_r[30] || (deviation_r[29] && deviation_r[28]));
    down_near = deviation_r[31] && !(deviation_r[30] && deviation_r[29]);
    down_far = deviation_r[31] && !(deviation_r[30] && (deviation_r[29] || deviation_r[28]));
    up = ctx_1_r.slipped_down ? up_far : up_near;
    down = ctx_1_r.slipped_up ? down_far : down_near;
    settled = deviation_r[PHASE_W-1-:5] == 5'b00000 || deviation_r[PHASE_W-1-:5] == 5'b11111;
    step = REF_FREQ_W'(deviation_r >>> REF_INTEG_SHIFT);
    if (up) begin
      adjust = QUARTER;
    end else if (down) begin
      adjust = -QUARTER;
    end else begin
      adjust = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    up_r <= up;
    down_r <= down;
    settled_r <= settled;
    pull_r <= (deviation_r >>> REF_PROP_SHIFT) + adjust;
    freq_low_r <= {1'b0, ctx_1_r.ref_freq[LOW_W-1:0]} + {1'b0, step[LOW_W-1:0]};
    step_high_r <= step[REF_FREQ_W-1:LOW_W];
    base_2_r <= base_r;
    predict_2_r <= predict_r;
    run_2_r <= run_1_r;
    init_2_r <= init_1_r;
    ctx_2_r <= ctx_1_r;
  end

  // REFERENCE UPDATE AND COUNTS
  logic [PHASE_W-1:0] ref_phase_r;
  logic signed [REF_FREQ_W-1:0] ref_freq_r;
  logic [QUADRANT_W-1:0] quadrant_r;
  logic [QUADRANT_W-1:0] settled_quadrant_r;
  logic [SETTLE_W-1:0] settle_count_r;
  logic slipped_up_r;
  logic slipped_down_r;
  logic slip_r;
  logic jump_r;
  logic [SLIP_COUNT_W-1:0] slips_r;
  logic [SLIP_COUNT_W-1:0] jumps_r;
  logic [PHASE_W-1:0] predict_3_r;
  logic run_3_r;
  logic init_3_r;
  slip_ctx_t ctx_3_r;
  logic slip;
  logic jump;

  logic steady;

  assign slip   = run_2_r && (up_r || down_r);
  assign steady = settled_r && ctx_2_r.settle_count >= SETTLE_W'(2 ** SETTLE_W - 2);
  assign jump   = run_2_r && steady && ctx_2_r.quadrant != ctx_2_r.settled;

  always_ff @(posedge i_clk) begin
    ref_phase_r <= base_2_r + pull_r;
    ref_freq_r <= {
      ctx_2_r.ref_freq[REF_FREQ_W-1:LOW_W] + step_high_r + HIGH_W'(freq_low_r[LOW_W]),
      freq_low_r[LOW_W-1:0]
    };
    if (up_r) begin
      quadrant_r <= ctx_2_r.quadrant + 1'b1;
    end else if (down_r) begin
      quadrant_r <= ctx_2_r.quadrant - 1'b1;
    end else begin
      quadrant_r <= ctx_2_r.quadrant;
    end
    settled_quadrant_r <= steady ? ctx_2_r.quadrant : ctx_2_r.settled;
    if (!settled_r) begin
      settle_count_r <= '0;
    end else if (ctx_2_r.settle_count != '1) begin
      settle_count_r <= ctx_2_r.settle_count + 1'b1;
    end else begin
      settle_count_r <= ctx_2_r.settle_count;
    end
    slipped_up_r <= !settled_r && (up_r || (ctx_2_r.slipped_up && !down_r));
    slipped_down_r <= !settled_r && (down_r || (ctx_2_r.slipped_down && !up_r));
    slip_r <= slip;
    jump_r <= jump;
    slips_r <= ctx_2_r.slips + SLIP_COUNT_W'(slip && ctx_2_r.slips != '1);
    jumps_r <= ctx_2_r.jumps + SLIP_COUNT_W'(jump && ctx_2_r.jumps != '1);
    predict_3_r <= predict_2_r;
    run_3_r <= run_2_r;
    init_3_r <= init_2_r;
    ctx_3_r <= ctx_2_r;
  end

  // RUN, START OR IDLE
  always_ff @(posedge i_clk) begin
    o_ctx <= ctx_3_r;
    o_ctx.slips <= slips_r;
    o_ctx.jumps <= jumps_r;
    if (run_3_r) begin
      o_ctx.ref_phase <= ref_phase_r;
      o_ctx.ref_freq <= ref_freq_r;
      o_ctx.quadrant <= quadrant_r;
      o_ctx.settled <= settled_quadrant_r;
      o_ctx.settle_count <= settle_count_r;
      o_ctx.slipped_up <= slipped_up_r;
      o_ctx.slipped_down <= slipped_down_r;
    end else if (init_3_r) begin
      o_ctx.ref_phase <= predict_3_r;
      o_ctx.ref_freq <= {ctx_3_r.last_freq, REF_FRAC_W'(0)};
      o_ctx.quadrant <= '0;
      o_ctx.settled <= '0;
      o_ctx.settle_count <= '0;
      o_ctx.slipped_up <= 1'b0;
      o_ctx.slipped_down <= 1'b0;
      o_ctx.armed <= 1'b1;
    end else begin
      o_ctx.armed <= 1'b0;
    end
    o_slip <= slip_r;
    o_jump <= jump_r;
  end

endmodule
