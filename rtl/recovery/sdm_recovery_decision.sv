// State decision, command spacing and next context words of the recovery controller.
module sdm_recovery_decision
  import sdm_pkg::*;
  import sdm_recovery_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // first stage, at EVT_OFFSET + 2
    input  logic                        i_valid,
    input  decision_in_t                i_stage,
    // decision
    output state_e                      o_state,
    output state_e                      o_next_state,
    output history_word_t               o_next,
    output control_word_t               o_control,
    output logic          [NUM_EVT-1:0] o_events,
    output logic                        o_rec_valid,
    output logic                        o_send,
    output request_e                    o_send_kind
);

  history_word_t  history;
  decision_info_t job;

  assign history = i_stage.history;
  assign job = i_stage.job;

  // STAGE 2, DECISION
  state_e                      state;
  logic                        in_loop;  // ACQ, NARROW or TRACK
  logic                        timed;  // the attempt timer runs
  logic          [PHASE_W-1:0] centre_sum;
  logic                        failure_event;
  logic                        acq_done;
  logic                        mer_done;
  logic                        qualify_due;  // MER and dwell count of a TRACK qualification
  logic                        converged;  // kept taps, or the last equalizer phase
  dd_phase_e                   first_phase;  // equalizer phase that starts full DD or the gated one
  logic                        lock_lost;
  logic                        gated_job;  // TRACK in the gated equalizer phase or the hand-over
  logic                        gated_end;  // the gated phase ends on this job
  logic                        edge_pinned;  // integrator held at the window edge
  logic                        edge_fault;  // carrier outside the window or the limit
  logic                        resolved;  // a failure here keeps the search in its place
  logic                        holding;  // a failure here keeps the carrier's own frequency
  history_word_t               next;
  state_e                      next_state;
  logic          [NUM_EVT-1:0] events;
  logic                        qualify;
  logic                        load_now;
  logic                        fail;
  logic                        fail_coarse;
  logic                        fail_resolved;  // resolved frequency as the next centre
  logic                        fail_hold;  // no centre load at the next ACQ entry
  logic                        direct;  // a missed window goes straight to the next one
  logic                        next_window;  // and loads its centre on the next job
  logic                        relock;
  logic                        reenter;  // count starts over
  logic                        level_step;  // the job acts on a level step
  logic                        kept_retry;  // a kept attempt restarts with CMA
  logic                        recentre;  // a first window starts again on the coarse estimate
  logic                        track_entry;  // NARROW to TRACK with a centre load
  logic                        merging;  // and undoes the loss of lock before it
  logic                        command;
  logic                        command_full;
  control_word_t               control_next;
  logic                        rec_valid;

  assign state = history.state;
  assign in_loop = state == ST_ACQ || state == ST_NARROW || state == ST_TRACK;
  assign timed = in_loop && !history.qualified;
  assign centre_sum = i_stage.centre_base + i_stage.addend + PHASE_W'(i_stage.carry);
  // Random decisions on a dense constellation read a MER close to MER_LOSS, so the gated
  // and multimodulus phases and the hand-over leave the loss of lock to the lock detector
  assign gated_job = state == ST_TRACK &&
      history.eq_phase inside {DD_GATED, DD_GATED_DFE, DD_MMA, DD_HANDOVER};
  assign lock_lost = (i_stage.mer_loss && !gated_job) || i_stage.lock_fail;
  assign failure_event = ((state == ST_ACQ || state == ST_NARROW) && i_stage.car_starvation) ||
      ((state == ST_NARROW || state == ST_TRACK) && i_stage.false_lock) ||
      (state == ST_TRACK && lock_lost);
  assign acq_done = i_stage.steady ? i_stage.dwell_done : i_stage.dwell_one;
  assign edge_pinned = i_stage.car_pinned && ((state == ST_ACQ && acq_done) ||
      state == ST_NARROW || state == ST_TRACK);
  assign edge_fault = edge_pinned || (state == ST_TRACK && history.qualified && i_stage.car_beyond);
  assign mer_done = i_stage.mer_ok && i_stage.dwell_done;
  assign qualify_due = i_stage.mer_ok && i_stage.qualify_done;

  // The gated phase runs on past its length until the decisions are right, up to its limit
  assign gated_end = i_stage.phase_done && (mer_done || i_stage.gated_over);

  // A failure in TRACK before qualification on a cross constellation came from a lock that
  // passed its window on the carrier
  assign resolved = i_stage.cross_mod && state == ST_TRACK && !history.qualified;

  // A failure in a TRACK that began in the gated phase keeps the loop's frequency on a square
  // constellation, because its lock passed a window on the carrier and the taps, not the
  // frequency, failed. An unqualified TRACK still holds the kept bit of its entry.
  assign holding = !i_stage.cross_mod && state == ST_TRACK && !history.qualified &&
      !history.kept && !i_stage.gated_skip;

  // A lock from CMA taps qualifies only in the last equalizer phase. On 1024-QAM the taps are
  // still converging through the gated and full DD phases, and the decisions there are wrong
  // more often than the noise explains.
  assign converged = history.eq_phase != DD_HANDOVER && (history.kept ||
      history.eq_phase == DD_FINE ||
      (history.eq_phase inside {DD_FULL, DD_SHORT} && i_stage.dwell_never));

  // The multimodulus phase is chosen from the equalizer's flag of the job that enters TRACK
  always_comb begin
    if (history.kept || i_stage.gated_skip) first_phase = DD_FULL;
    else if (i_stage.mma_start) first_phase = DD_MMA;
    else first_phase = DD_GATED;
  end

  // Raw events
  always_comb begin
    events = '0;
    events[EVT_OVERFLOW] = job.gap;
    events[EVT_SAMPLE_PARITY] = job.sparity;
    events[EVT_SYMBOL_PARITY] = i_stage.symbol_parity;
    events[EVT_STARVATION] = i_stage.car_starvation;
    events[EVT_DIVERGENCE] = i_stage.eq_diverge;
    events[EVT_RUNAWAY] = i_stage.runaway && state != ST_RESTART;
    events[EVT_LOSS_OF_LOCK] = state == ST_TRACK && lock_lost;
    events[EVT_FALSE_LOCK] = (state == ST_NARROW || state == ST_TRACK) && i_stage.false_lock;
    events[EVT_PHASE_HIT] = state == ST_TRACK && i_stage.phase_hit;
    events[EVT_CYCLE_SLIP] = state == ST_TRACK && i_stage.cycle_slip;
    events[EVT_QUAD_JUMP] = state == ST_TRACK && i_stage.quad_jump;
    events[EVT_LEVEL_STEP] = job.step;

    next_state = state;
    qualify = 1'b0;
    load_now = 1'b0;
    fail = 1'b0;
    fail_coarse = 1'b0;
    fail_resolved = 1'b0;
    fail_hold = 1'b0;
    direct = 1'b0;
    relock = 1'b0;
    reenter = 1'b0;
    level_step = 1'b0;
    kept_retry = 1'b0;
    recentre = 1'b0;
    command = 1'b0;
    command_full = 1'b0;

    // Priority of the event table
    if (i_stage.symbol_parity) begin
      if (!(state == ST_RESTART && history.full)) begin
        next_state = ST_RESTART;
        reenter = 1'b1;
        command = 1'b1;
        command_full = 1'b1;
      end
    end else if (state == ST_RESTART) begin
      if (job.restart) begin
        next_state = history.full ? ST_INIT : ST_SETTLE;
        relock = !history.full;
      end else if (i_stage.restart_due) begin
        reenter = 1'b1;
        command = 1'b1;
        command_full = history.full;
      end
    end else if (job.sparity || i_stage.runaway) begin
      next_state = ST_RESTART;
      command = 1'b1;
    end else if (state == ST_HOLD) begin
      if (!job.los) begin
        next_state = ST_SETTLE;
        relock = 1'b1;
      end
    end else if (job.los) begin
      next_state = ST_HOLD;
      events[EVT_LOS] = 1'b1;
    end else if (job.gap) begin
      next_state = ST_SETTLE;
      reenter = 1'b1;
      relock = in_loop;
    end else if (state == ST_INIT) begin
      next_state = ST_SETTLE;
    end else if (i_stage.eq_diverge) begin
      next_state = ST_SETTLE;
      reenter = 1'b1;
      relock = in_loop;
    end else if (job.step) begin
      next_state = ST_SETTLE;
      reenter = 1'b1;
      level_step = 1'b1;
      relock = in_loop && history.merge == '0;
    end else if (state == ST_SETTLE) begin
      if (i_stage.settle_done) begin
        next_state = ST_ACQ;
        load_now   = 1'b1;
      end
    end else if (state == ST_TRACK && i_stage.phase_hit) begin
      next_state = ST_SETTLE;
      relock = 1'b1;
    end else if (failure_event) begin
      fail = 1'b1;
      fail_coarse = resolved || holding;
      fail_resolved = resolved;
      fail_hold = holding;
    end else if (edge_fault) begin
      // A window that missed the carrier moves on to the next search offset
      events[EVT_ALIAS] = 1'b1;
      fail = 1'b1;
      fail_coarse = !edge_pinned;
      direct = state == ST_ACQ;
    end else if (state == ST_NARROW && i_stage.lock_fail &&
                 (i_stage.cross_mod || i_stage.narrow_over)) begin
      // A diagonal lock off the carrier would otherwise wait here for the timeout. A square
      // constellation gets four windows, as its CMA taps can still converge after a short SETTLE.
      fail = 1'b1;
    end else if (state == ST_ACQ && acq_done) begin
      next_state = ST_NARROW;
    end else if (state == ST_NARROW && i_stage.lock_pass) begin
      next_state = ST_TRACK;
    end else if (state == ST_TRACK && !history.qualified && qualify_due && converged) begin
      if (i_stage.car_alias) begin
        events[EVT_ALIAS] = 1'b1;
        fail = 1'b1;
        fail_coarse = 1'b1;
        fail_resolved = i_stage.cross_mod;
      end else begin
        qualify = 1'b1;
        events[EVT_LOCK] = 1'b1;
      end
    end else if (timed && i_stage.expired) begin
      fail = 1'b1;
      fail_coarse = resolved || holding;
      fail_resolved = resolved;
      fail_hold = holding;
    end else if (state == ST_ACQ && history.kept && i_stage.kept_overdue) begin
      next_state = ST_SETTLE;
      relock = 1'b1;
      kept_retry = 1'b1;
    end else if (state == ST_ACQ && i_stage.kept_overdue && i_stage.cross_mod &&
                 !i_stage.closing) begin
      // A window that missed the carrier moves on to the next search offset
      fail = 1'b1;
      direct = 1'b1;
    end else if (state == ST_ACQ && !history.kept && i_stage.recentre) begin
      // The estimate of the last SETTLE job came from an equalizer still converging. The
      // attempt and the search go on, so nothing counts.
      recentre = 1'b1;
      reenter  = 1'b1;
    end

    // The equalizer and the coarse estimate have had their SETTLE, so a missed window
    // starts the next one at once
    if (fail) begin
      relock = !i_stage.escalate && !direct;
      if (i_stage.escalate) begin
        next_state = ST_RESTART;
        command = 1'b1;
        command_full = 1'b1;
        events[EVT_RESTART] = 1'b1;
      end else if (direct) begin
        next_state = ST_ACQ;
        reenter = 1'b1;
      end else begin
        next_state = ST_SETTLE;
      end
    end
  end

  assign next_window = fail && direct && !i_stage.escalate;

  // COMMAND SPACING
  logic     pending;
  request_e pending_kind;
  logic     send;

  sdm_recovery_command u_command (
      .i_state       (state),
      .i_next_state  (next_state),
      .i_command     (command),
      .i_command_full(command_full),
      .i_flagged     (job.restart),
      .i_held        (history.held),
      .i_held_kind   (history.held_kind),
      .i_sent        (history.sent),
      .i_landed      (i_stage.landed),
      .o_pending     (pending),
      .o_pending_kind(pending_kind),
      .o_send        (send)
  );

  assign merging = level_step && history.merge != '0;

  // Multimodulus jobs leave the attempt timer as it is
  logic timer_held;

  assign timer_held = state == ST_TRACK && history.eq_phase == DD_MMA;

  // Next history word
  always_comb begin
    next = history;
    next.state = next_state;
    next.kept = (history.kept || qualify) && !i_stage.eq_diverge && next_state != ST_INIT &&
        !(fail && timed) && !kept_retry;
    next.merge = i_stage.merge_dec;
    next.pin_run = i_stage.pin_run_inc;

    if (next_state != state || reenter) begin
      next.count = '0;
    end else if (state == ST_SETTLE || state == ST_RESTART) begin
      next.count = i_stage.count_inc;
    end else if (state == ST_ACQ) begin
      next.count = i_stage.steady ? i_stage.count_inc : COUNT_W'(1);
    end else if (state == ST_NARROW) begin
      next.count = i_stage.count_inc;
    end else if (timed) begin
      next.count = i_stage.mer_ok ? i_stage.count_inc : '0;
    end

    if (state == ST_ACQ || state == ST_NARROW) begin
      next.average = i_stage.average_base + i_stage.average_move;
    end
    if (state == ST_ACQ && !i_stage.steady) begin
      next.anchor = i_stage.average_base;
    end

    if (state == ST_SETTLE || recentre) begin
      next.coarse = i_stage.coarse_freq;
    end

    next.r3_average = i_stage.r3_average_base + i_stage.r3_average_move;
    next.r3_running = history.r3_running || state == ST_ACQ;

    // The count holds at 1, so a timeout that loses to another event acts on the next job.
    // The multimodulus phase never qualifies and always runs M jobs, so its jobs leave the
    // count as it is.
    if (timed && !timer_held && history.remaining > TIMER_W'(1)) begin
      next.remaining = i_stage.remaining_dec;
    end

    if (load_now) begin
      next.remaining = history.limit;
      next.load = LOAD_KEEP;
    end

    if (command) begin
      next.full = pending_kind == REQ_FULL;
    end

    next.sent = send || (history.sent && !i_stage.landed);
    next.held = pending && !send;
    next.held_kind = pending_kind;
    if (send) begin
      next.landing = job.icount + ICOUNT_W'(RESTART_LEAD);
    end

    if (next_state == ST_HOLD || job.gap) begin
      next.gap = 1'b1;
    end

    if (relock) begin
      next.relocks = i_stage.relocks_inc;
    end

    if (merging) begin
      next.merge = '0;
      next.attempts = i_stage.attempts_dec;
      next.negative = !history.negative;
      if (!history.negative) next.magnitude = i_stage.magnitude_back;
      if (history.doubled) begin
        next.doublings = i_stage.doublings_dec;
        next.limit = i_stage.limit_half;
      end
      next.load = LOAD_KEEP;
    end

    if (fail) begin
      // A failure that keeps the search in its place leaves a level step nothing to take back
      next.merge = (events[EVT_LOSS_OF_LOCK] && !i_stage.escalate && !fail_coarse) ?
          MERGE_W'(MERGE_WINDOW) : '0;
      next.doubled = i_stage.can_double;
      next.attempts = i_stage.attempts_inc;
      if (state != ST_TRACK && i_stage.car_starvation) begin
        next.tau_default = 1'b1;
      end
      if (i_stage.escalate) begin
        next.restarts = i_stage.restarts_inc;
      end else begin
        next.limit = i_stage.limit_double;
        next.doublings = i_stage.doublings_inc;
        if (fail_hold) begin
          next.load = LOAD_HOLD;
        end else if (fail_coarse) begin
          next.load = fail_resolved ? LOAD_RESOLVED : LOAD_COARSE;
        end else begin
          if (next_window) begin
            next.load = LOAD_KEEP;
          end else if (i_stage.r3_next) begin
            next.load = LOAD_R3;
          end else begin
            next.load = LOAD_STEP;
          end
          next.magnitude = (history.negative || i_stage.magnitude_zero) ? i_stage.magnitude_up :
              history.magnitude;
          next.negative = !(history.negative || i_stage.magnitude_zero);
        end
      end
      if (next_window) begin
        next.remaining = i_stage.limit_double;
      end
    end

    next.qualified = next_state == ST_TRACK && (history.qualified || qualify);
    if (qualify) begin
      next.merge = '0;
      next.attempts = '0;
      next.limit = TIMER_W'(i_stage.timeout);
      next.doublings = '0;
      next.magnitude = '0;
      next.negative = 1'b0;
      next.gap = 1'b0;
      next.load = LOAD_KEEP;
    end

    // Equalizer phase
    if (next_state == ST_TRACK && state != ST_TRACK) begin
      next.eq_phase = i_stage.track_centre ? DD_HANDOVER : first_phase;
      next.phase_count = '0;
    end else if (next_state == ST_TRACK) begin
      next.phase_count = i_stage.phase_count_inc;
      case (history.eq_phase)
        // DD qualifies on its own MER, not on that of the NARROW detector before it
        DD_HANDOVER:
        if (i_stage.phase_done) begin
          next.eq_phase = first_phase;
          next.phase_count = '0;
          next.count = '0;
        end
        DD_GATED:
        if (gated_end) begin
          next.eq_phase = DD_FULL;
          next.phase_count = '0;
        end
        DD_GATED_DFE:
        if (gated_end) begin
          next.eq_phase = DD_SHORT;
          next.phase_count = '0;
        end
        DD_MMA:
        if (i_stage.phase_done) begin
          next.eq_phase = DD_GATED_DFE;
          next.phase_count = '0;
        end
        DD_FULL: if (i_stage.phase_done && !i_stage.dwell_never) next.eq_phase = DD_FINE;
        DD_SHORT: if (i_stage.phase_done && !i_stage.dwell_never) next.eq_phase = DD_FINE;
        default: ;
      endcase
    end
  end

  // 128- and 512-QAM enter TRACK on the NARROW average, because their NARROW integrator wanders
  // several hundred Hz about the carrier and DD does not pull that back in. The hand-over that
  // follows narrows the phase wander of the NARROW detector before DD takes over.
  assign track_entry = state == ST_NARROW && next_state == ST_TRACK && i_stage.track_centre;

  // Next control word
  always_comb begin
    control_next.state = next_state;
    control_next.qualified = next.qualified;
    control_next.centre_load = (load_now && history.load != LOAD_HOLD &&
        (history.load != LOAD_KEEP || i_stage.stale)) || next_window || track_entry || recentre;
    if (track_entry) begin
      control_next.centre = next.average;
    end else if (recentre) begin
      control_next.centre = i_stage.coarse_freq;
    end else begin
      control_next.centre = control_next.centre_load ? centre_sum : '0;
    end
    control_next.tau_default = next.tau_default;
    control_next.kept = next.kept;
    control_next.eq_phase = next.eq_phase;
  end

  assign rec_valid = next.qualified && events[NUM_EVT-1:1] == '0;

  // OUTPUTS
  assign o_state = state;
  assign o_next_state = next_state;
  assign o_next = next;
  assign o_control = control_next;
  assign o_events = events;
  assign o_rec_valid = rec_valid;
  assign o_send = send;
  assign o_send_kind = pending_kind;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_gated_only_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && next_state == ST_TRACK && state != ST_TRACK && history.kept |->
      next.eq_phase == (i_stage.track_centre ? DD_HANDOVER : DD_FULL));
  a_qualified_converged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && qualify |-> converged);
  a_kept_until_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && history.kept && next_state != ST_INIT && !i_stage.eq_diverge && !(fail && timed) &&
      !kept_retry |-> next.kept);
  a_closing_first_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_stage.closing |-> i_stage.cross_mod && i_stage.magnitude_zero);
  a_kept_retry_not_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && kept_retry |-> !next.kept && next.attempts == history.attempts &&
      next.limit == history.limit);
  a_kept_dropped_by_failure :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && fail && timed |-> !next.kept);
  a_merge_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> next.merge <= MERGE_W'(MERGE_WINDOW));
  a_step_not_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && level_step |-> !fail && next.attempts <= history.attempts);
  a_pinned_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_stage.car_pinned |-> history.pin_run == '1 && next.pin_run == '1);
  a_pinned_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && edge_pinned && events[EVT_ALIAS] && !i_stage.escalate |->
      (state == ST_ACQ ? next_window : next.load inside {LOAD_STEP, LOAD_R3}));
  a_recentre_not_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && recentre |-> !i_stage.cross_mod && next_state == ST_ACQ && events == '0 &&
      control_next.centre_load && control_next.centre == i_stage.coarse_freq &&
      next.coarse == i_stage.coarse_freq && next.count == '0 && next.load == history.load &&
      next.attempts == history.attempts && next.limit == history.limit &&
      next.magnitude == history.magnitude && next.relocks == history.relocks &&
      next.remaining == i_stage.remaining_dec);
  a_acq_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && state == ST_ACQ && i_stage.kept_overdue && i_stage.cross_mod &&
      !i_stage.closing |-> next_state != ST_ACQ || next_window);
  a_next_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && next_window |-> next_state == ST_ACQ && control_next.centre_load &&
      next.load == LOAD_KEEP && next.count == '0 && next.remaining == next.limit &&
      next.relocks == history.relocks);
  a_resolved_before_qualification :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && fail && next.load == LOAD_RESOLVED |-> resolved && !edge_fault);
  a_resolved_keeps_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && fail && fail_resolved && !i_stage.escalate |-> next.load == LOAD_RESOLVED &&
      next.magnitude == history.magnitude && next.negative == history.negative &&
      next.merge == '0);
  a_hold_gated_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && fail && !i_stage.escalate |->
      (next.load == LOAD_HOLD) == (holding && !events[EVT_ALIAS]));
  a_hold_keeps_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && fail && next.load == LOAD_HOLD |-> state == ST_TRACK && !history.qualified &&
      !history.kept && !i_stage.gated_skip && !i_stage.cross_mod && next_state == ST_SETTLE &&
      next.magnitude == history.magnitude && next.negative == history.negative &&
      next.merge == '0 && next.attempts == i_stage.attempts_inc && !next.kept);
  a_hold_no_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && load_now && history.load == LOAD_HOLD |-> !control_next.centre_load);
  a_r3_offsets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && fail && next.load == LOAD_R3 |-> i_stage.cross_mod && i_stage.r3_next &&
      !fail_coarse && (i_stage.magnitude_zero ?
      next.magnitude == i_stage.magnitude_up && !next.negative :
      next.magnitude == history.magnitude && next.negative));
  a_narrow_fail_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && state == ST_NARROW && i_stage.lock_fail &&
      (i_stage.cross_mod || i_stage.narrow_over) |-> next_state != ST_NARROW);
  a_narrow_counts_jobs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && state == ST_NARROW && next_state == ST_NARROW |-> next.count == i_stage.count_inc);
  a_gated_mer_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && gated_job && !i_stage.lock_fail |-> !events[EVT_LOSS_OF_LOCK]);
  a_gated_ends_right :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && gated_job && history.eq_phase inside {DD_GATED, DD_GATED_DFE} &&
      next_state == ST_TRACK && next.eq_phase inside {DD_FULL, DD_SHORT} |->
      i_stage.phase_done && (mer_done || i_stage.gated_over));
  a_short_after_gated_dfe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && next_state == ST_TRACK && next.eq_phase == DD_SHORT |->
      state == ST_TRACK && history.eq_phase inside {DD_GATED_DFE, DD_SHORT});
  a_short_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && state == ST_TRACK && history.eq_phase == DD_SHORT && next_state == ST_TRACK |->
      next.eq_phase == ((i_stage.phase_done && !i_stage.dwell_never) ? DD_FINE : DD_SHORT));
  a_mma_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && state == ST_TRACK && history.eq_phase == DD_MMA && next_state == ST_TRACK |->
      next.eq_phase == (i_stage.phase_done ? DD_GATED_DFE : DD_MMA));
  a_mma_at_entry_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && next_state == ST_TRACK && next.eq_phase == DD_MMA |->
      (state == ST_TRACK && history.eq_phase == DD_MMA) ||
      (state != ST_TRACK && i_stage.mma_start && !history.kept));
  a_mma_timer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && timer_held |-> next.remaining == history.remaining);
  a_mma_unqualified :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && state == ST_TRACK && history.eq_phase inside {DD_MMA, DD_GATED_DFE} |-> !qualify);
  a_handover_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && state == ST_TRACK && history.eq_phase == DD_HANDOVER && next_state == ST_TRACK |->
      (next.eq_phase == DD_HANDOVER) == (history.phase_count < COUNT_W'(HANDOVER_JOBS - 1)));
  a_handover_unqualified :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && state == ST_TRACK && history.eq_phase == DD_HANDOVER |-> !qualify);
  a_handover_track_centre :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && next_state == ST_TRACK && next.eq_phase == DD_HANDOVER |-> i_stage.track_centre);
  a_track_entry_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && state == ST_NARROW && next_state == ST_TRACK |->
      control_next.centre_load == i_stage.track_centre &&
      (!i_stage.track_centre || control_next.centre == next.average));
  a_settle_before_acq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && next_state == ST_ACQ && state != ST_ACQ |-> state == ST_SETTLE);
`endif

endmodule
