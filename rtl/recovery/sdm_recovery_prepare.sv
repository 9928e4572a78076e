// History read and first stage of the recovery controller's decision.
module sdm_recovery_prepare
  import sdm_pkg::*;
  import sdm_recovery_pkg::*;
#(
    parameter int QUALIFY_FLOOR = QUALIFY_FLOOR_DEFAULT
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // history read, at EVT_OFFSET - 2
    input  logic                        i_read,
    input  logic          [   CH_W-1:0] i_read_ch,
    // write-back
    input  logic                        i_write,
    input  logic          [   CH_W-1:0] i_write_ch,
    input  logic                        i_write_flip,
    input  history_word_t               i_write_data,
    // configuration and events, at EVT_OFFSET
    input  recovery_cfg_t               i_cfg,
    input  logic          [       11:0] i_eq_gated,
    input  logic          [       11:0] i_eq_dwell,
    input  logic          [        3:0] i_eq_mma,
    input  logic                        i_eq_parity_err,
    input  logic                        i_eq_diverge,
    input  logic                        i_eq_select,
    input  logic                        i_car_parity_err,
    input  logic                        i_car_alias,
    input  logic                        i_car_beyond,
    input  logic                        i_car_pinned,
    input  logic                        i_car_starvation,
    input  logic signed   [PHASE_W-1:0] i_car_loop_freq,
    input  logic signed   [PHASE_W-1:0] i_car_coarse_freq,
    input  logic signed   [PHASE_W-1:0] i_car_resolved_freq,
    input  logic signed   [PHASE_W-1:0] i_car_r3_freq,
    input  logic                        i_mon_parity_err,
    input  logic                        i_mon_mer_ok,
    input  logic                        i_mon_mer_loss,
    input  logic                        i_mon_lock_pass,
    input  logic                        i_mon_lock_fail,
    input  logic                        i_mon_false_lock,
    input  logic                        i_mon_phase_hit,
    input  logic                        i_mon_cycle_slip,
    input  logic                        i_mon_quad_jump,
    input  logic                        i_mon_runaway,
    // job at EVT_OFFSET + 1
    input  logic                        i_valid,
    input  job_info_t                   i_job,
    // to the decision, at EVT_OFFSET + 2
    output logic                        o_valid,
    output decision_in_t                o_stage,
    output logic          [   CH_W-1:0] o_ch,
    output logic                        o_add
);

  // HISTORY RAM
  history_word_t history_rdata;
  logic          history_rpar_err;

  sdm_ram_1p #(
      .DEPTH(NUM_CH),
      .WIDTH($bits(history_word_t))
  ) u_history_ram (
      .i_clk      (i_clk),
      .i_en       (i_read | i_write),
      .i_we       (i_write),
      .i_addr     (i_write ? i_write_ch : i_read_ch),
      .i_wdata    (i_write_data),
      .i_wpar_flip(i_write_flip),
      .o_rdata    (history_rdata),
      .o_rpar_err (history_rpar_err)
  );

  // EQUALIZER PHASE LENGTHS
  logic [11:0] gated;
  logic [11:0] dwell;
  logic [3:0] mma;

  assign gated = (i_eq_gated == '0) ? gated_default(i_cfg.modulation) : i_eq_gated;
  assign dwell = (i_eq_dwell == '0) ? dwell_default(i_cfg.modulation) : i_eq_dwell;
  assign mma = mma_length(i_cfg.modulation, i_eq_mma);

  // EVENT INPUTS
  // Both thresholds are taken down by one here, so stage 1 compares the
  // count before its increment. A zero acts as one.
  history_word_t                  history_r;
  logic                           history_par_r;
  logic          [   PHASE_W-1:0] freq_step_r;
  logic signed   [     PHASE_W:0] step_below_r;  // -FREQ_STEP
  logic signed   [   PHASE_W+1:0] twice_below_r;  // -2 x FREQ_STEP
  logic          [          19:0] timeout_r;
  logic          [DOUBLING_W-1:0] max_doublings_r;
  logic          [DOUBLING_W-1:0] max_failures_r;
  logic          [   COUNT_W-1:0] dwell_less_r;
  logic          [   COUNT_W-1:0] qualify_less_r;
  logic          [   COUNT_W-1:0] settle_less_r;
  logic          [   COUNT_W+2:0] closing_less_r;  // 4 x DWELL + 2 x DWELL - 1
  logic          [   COUNT_W+1:0] recentre_less_r;  // max(4 x DWELL, RECENTRE_FLOOR) - 1
  logic          [DOUBLING_W-1:0] failures_less_r;
  logic          [   COUNT_W-1:0] gated_less_r;  // 16 x EQ_PHASE.GATED - 1
  logic          [   COUNT_W-1:0] phase_less_r;  // 16 x EQ_PHASE.DWELL - 1
  logic          [   COUNT_W-1:0] short_less_r;  // min(16 x EQ_PHASE.DWELL, SHORT_DD_JOBS) - 1
  logic          [   COUNT_W-1:0] mma_less_r;  // 2,000 x EQ_PHASE.MMA - 1
  logic                           mma_start_r;
  gated_limit_t                   gated_limit_r;  // 2^GATED_LIMIT_SHIFT x 16 x GATED - 1
  logic                           gated_skip_r;
  logic                           dwell_never_r;
  logic                           eq_parity_r;
  logic                           eq_diverge_r;
  logic                           car_parity_r;
  logic                           car_alias_r;
  logic                           car_beyond_r;
  logic                           car_pinned_r;
  logic                           car_starvation_r;
  logic signed   [   PHASE_W-1:0] loop_freq_r;
  logic signed   [   PHASE_W-1:0] coarse_freq_r;
  logic signed   [   PHASE_W-1:0] resolved_freq_r;
  logic signed   [   PHASE_W-1:0] r3_freq_r;
  logic                           cross_mod_r;
  logic                           loop_second_r;  // 32- and 128-QAM
  logic                           track_centre_r;
  logic                           offset_behind_r;  // 512-QAM, offsets one FREQ_STEP short
  logic                           r3_smooth_r;  // 512-QAM, R3 windows on the R3 average
  logic                           mon_parity_r;
  logic                           mer_ok_r;
  logic                           mer_loss_r;
  logic                           lock_pass_r;
  logic                           lock_fail_r;
  logic                           false_lock_r;
  logic                           phase_hit_r;
  logic                           cycle_slip_r;
  logic                           quad_jump_r;
  logic                           runaway_r;
  logic          [     PHASE_W:0] magnitude_sum_r;  // carry out in the top bit
  logic          [     PHASE_W:0] magnitude_less_r;  // borrow in the top bit
  logic                           magnitude_first_r;  // at +FREQ_STEP

  logic          [   COUNT_W-1:0] dwell_floor;  // DWELL, a zero acting as one

  assign dwell_floor = (i_cfg.dwell == '0) ? COUNT_W'(1) : i_cfg.dwell;

  always_ff @(posedge i_clk) begin
    history_r <= history_rdata;
    history_par_r <= history_rpar_err;
    freq_step_r <= i_cfg.freq_step;
    step_below_r <= -$signed({1'b0, i_cfg.freq_step});
    twice_below_r <= -$signed({1'b0, i_cfg.freq_step, 1'b0});
    timeout_r <= i_cfg.timeout;
    max_doublings_r <= i_cfg.max_doublings;
    max_failures_r <= i_cfg.max_failures;
    dwell_less_r <= (i_cfg.dwell == '0) ? '0 : i_cfg.dwell - COUNT_W'(1);
    qualify_less_r <= (i_cfg.dwell < COUNT_W'(QUALIFY_FLOOR)) ? COUNT_W'(QUALIFY_FLOOR - 1) :
        i_cfg.dwell - COUNT_W'(1);
    settle_less_r <= (i_cfg.settle == '0) ? '0 : i_cfg.settle - COUNT_W'(1);
    closing_less_r <= ((COUNT_W + 3)'(dwell_floor) << KEPT_ACQ_SHIFT) +
        ((COUNT_W + 3)'(dwell_floor) << CLOSING_EXTEND_SHIFT) - (COUNT_W + 3)'(1);
    recentre_less_r <= (dwell_floor < COUNT_W'(RECENTRE_FLOOR >> KEPT_ACQ_SHIFT)) ?
        (COUNT_W + 2)'(RECENTRE_FLOOR - 1) : {dwell_floor - COUNT_W'(1), {KEPT_ACQ_SHIFT{1'b1}}};
    failures_less_r <= i_cfg.max_failures - DOUBLING_W'(1);
    gated_less_r <= {gated - 12'd1, 4'hF};
    phase_less_r <= {dwell - 12'd1, 4'hF};
    short_less_r <= (dwell < 12'(SHORT_DD_JOBS / 16)) ? {dwell - 12'd1, 4'hF} :
        COUNT_W'(SHORT_DD_JOBS - 1);
    gated_limit_r <= {gated - 12'd1, {(GATED_LIMIT_SHIFT + 4) {1'b1}}};
    gated_skip_r <= gated == PHASE_OFF;
    dwell_never_r <= dwell == PHASE_OFF;
    mma_less_r <= COUNT_W'(mma) * COUNT_W'(MMA_UNIT) - COUNT_W'(1);
    mma_start_r <= mma != MMA_OFF && i_eq_select;
    eq_parity_r <= i_eq_parity_err;
    eq_diverge_r <= i_eq_diverge;
    car_parity_r <= i_car_parity_err;
    car_alias_r <= i_car_alias;
    car_beyond_r <= i_car_beyond;
    car_pinned_r <= i_car_pinned;
    car_starvation_r <= i_car_starvation;
    loop_freq_r <= i_car_loop_freq;
    coarse_freq_r <= i_car_coarse_freq;
    resolved_freq_r <= i_car_resolved_freq;
    r3_freq_r <= i_car_r3_freq;
    cross_mod_r <= i_cfg.modulation inside {MOD_QAM32, MOD_QAM128, MOD_QAM512};
    loop_second_r <= i_cfg.modulation inside {MOD_QAM32, MOD_QAM128};
    track_centre_r <= i_cfg.modulation inside {MOD_QAM128, MOD_QAM512};
    offset_behind_r <= i_cfg.modulation == MOD_QAM512;
    r3_smooth_r <= i_cfg.modulation == MOD_QAM512;
    mon_parity_r <= i_mon_parity_err;
    mer_ok_r <= i_mon_mer_ok;
    mer_loss_r <= i_mon_mer_loss;
    lock_pass_r <= i_mon_lock_pass;
    lock_fail_r <= i_mon_lock_fail;
    false_lock_r <= i_mon_false_lock;
    phase_hit_r <= i_mon_phase_hit;
    cycle_slip_r <= i_mon_cycle_slip;
    quad_jump_r <= i_mon_quad_jump;
    runaway_r <= i_mon_runaway;
  end

  // Linear search magnitudes, added a cycle early on the word as read. A job that takes reset
  // values neither fails nor undoes a failure, so it never uses them.
  always_ff @(posedge i_clk) begin
    magnitude_sum_r  <= {1'b0, history_rdata.magnitude} + {1'b0, i_cfg.freq_step};
    magnitude_less_r <= {1'b0, history_rdata.magnitude} - {1'b0, i_cfg.freq_step};
    magnitude_first_r <= history_rdata.magnitude == i_cfg.freq_step && !history_rdata.negative;
  end

  // Jobs since ACQ entry, the coarse estimate less the loop frequency and the coarse estimate's
  // move since SETTLE, formed a cycle early on the word as read like the magnitude sums
  logic [TIMER_W-1:0] elapsed_r;
  logic [PHASE_W-1:0] closing_apart_r;
  logic [PHASE_W-1:0] moved_r;

  always_ff @(posedge i_clk) begin
    elapsed_r <= history_rdata.limit - history_rdata.remaining;
    closing_apart_r <= history_rdata.coarse - i_car_loop_freq;
    moved_r <= i_car_coarse_freq - history_rdata.coarse;
  end

  // STAGE 1, RESET VALUES, COUNTS AND SUMS
  job_info_t                   job1;
  logic                        add_job;
  logic                        keep_all;
  logic                        keep_counters;
  history_word_t               history;
  logic          [PHASE_W-1:0] drift;
  logic signed   [PHASE_W-1:0] approach;  // LOOP_FREQ less the average
  logic signed   [PHASE_W-1:0] approach_step;
  logic                        narrow;
  logic                        average_start;  // first ACQ job

  assign job1 = i_job;
  assign add_job = job1.reinit & ~job1.restart;
  assign keep_all = ~job1.reinit & ~history_par_r & (decode_state(history_r.state) != ST_INIT);
  assign keep_counters = ~history_par_r & ~add_job;

  // A channel in INIT starts from reset values and the first timeout. A bad history word
  // reads as a command sent by this job, since an earlier one may still be on its way.
  always_comb begin
    history = '0;
    history.limit = TIMER_W'(timeout_r);
    history.load = LOAD_STEP;
    if (keep_counters) begin
      history.relocks   = history_r.relocks;
      history.restarts  = history_r.restarts;
      history.sent      = history_r.sent;
      history.landing   = history_r.landing;
      history.held      = history_r.held;
      history.held_kind = history_r.held_kind;
    end else if (!add_job) begin
      history.sent    = 1'b1;
      history.landing = job1.icount + ICOUNT_W'(RESTART_LEAD);
    end
    if (keep_all) begin
      history = history_r;
    end
  end

  assign drift = history.average - history.anchor;
  assign approach = loop_freq_r - history.average;
  assign narrow = history.state == ST_NARROW;
  assign average_start = history.count == '0 && !narrow;
  // Square constellations keep the raw LOOP_FREQ as their average and the wider band in ACQ
  always_comb begin
    if (narrow) begin
      approach_step = approach >>> NARROW_SHIFT;
    end else if (cross_mod_r) begin
      approach_step = approach >>> AVERAGE_SHIFT;
    end else begin
      approach_step = approach;
    end
  end

  // R3 average, which follows R3_FREQ itself up to the first ACQ job
  logic signed [PHASE_W-1:0] r3_approach;  // R3_FREQ less the average
  logic signed [PHASE_W-1:0] r3_step;
  logic signed [PHASE_W-1:0] r3_centre;  // what the R3 windows are centred on

  assign r3_approach = r3_freq_r - history.r3_average;
  assign r3_step = r3_approach >>> R3_AVERAGE_SHIFT;
  assign r3_centre = (r3_smooth_r && history.r3_running) ? history.r3_average : r3_freq_r;

  // Distance of the coarse estimate from the loop frequency, compared with FREQ_STEP either side
  logic signed [PHASE_W-1:0] apart;
  logic signed [  PHASE_W:0] apart_wide;
  logic signed [  PHASE_W:0] step_wide;

  assign apart = coarse_freq_r - loop_freq_r;
  assign apart_wide = {apart[PHASE_W-1], apart};
  assign step_wide = {1'b0, freq_step_r};

  // Search offset magnitudes, doubled and halved, or on a cross constellation one step more
  // and one step less
  logic [PHASE_W-1:0] magnitude_double;
  logic [PHASE_W-1:0] magnitude_half;
  logic [PHASE_W-1:0] magnitude_grown;
  logic [PHASE_W-1:0] magnitude_shrunk;
  logic [PHASE_W-1:0] magnitude_next;  // next positive offset's magnitude
  logic [PHASE_W-1:0] magnitude_prior;  // previous negative offset's magnitude

  assign magnitude_double = history.magnitude[PHASE_W-1] ? '1 :
      {history.magnitude[PHASE_W-2:0], 1'b0};
  assign magnitude_half = (history.magnitude == freq_step_r) ? '0 : history.magnitude >> 1;
  assign magnitude_grown = magnitude_sum_r[PHASE_W] ? '1 : magnitude_sum_r[PHASE_W-1:0];
  assign magnitude_shrunk = magnitude_less_r[PHASE_W] ? '0 : magnitude_less_r[PHASE_W-1:0];
  assign magnitude_next = cross_mod_r ? magnitude_grown : magnitude_double;
  assign magnitude_prior = cross_mod_r ? magnitude_shrunk : magnitude_half;

  // R3_FREQ centres both windows of magnitude FREQ_STEP on a cross constellation. A word taken
  // at reset values has magnitude 0, which the first term covers.
  logic r3_next;

  assign r3_next = cross_mod_r && (history.magnitude == '0 || magnitude_first_r);

  // A first window of 32- or 128-QAM whose loop holds steady more than FREQ_STEP from the
  // coarse estimate, clear of the window edge, runs on past its bound. Only such a window is
  // still in ACQ past the bound, so the job needs no mark of it.
  logic signed [PHASE_W:0] closing_apart;
  logic                    closing_far;
  logic                    closing_on;

  assign closing_apart = {closing_apart_r[PHASE_W-1], closing_apart_r};
  assign closing_far   = closing_apart > step_wide || closing_apart < step_below_r;

  always_comb begin
    if (elapsed_r > TIMER_W'({dwell_less_r, {KEPT_ACQ_SHIFT{1'b1}}})) begin
      closing_on = elapsed_r < TIMER_W'(closing_less_r);
    end else begin
      closing_on = closing_far && history.count >= COUNT_W'(CLOSING_STEADY) && !car_pinned_r;
    end
  end

  // A first window of a square constellation whose coarse estimate has moved by more than
  // 2 x FREQ_STEP since SETTLE starts again on the estimate. The estimate is read no earlier than
  // RECENTRE_FLOOR jobs into ACQ, as it needs thousands of symbols to settle. The timer runs on,
  // so that job comes once per ACQ entry.
  logic signed [PHASE_W+1:0] moved;
  logic signed [PHASE_W+1:0] twice_wide;
  logic                      moved_far;
  logic                      at_bound;

  assign moved = {{2{moved_r[PHASE_W-1]}}, moved_r};
  assign twice_wide = {1'b0, freq_step_r, 1'b0};
  assign moved_far = moved > twice_wide || moved < twice_below_r;
  assign at_bound = elapsed_r == TIMER_W'(recentre_less_r);

  decision_in_t            stage_r;
  logic         [CH_W-1:0] ch2_r;
  logic                    add2_r;
  logic                    valid2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid2_r <= 1'b0;
    end else begin
      valid2_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    stage_r.history <= history;
    stage_r.job.icount <= job1.icount;
    stage_r.job.gap <= job1.gap;
    stage_r.job.step <= job1.step;
    stage_r.job.los <= job1.los;
    stage_r.job.sparity <= job1.sparity;
    stage_r.job.restart <= job1.restart;
    ch2_r <= job1.ch;
    add2_r <= add_job;
    stage_r.symbol_parity <= job1.control_err | (history_par_r & ~job1.reinit) | eq_parity_r |
        car_parity_r | mon_parity_r;

    stage_r.count_inc <= (history.count == '1) ? history.count : history.count + COUNT_W'(1);
    stage_r.dwell_done <= history.count >= dwell_less_r;
    stage_r.dwell_one <= dwell_less_r == '0;
    stage_r.qualify_done <= history.count >= qualify_less_r;
    stage_r.settle_done <= history.count >= settle_less_r;
    stage_r.narrow_over <= history.count >= COUNT_W'(NARROW_JOBS - 1);
    stage_r.restart_due <= history.count >= COUNT_W'(RESTART_TIMEOUT - 1);
    stage_r.landed <= keep_counters && history_r.sent && history_r.landing == job1.icount;
    stage_r.steady <= (history.count != '0) && (cross_mod_r ?
        ($signed(drift) >= -(2 ** STEADY_SHIFT) && $signed(drift) < 2 ** STEADY_SHIFT) :
        ($signed(drift) >= -(2 ** SQUARE_STEADY_SHIFT) && $signed(drift) < 2 ** SQUARE_STEADY_SHIFT));

    stage_r.stale <= apart_wide > step_wide || apart_wide < step_below_r;

    stage_r.expired <= history.remaining == TIMER_W'(1);
    stage_r.kept_overdue <= history.limit - history.remaining >=
        TIMER_W'({dwell_less_r, {KEPT_ACQ_SHIFT{1'b1}}});
    stage_r.closing <= loop_second_r && history.magnitude == '0 && closing_on;
    stage_r.recentre <= !cross_mod_r && history.magnitude == '0 && at_bound && moved_far;
    stage_r.remaining_dec <= history.remaining - TIMER_W'(1);
    if (history.doublings < max_doublings_r) begin
      stage_r.limit_double  <= history.limit[TIMER_W-1] ? '1 : {history.limit[TIMER_W-2:0], 1'b0};
      stage_r.doublings_inc <= history.doublings + DOUBLING_W'(1);
    end else begin
      stage_r.limit_double  <= history.limit;
      stage_r.doublings_inc <= history.doublings;
    end

    stage_r.magnitude_up <= (history.magnitude == '0) ? freq_step_r : magnitude_next;
    stage_r.magnitude_zero <= history.magnitude == '0;
    stage_r.r3_next <= r3_next;

    stage_r.attempts_inc <= (history.attempts == '1) ? history.attempts :
        history.attempts + ATTEMPT_W'(1);
    stage_r.escalate <= (max_failures_r != '0) && (history.attempts >= ATTEMPT_W'(failures_less_r));
    stage_r.relocks_inc <= (history.relocks == '1) ? history.relocks :
        history.relocks + COUNTER_W'(1);
    stage_r.restarts_inc <= (history.restarts == '1) ? history.restarts :
        history.restarts + COUNTER_W'(1);

    stage_r.attempts_dec <= (history.attempts == '0) ? '0 : history.attempts - ATTEMPT_W'(1);
    stage_r.doublings_dec <= (history.doublings == '0) ? '0 : history.doublings - DOUBLING_W'(1);
    stage_r.limit_half <= history.limit >> 1;
    stage_r.can_double <= history.doublings < max_doublings_r;
    stage_r.magnitude_back <= magnitude_prior;
    stage_r.merge_dec <= (history.merge == '0) ? '0 : history.merge - MERGE_W'(1);

    // A missed window in ACQ loads the offset after the present one, with no SETTLE between.
    // On 512-QAM every offset is one FREQ_STEP short of its magnitude, so the windows at +-df
    // that the R3 windows take the place of follow them. The step short of a grown magnitude
    // is the magnitude before it, or all ones less FREQ_STEP where the growth saturates.
    stage_r.addend <= '0;
    stage_r.carry <= 1'b0;
    if (history.state == ST_ACQ) begin
      if (r3_next) begin
        stage_r.addend <= '0;
      end else if (history.magnitude == '0) begin
        stage_r.addend <= freq_step_r;
      end else if (history.negative && offset_behind_r) begin
        stage_r.addend <= magnitude_sum_r[PHASE_W] ? ~freq_step_r : history.magnitude;
      end else if (history.negative) begin
        stage_r.addend <= magnitude_next;
      end else if (offset_behind_r) begin
        stage_r.addend <= ~magnitude_shrunk;
        stage_r.carry  <= 1'b1;
      end else begin
        stage_r.addend <= ~history.magnitude;
        stage_r.carry  <= 1'b1;
      end
    end else if (history.load == LOAD_STEP && offset_behind_r) begin
      stage_r.addend <= history.negative ? ~magnitude_shrunk : magnitude_shrunk;
      stage_r.carry  <= history.negative;
    end else if (history.load == LOAD_STEP) begin
      stage_r.addend <= history.negative ? ~history.magnitude : history.magnitude;
      stage_r.carry  <= history.negative;
    end

    stage_r.timeout <= timeout_r;

    stage_r.phase_count_inc <= (history.phase_count == '1) ? history.phase_count :
        history.phase_count + COUNT_W'(1);
    case (history.eq_phase)
      DD_GATED, DD_GATED_DFE: stage_r.phase_done <= history.phase_count >= gated_less_r;
      DD_MMA: stage_r.phase_done <= history.phase_count >= mma_less_r;
      DD_SHORT: stage_r.phase_done <= history.phase_count >= short_less_r;
      DD_HANDOVER: stage_r.phase_done <= history.phase_count >= COUNT_W'(HANDOVER_JOBS - 1);
      default: stage_r.phase_done <= history.phase_count >= phase_less_r;
    endcase
    stage_r.gated_over <= gated_limit_t'(history.phase_count) >= gated_limit_r;
    stage_r.gated_skip <= gated_skip_r;
    stage_r.dwell_never <= dwell_never_r;
    stage_r.mma_start <= mma_start_r;

    stage_r.eq_diverge <= eq_diverge_r;
    stage_r.car_alias <= car_alias_r;
    stage_r.car_beyond <= car_beyond_r;
    // A clamp holds the pinned flag for 255 jobs, so only a run twice as long
    // shows an integrator that stays at the edge
    stage_r.car_pinned <= car_pinned_r && history.pin_run == '1;
    if (!car_pinned_r) begin
      stage_r.pin_run_inc <= '0;
    end else begin
      stage_r.pin_run_inc <= (history.pin_run == '1) ? history.pin_run :
          history.pin_run + PIN_RUN_W'(1);
    end
    stage_r.car_starvation <= car_starvation_r;
    stage_r.average_base <= average_start ? loop_freq_r : history.average;
    stage_r.average_move <= average_start ? '0 : approach_step;
    stage_r.r3_average_base <= history.r3_running ? history.r3_average : r3_freq_r;
    stage_r.r3_average_move <= history.r3_running ? r3_step : '0;
    stage_r.coarse_freq <= coarse_freq_r;
    // A missed first R3 window on 32- or 128-QAM leaves its loop still pulling in, so the
    // second starts there. On 512-QAM the loop wanders more than R3_FREQ does, and both R3
    // windows take the average, because behind a T/2 echo R3_FREQ scatters by more than the
    // loop pulls in.
    if (history.state == ST_ACQ) begin
      if (loop_second_r && magnitude_first_r && history.magnitude != '0) begin
        stage_r.centre_base <= loop_freq_r;
      end else if (r3_next) begin
        stage_r.centre_base <= r3_centre;
      end else begin
        stage_r.centre_base <= history.coarse;
      end
    end else begin
      case (history.load)
        LOAD_RESOLVED: stage_r.centre_base <= resolved_freq_r;
        LOAD_R3:       stage_r.centre_base <= r3_centre;
        default:       stage_r.centre_base <= coarse_freq_r;
      endcase
    end
    stage_r.cross_mod <= cross_mod_r;
    stage_r.track_centre <= track_centre_r;
    stage_r.mer_ok <= mer_ok_r;
    stage_r.mer_loss <= mer_loss_r;
    stage_r.lock_pass <= lock_pass_r;
    stage_r.lock_fail <= lock_fail_r;
    stage_r.false_lock <= false_lock_r;
    stage_r.phase_hit <= phase_hit_r;
    stage_r.cycle_slip <= cycle_slip_r;
    stage_r.quad_jump <= quad_jump_r;
    stage_r.runaway <= runaway_r;
  end

  assign o_valid = valid2_r;
  assign o_stage = stage_r;
  assign o_ch = ch2_r;
  assign o_add = add2_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_magnitude_sums :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && keep_all |->
      magnitude_sum_r == {1'b0, history.magnitude} + {1'b0, freq_step_r} &&
      magnitude_less_r == {1'b0, history.magnitude} - {1'b0, freq_step_r} &&
      magnitude_first_r == (history.magnitude == freq_step_r && !history.negative));

  a_closing_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && keep_all |->
      elapsed_r == history.limit - history.remaining &&
      closing_apart_r == history.coarse - loop_freq_r && moved_r == coarse_freq_r - history.coarse);
`endif

endmodule
