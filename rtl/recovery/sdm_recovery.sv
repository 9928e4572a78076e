// Per-channel recovery state machine of the symbol pipeline.
module sdm_recovery
  import sdm_pkg::*;
  import sdm_recovery_pkg::*;
#(
    parameter int EVT_OFFSET = EVT_OFFSET_DEFAULT
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // job, at issue
    input  logic                           i_job_valid,
    input  symbol_job_t                    i_job,
    // job control, at CTRL_OFFSET
    output logic                           o_ctl_valid,
    output recovery_ctl_t                  o_ctl,
    // configuration and events, at EVT_OFFSET
    input  recovery_cfg_t                  i_cfg,
    input  logic                           i_eq_parity_err,
    input  logic                           i_eq_diverge,
    input  logic                           i_car_parity_err,
    input  logic                           i_car_alias,
    input  logic                           i_car_starvation,
    input  logic signed      [PHASE_W-1:0] i_car_loop_freq,
    input  logic signed      [PHASE_W-1:0] i_car_coarse_freq,
    input  logic                           i_mon_parity_err,
    input  logic                           i_mon_mer_ok,
    input  logic                           i_mon_mer_loss,
    input  logic                           i_mon_lock_pass,
    input  logic                           i_mon_lock_fail,
    input  logic                           i_mon_false_lock,
    input  logic                           i_mon_phase_hit,
    input  logic                           i_mon_cycle_slip,
    input  logic                           i_mon_quad_jump,
    input  logic                           i_mon_runaway,
    // parity injection for RAM 9
    input  logic                           i_inject_arm,
    input  logic             [   CH_W-1:0] i_inject_ch,
    output logic                           o_inject_done,
    // record bits, status and sample-side command, at EVT_OFFSET + 3
    output logic                           o_out_valid,
    output logic             [   CH_W-1:0] o_out_ch,
    output logic                           o_rec_valid,
    output logic                           o_rec_gap,
    output logic                           o_rec_carrier_lock,
    output logic                           o_invalidate,
    output logic             [NUM_EVT-1:0] o_events,
    output recovery_status_t               o_status,
    output logic                           o_cmd_valid,
    output sample_cmd_t                    o_cmd,
    output logic                           o_cmd_full
);

  // STAGE OFFSETS FROM ISSUE
  localparam int READ_HISTORY = EVT_OFFSET - 2;
  localparam int STAGE1 = EVT_OFFSET + 1;  // events and history word registered
  localparam int WRITE_OFFSET = EVT_OFFSET + 3;

  typedef struct packed {
    logic [ICOUNT_W-1:0] icount;
    logic control_err;
    logic step;  // level step from the AGC
    logic gap;
    logic los;
    logic sparity;
    logic restart;  // mid interpolant carries the sample-side restart flag
    logic reinit;
    logic [CH_W-1:0] ch;
  } job_info_t;

  typedef struct packed {
    logic [ICOUNT_W-1:0] icount;
    logic step;
    logic gap;
    logic los;
    logic sparity;
    logic restart;
    logic [CH_W-1:0] ch;
  } decision_info_t;

  // JOB PIPELINE
  logic      [STAGE1:1] valid_r;
  job_info_t            info_r  [STAGE1+1];  // entry k is the job at offset k

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGE1-1:1], i_job_valid};
    end
  end

  logic control_err;

  always_ff @(posedge i_clk) begin
    info_r[1].ch <= i_job.ch;
    info_r[1].reinit <= i_job.reinit;
    info_r[1].restart <= i_job.mid.restart;
    info_r[1].sparity <= i_job.mid.sparity | i_job.ontime.sparity;
    info_r[1].los <= i_job.mid.los | i_job.ontime.los;
    info_r[1].gap <= i_job.mid.gap | i_job.ontime.gap;
    info_r[1].step <= i_job.mid.step | i_job.ontime.step;
    info_r[1].control_err <= 1'b0;
    info_r[1].icount <= i_job.icount;
    for (int k = 2; k <= STAGE1; k++) begin
      info_r[k] <= info_r[k-1];
    end
    info_r[CTRL_OFFSET].control_err <= control_err;
  end

  // CONTEXT RAMS
  logic                     write_r;
  logic          [CH_W-1:0] write_ch_r;
  logic                     write_flip_r;
  control_word_t            control_wdata_r;
  history_word_t            history_wdata_r;
  control_word_t            control_rdata;
  logic                     control_rpar_err;
  history_word_t            history_rdata;
  logic                     history_rpar_err;
  logic                     history_read;

  // Reads land on even offsets and writes on odd ones, so the two never meet
  sdm_ram_1p #(
      .DEPTH(NUM_CH),
      .WIDTH($bits(control_word_t))
  ) u_control_ram (
      .i_clk      (i_clk),
      .i_en       (i_job_valid | write_r),
      .i_we       (write_r),
      .i_addr     (write_r ? write_ch_r : i_job.ch),
      .i_wdata    (control_wdata_r),
      .i_wpar_flip(write_flip_r),
      .o_rdata    (control_rdata),
      .o_rpar_err (control_rpar_err)
  );

  assign history_read = valid_r[READ_HISTORY];

  sdm_ram_1p #(
      .DEPTH(NUM_CH),
      .WIDTH($bits(history_word_t))
  ) u_history_ram (
      .i_clk      (i_clk),
      .i_en       (history_read | write_r),
      .i_we       (write_r),
      .i_addr     (write_r ? write_ch_r : info_r[READ_HISTORY].ch),
      .i_wdata    (history_wdata_r),
      .i_wpar_flip(write_flip_r),
      .o_rdata    (history_rdata),
      .o_rpar_err (history_rpar_err)
  );

  // JOB CONTROL
  control_word_t control_r;
  logic          control_par_r;
  control_word_t control_use;

  always_ff @(posedge i_clk) begin
    control_r <= control_rdata;
    control_par_r <= control_rpar_err;
  end

  assign control_err = valid_r[CTRL_OFFSET-1] & control_par_r & ~info_r[CTRL_OFFSET-1].reinit;
  assign control_use = (info_r[CTRL_OFFSET-1].reinit || control_par_r) ? '0 : control_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ctl_valid <= 1'b0;
    end else begin
      o_ctl_valid <= valid_r[CTRL_OFFSET-1];
    end
  end

  always_ff @(posedge i_clk) begin
    o_ctl <= control_of(control_use);
  end

  // EVENT INPUTS
  // Both thresholds are taken down by one here, so stage 1 compares the
  // count before its increment. A zero acts as one.
  history_word_t                  history_r;
  logic                           history_par_r;
  logic          [   PHASE_W-1:0] freq_step_r;
  logic          [          19:0] timeout_r;
  logic          [DOUBLING_W-1:0] max_doublings_r;
  logic          [DOUBLING_W-1:0] max_failures_r;
  logic          [   COUNT_W-1:0] dwell_less_r;
  logic          [   COUNT_W-1:0] settle_less_r;
  logic          [DOUBLING_W-1:0] failures_less_r;
  logic                           eq_parity_r;
  logic                           eq_diverge_r;
  logic                           car_parity_r;
  logic                           car_alias_r;
  logic                           car_starvation_r;
  logic signed   [   PHASE_W-1:0] loop_freq_r;
  logic signed   [   PHASE_W-1:0] coarse_freq_r;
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

  always_ff @(posedge i_clk) begin
    history_r <= history_rdata;
    history_par_r <= history_rpar_err;
    freq_step_r <= i_cfg.freq_step;
    timeout_r <= i_cfg.timeout;
    max_doublings_r <= i_cfg.max_doublings;
    max_failures_r <= i_cfg.max_failures;
    dwell_less_r <= (i_cfg.dwell == '0) ? '0 : i_cfg.dwell - COUNT_W'(1);
    settle_less_r <= (i_cfg.settle == '0) ? '0 : i_cfg.settle - COUNT_W'(1);
    failures_less_r <= i_cfg.max_failures - DOUBLING_W'(1);
    eq_parity_r <= i_eq_parity_err;
    eq_diverge_r <= i_eq_diverge;
    car_parity_r <= i_car_parity_err;
    car_alias_r <= i_car_alias;
    car_starvation_r <= i_car_starvation;
    loop_freq_r <= i_car_loop_freq;
    coarse_freq_r <= i_car_coarse_freq;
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

  // STAGE 1, RESET VALUES, COUNTS AND SUMS
  job_info_t                   job1;
  logic                        add_job;
  logic                        keep_all;
  logic                        keep_counters;
  history_word_t               history;
  logic          [PHASE_W-1:0] drift;
  logic          [  PHASE_W:0] magnitude_sum;

  assign job1 = info_r[STAGE1];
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

  assign drift = loop_freq_r - history.anchor;
  // The step is added to the raw history word and the reset value is
  // selected after the add, to keep the select out of the carry path. The
  // sum is saturated where stage 2 reads it, so this stage holds one add
  // and one 2:1 select.
  assign magnitude_sum = {1'b0, history_r.magnitude} + {1'b0, freq_step_r};

  // Undo of a loss of lock that a level step joins. A channel that starts from reset values
  // has a merge count of zero, so the raw history word can feed the subtract.
  logic [PHASE_W:0] magnitude_back;

  assign magnitude_back = {1'b0, history_r.magnitude} - {1'b0, freq_step_r};

  history_word_t                   h_r;
  decision_info_t                  job2_r;
  logic                            valid2_r;
  logic                            symbol_parity_r;
  logic           [   COUNT_W-1:0] count_inc_r;
  logic                            dwell_done_r;  // count + 1 reaches DWELL
  logic                            dwell_one_r;
  logic                            settle_done_r;
  logic                            restart_due_r;  // the RESTART wait reaches its timeout
  logic                            landed_r;  // the pair named by the last command sent
  logic                            steady_r;
  logic                            expired_r;
  logic           [   TIMER_W-1:0] remaining_dec_r;
  logic           [   TIMER_W-1:0] limit_double_r;
  logic           [DOUBLING_W-1:0] doublings_inc_r;
  logic           [     PHASE_W:0] magnitude_sum_r;  // carry out in the top bit
  logic                            magnitude_zero_r;
  logic           [ ATTEMPT_W-1:0] attempts_inc_r;
  logic                            escalate_r;
  logic           [ COUNTER_W-1:0] relocks_inc_r;
  logic           [ COUNTER_W-1:0] restarts_inc_r;
  logic           [ ATTEMPT_W-1:0] attempts_dec_r;
  logic           [DOUBLING_W-1:0] doublings_dec_r;
  logic           [   TIMER_W-1:0] limit_half_r;
  logic                            can_double_r;
  logic           [     PHASE_W:0] magnitude_back_r;  // borrow in the top bit
  logic           [   MERGE_W-1:0] merge_dec_r;
  logic           [   PHASE_W-1:0] addend_r;
  logic                            carry_r;
  logic           [          19:0] timeout2_r;
  logic                            eq_diverge2_r;
  logic                            car_alias2_r;
  logic                            car_starvation2_r;
  logic signed    [   PHASE_W-1:0] loop_freq2_r;
  logic signed    [   PHASE_W-1:0] coarse_freq2_r;
  logic                            mer_ok2_r;
  logic                            mer_loss2_r;
  logic                            lock_pass2_r;
  logic                            lock_fail2_r;
  logic                            false_lock2_r;
  logic                            phase_hit2_r;
  logic                            cycle_slip2_r;
  logic                            quad_jump2_r;
  logic                            runaway2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid2_r <= 1'b0;
    end else begin
      valid2_r <= valid_r[STAGE1];
    end
  end

  always_ff @(posedge i_clk) begin
    h_r <= history;
    job2_r.icount <= job1.icount;
    job2_r.gap <= job1.gap;
    job2_r.step <= job1.step;
    job2_r.los <= job1.los;
    job2_r.sparity <= job1.sparity;
    job2_r.restart <= job1.restart;
    job2_r.ch <= job1.ch;
    symbol_parity_r <= job1.control_err | (history_par_r & ~job1.reinit) | eq_parity_r |
        car_parity_r | mon_parity_r;

    count_inc_r <= (history.count == '1) ? history.count : history.count + COUNT_W'(1);
    dwell_done_r <= history.count >= dwell_less_r;
    dwell_one_r <= dwell_less_r == '0;
    settle_done_r <= history.count >= settle_less_r;
    restart_due_r <= history.count >= COUNT_W'(RESTART_TIMEOUT - 1);
    landed_r <= keep_counters && history_r.sent && history_r.landing == job1.icount;
    steady_r <= (history.count != '0) && $signed(
        drift
    ) >= -(2 ** STEADY_SHIFT) && $signed(
        drift
    ) < 2 ** STEADY_SHIFT;

    expired_r <= history.remaining == TIMER_W'(1);
    remaining_dec_r <= history.remaining - TIMER_W'(1);
    if (history.doublings < max_doublings_r) begin
      limit_double_r  <= history.limit[TIMER_W-1] ? '1 : {history.limit[TIMER_W-2:0], 1'b0};
      doublings_inc_r <= history.doublings + DOUBLING_W'(1);
    end else begin
      limit_double_r  <= history.limit;
      doublings_inc_r <= history.doublings;
    end

    magnitude_sum_r <= keep_all ? magnitude_sum : {1'b0, freq_step_r};
    magnitude_zero_r <= history.magnitude == '0;

    attempts_inc_r <= (history.attempts == '1) ? history.attempts :
        history.attempts + ATTEMPT_W'(1);
    escalate_r <= (max_failures_r != '0) && (history.attempts >= ATTEMPT_W'(failures_less_r));
    relocks_inc_r <= (history.relocks == '1) ? history.relocks : history.relocks + COUNTER_W'(1);
    restarts_inc_r <= (history.restarts == '1) ? history.restarts :
        history.restarts + COUNTER_W'(1);

    attempts_dec_r <= (history.attempts == '0) ? '0 : history.attempts - ATTEMPT_W'(1);
    doublings_dec_r <= (history.doublings == '0) ? '0 : history.doublings - DOUBLING_W'(1);
    limit_half_r <= history.limit >> 1;
    can_double_r <= history.doublings < max_doublings_r;
    magnitude_back_r <= magnitude_back;
    merge_dec_r <= (history.merge == '0) ? '0 : history.merge - MERGE_W'(1);

    addend_r <= '0;
    if (history.load == LOAD_STEP) begin
      addend_r <= history.negative ? ~history.magnitude : history.magnitude;
    end
    carry_r <= history.load == LOAD_STEP && history.negative;

    timeout2_r <= timeout_r;
    eq_diverge2_r <= eq_diverge_r;
    car_alias2_r <= car_alias_r;
    car_starvation2_r <= car_starvation_r;
    loop_freq2_r <= loop_freq_r;
    coarse_freq2_r <= coarse_freq_r;
    mer_ok2_r <= mer_ok_r;
    mer_loss2_r <= mer_loss_r;
    lock_pass2_r <= lock_pass_r;
    lock_fail2_r <= lock_fail_r;
    false_lock2_r <= false_lock_r;
    phase_hit2_r <= phase_hit_r;
    cycle_slip2_r <= cycle_slip_r;
    quad_jump2_r <= quad_jump_r;
    runaway2_r <= runaway_r;
  end

  // Magnitude saturation
  logic [PHASE_W-1:0] magnitude_inc;
  logic [PHASE_W-1:0] magnitude_dec;

  assign magnitude_inc = magnitude_sum_r[PHASE_W] ? '1 : magnitude_sum_r[PHASE_W-1:0];
  assign magnitude_dec = magnitude_back_r[PHASE_W] ? '0 : magnitude_back_r[PHASE_W-1:0];

  // STAGE 2, DECISION
  state_e                      state;
  logic                        in_loop;  // ACQ, NARROW or TRACK
  logic                        timed;  // the attempt timer runs
  logic          [PHASE_W-1:0] centre_sum;
  logic                        failure_event;
  logic                        acq_done;
  logic                        mer_done;
  logic                        lock_lost;
  history_word_t               next;
  state_e                      next_state;
  logic          [NUM_EVT-1:0] events;
  logic                        qualify;
  logic                        load_now;
  logic                        fail;
  logic                        fail_coarse;
  logic                        relock;
  logic                        reenter;  // count starts over
  logic                        level_step;  // the job acts on a level step
  logic                        merging;  // and undoes the loss of lock before it
  logic                        command;
  logic                        command_full;
  control_word_t               control_next;
  logic                        rec_valid;

  assign state = h_r.state;
  assign in_loop = state == ST_ACQ || state == ST_NARROW || state == ST_TRACK;
  assign timed = in_loop && !h_r.qualified;
  assign centre_sum = coarse_freq2_r + addend_r + PHASE_W'(carry_r);
  assign lock_lost = mer_loss2_r || lock_fail2_r;
  assign failure_event = ((state == ST_ACQ || state == ST_NARROW) && car_starvation2_r) ||
      ((state == ST_NARROW || state == ST_TRACK) && false_lock2_r) ||
      (state == ST_TRACK && lock_lost);
  assign acq_done = steady_r ? dwell_done_r : dwell_one_r;
  assign mer_done = mer_ok2_r && dwell_done_r;

  // Raw events
  always_comb begin
    events = '0;
    events[EVT_OVERFLOW] = job2_r.gap;
    events[EVT_SAMPLE_PARITY] = job2_r.sparity;
    events[EVT_SYMBOL_PARITY] = symbol_parity_r;
    events[EVT_STARVATION] = car_starvation2_r;
    events[EVT_DIVERGENCE] = eq_diverge2_r;
    events[EVT_RUNAWAY] = runaway2_r && state != ST_RESTART;
    events[EVT_LOSS_OF_LOCK] = state == ST_TRACK && lock_lost;
    events[EVT_FALSE_LOCK] = (state == ST_NARROW || state == ST_TRACK) && false_lock2_r;
    events[EVT_PHASE_HIT] = state == ST_TRACK && phase_hit2_r;
    events[EVT_CYCLE_SLIP] = state == ST_TRACK && cycle_slip2_r;
    events[EVT_QUAD_JUMP] = state == ST_TRACK && quad_jump2_r;
    events[EVT_LEVEL_STEP] = job2_r.step;

    next_state = state;
    qualify = 1'b0;
    load_now = 1'b0;
    fail = 1'b0;
    fail_coarse = 1'b0;
    relock = 1'b0;
    reenter = 1'b0;
    level_step = 1'b0;
    command = 1'b0;
    command_full = 1'b0;

    // Priority of the event table
    if (symbol_parity_r) begin
      if (!(state == ST_RESTART && h_r.full)) begin
        next_state = ST_RESTART;
        reenter = 1'b1;
        command = 1'b1;
        command_full = 1'b1;
      end
    end else if (state == ST_RESTART) begin
      if (job2_r.restart) begin
        next_state = h_r.full ? ST_INIT : ST_SETTLE;
        relock = !h_r.full;
      end else if (restart_due_r) begin
        reenter = 1'b1;
        command = 1'b1;
        command_full = h_r.full;
      end
    end else if (job2_r.sparity || runaway2_r) begin
      next_state = ST_RESTART;
      command = 1'b1;
    end else if (state == ST_HOLD) begin
      if (!job2_r.los) begin
        next_state = ST_SETTLE;
        relock = 1'b1;
      end
    end else if (job2_r.los) begin
      next_state = ST_HOLD;
      events[EVT_LOS] = 1'b1;
    end else if (job2_r.gap) begin
      next_state = ST_SETTLE;
      reenter = 1'b1;
      relock = in_loop;
    end else if (state == ST_INIT) begin
      next_state = ST_SETTLE;
    end else if (eq_diverge2_r) begin
      next_state = ST_SETTLE;
      reenter = 1'b1;
      relock = in_loop;
    end else if (job2_r.step) begin
      next_state = ST_SETTLE;
      reenter = 1'b1;
      level_step = 1'b1;
      relock = in_loop && h_r.merge == '0;
    end else if (state == ST_SETTLE) begin
      if (settle_done_r) begin
        next_state = ST_ACQ;
        load_now   = 1'b1;
      end
    end else if (state == ST_TRACK && phase_hit2_r) begin
      next_state = ST_SETTLE;
      relock = 1'b1;
    end else if (failure_event) begin
      fail = 1'b1;
    end else if (state == ST_ACQ && acq_done) begin
      next_state = ST_NARROW;
    end else if (state == ST_NARROW && lock_pass2_r) begin
      next_state = ST_TRACK;
    end else if (state == ST_TRACK && !h_r.qualified && mer_done) begin
      if (car_alias2_r) begin
        events[EVT_ALIAS] = 1'b1;
        fail = 1'b1;
        fail_coarse = 1'b1;
      end else begin
        qualify = 1'b1;
        events[EVT_LOCK] = 1'b1;
      end
    end else if (timed && expired_r) begin
      fail = 1'b1;
    end

    if (fail) begin
      relock = !escalate_r;
      if (escalate_r) begin
        next_state = ST_RESTART;
        command = 1'b1;
        command_full = 1'b1;
        events[EVT_RESTART] = 1'b1;
      end else begin
        next_state = ST_SETTLE;
      end
    end
  end

  // COMMAND SPACING
  // A command is sent only once the pair named by the previous one has been processed, so
  // it always finds the sample side's slot empty. Until then the newest request is held,
  // and a held restart is never replaced by a tracking command. A flagged pair has just
  // restarted the sample side, so it drops a held restart.
  logic     track_enter;
  logic     track_change;  // the sample side's tracking bit follows the TRACK state
  logic     request;
  request_e request_kind;
  logic     held_restart;
  logic     held_kept;
  logic     pending;
  request_e pending_kind;
  logic     send;

  assign track_enter  = state != ST_TRACK && next_state == ST_TRACK;
  assign track_change = track_enter || (state == ST_TRACK && next_state != ST_TRACK);
  assign request      = command || track_change;
  assign held_restart = h_r.held_kind == REQ_RESTART || h_r.held_kind == REQ_FULL;
  assign held_kept    = h_r.held && !(job2_r.restart && held_restart);

  always_comb begin
    if (command) request_kind = command_full ? REQ_FULL : REQ_RESTART;
    else if (track_enter) request_kind = REQ_TRACK_ON;
    else request_kind = REQ_TRACK_OFF;
  end

  always_comb begin
    pending = held_kept || request;
    pending_kind = h_r.held_kind;
    if (request && !held_kept) begin
      pending_kind = request_kind;
    end else if (command) begin
      pending_kind = (command_full || h_r.held_kind == REQ_FULL) ? REQ_FULL : REQ_RESTART;
    end else if (request && !held_restart) begin
      pending_kind = request_kind;
    end
  end

  assign send = pending && (!h_r.sent || landed_r);

  assign merging = level_step && h_r.merge != '0;

  // Next history word
  always_comb begin
    next = h_r;
    next.state = next_state;
    next.kept = (h_r.kept || qualify) && !eq_diverge2_r && next_state != ST_INIT;
    next.merge = merge_dec_r;

    if (next_state != state || reenter) begin
      next.count = '0;
    end else if (state == ST_SETTLE || state == ST_RESTART) begin
      next.count = count_inc_r;
    end else if (state == ST_ACQ) begin
      next.count = steady_r ? count_inc_r : COUNT_W'(1);
    end else if (timed) begin
      next.count = mer_ok2_r ? count_inc_r : '0;
    end

    if (state == ST_ACQ && !steady_r) begin
      next.anchor = loop_freq2_r;
    end

    // The count holds at 1, so a timeout that loses to another event acts on the next job
    if (timed && h_r.remaining > TIMER_W'(1)) begin
      next.remaining = remaining_dec_r;
    end

    if (load_now) begin
      next.remaining = h_r.limit;
      next.load = LOAD_KEEP;
    end

    if (command) begin
      next.full = pending_kind == REQ_FULL;
    end

    next.sent = send || (h_r.sent && !landed_r);
    next.held = pending && !send;
    next.held_kind = pending_kind;
    if (send) begin
      next.landing = job2_r.icount + ICOUNT_W'(RESTART_LEAD);
    end

    if (next_state == ST_HOLD || job2_r.gap) begin
      next.gap = 1'b1;
    end

    if (relock) begin
      next.relocks = relocks_inc_r;
    end

    if (merging) begin
      next.merge = '0;
      next.attempts = attempts_dec_r;
      next.negative = !h_r.negative;
      if (!h_r.negative) next.magnitude = magnitude_dec;
      if (h_r.doubled) begin
        next.doublings = doublings_dec_r;
        next.limit = limit_half_r;
      end
      next.load = LOAD_KEEP;
    end

    if (fail) begin
      next.merge = (events[EVT_LOSS_OF_LOCK] && !escalate_r) ? MERGE_W'(MERGE_WINDOW) : '0;
      next.doubled = can_double_r;
      next.attempts = attempts_inc_r;
      if (state != ST_TRACK && car_starvation2_r) begin
        next.tau_default = 1'b1;
      end
      if (escalate_r) begin
        next.restarts = restarts_inc_r;
      end else begin
        next.limit = limit_double_r;
        next.doublings = doublings_inc_r;
        if (fail_coarse) begin
          next.load = LOAD_COARSE;
        end else begin
          next.load = LOAD_STEP;
          next.magnitude = (h_r.negative || magnitude_zero_r) ? magnitude_inc : h_r.magnitude;
          next.negative = !(h_r.negative || magnitude_zero_r);
        end
      end
    end

    next.qualified = next_state == ST_TRACK && (h_r.qualified || qualify);
    if (qualify) begin
      next.merge = '0;
      next.attempts = '0;
      next.limit = TIMER_W'(timeout2_r);
      next.doublings = '0;
      next.magnitude = '0;
      next.negative = 1'b0;
      next.gap = 1'b0;
      next.load = LOAD_KEEP;
    end
  end

  // Next control word
  always_comb begin
    control_next.state = next_state;
    control_next.qualified = next.qualified;
    control_next.centre_load = load_now && h_r.load != LOAD_KEEP;
    control_next.centre = control_next.centre_load ? centre_sum : '0;
    control_next.tau_default = next.tau_default;
    control_next.kept = next.kept;
  end

  assign rec_valid = next.qualified && events[NUM_EVT-1:1] == '0;

  // OUTPUTS AND WRITE-BACK
  logic        inject_hit;
  sample_cmd_e send_kind;

  assign inject_hit = valid2_r && i_inject_arm && i_inject_ch == job2_r.ch;

  always_comb begin
    case (pending_kind)
      REQ_TRACK_ON:  send_kind = CMD_TRACK_ON;
      REQ_TRACK_OFF: send_kind = CMD_TRACK_OFF;
      default:       send_kind = CMD_RESTART;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= 1'b0;
      o_out_valid <= 1'b0;
      o_inject_done <= 1'b0;
      o_cmd_valid <= 1'b0;
    end else begin
      write_r <= valid2_r;
      o_out_valid <= valid2_r;
      o_inject_done <= inject_hit;
      o_cmd_valid <= valid2_r && send;
    end
  end

  always_ff @(posedge i_clk) begin
    write_ch_r <= job2_r.ch;
    write_flip_r <= inject_hit;
    control_wdata_r <= control_next;
    history_wdata_r <= next;

    o_out_ch <= job2_r.ch;
    o_rec_valid <= rec_valid;
    o_rec_gap <= next.gap;
    o_rec_carrier_lock <= state == ST_NARROW || state == ST_TRACK;
    o_invalidate <= events[NUM_EVT-1:1] != '0;
    o_events <= events;
    o_status.state <= next_state;
    o_status.attempts <= next.attempts;
    o_status.relocks <= next.relocks;
    o_status.restarts <= next.restarts;
    o_status.los <= job2_r.los;
    o_cmd.ch <= job2_r.ch;
    o_cmd.count <= job2_r.icount + ICOUNT_W'(RESTART_LEAD);
    o_cmd.kind <= send_kind;
    o_cmd_full <= send && pending_kind == REQ_FULL;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (EVT_OFFSET % 2 != 0 || EVT_OFFSET < 8 || WRITE_OFFSET >= SYMBOL_SPACING) begin : g_offset_check
    $error("EVT_OFFSET must be even, at least 8 and leave the write inside the symbol spacing");
  end

  a_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |=> !i_job_valid);
  a_control_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_job_valid && write_r));
  a_history_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(history_read && write_r));
  a_valid_in_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid && o_rec_valid |-> o_status.state == ST_TRACK && !o_invalidate && !o_rec_gap);
  a_restart_with_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid && o_cmd.kind == CMD_RESTART |-> o_out_valid && o_status.state == ST_RESTART);
  a_track_on_entering :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid && o_cmd.kind == CMD_TRACK_ON |-> o_out_valid && o_status.state == ST_TRACK
      && !o_cmd_full);
  a_track_off_leaving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid && o_cmd.kind == CMD_TRACK_OFF |-> o_out_valid && o_status.state != ST_TRACK
      && o_status.state != ST_RESTART && !o_cmd_full);
  a_dd_in_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctl_valid && o_ctl.eq_mode == EQ_DD |-> o_ctl.state == ST_TRACK);
  a_kept_until_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid2_r && h_r.kept && next_state != ST_INIT && !eq_diverge2_r |-> next.kept);
  a_merge_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid2_r |-> next.merge <= MERGE_W'(MERGE_WINDOW));
  a_step_not_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid2_r && level_step |-> !fail && next.attempts <= h_r.attempts);
  a_settle_before_acq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid2_r && next_state == ST_ACQ && state != ST_ACQ |-> state == ST_SETTLE);

  // Command spacing, rebuilt from the commands as they leave
  logic                add2_r;
  logic                out_add_r;
  logic [ICOUNT_W-1:0] out_icount_r;
  logic [  NUM_CH-1:0] shadow_sent;
  logic [ICOUNT_W-1:0] shadow_landing[NUM_CH];

  always_ff @(posedge i_clk) begin
    add2_r <= add_job;
    out_add_r <= add2_r;
    out_icount_r <= job2_r.icount;
  end

  always_ff @(posedge i_clk) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!i_rst_n) begin
        shadow_sent[ch] <= 1'b0;
      end else if (o_out_valid && o_out_ch == CH_W'(ch)) begin
        if (o_cmd_valid) begin
          shadow_sent[ch] <= 1'b1;
          shadow_landing[ch] <= o_cmd.count;
        end else if (out_add_r || out_icount_r == shadow_landing[ch]) begin
          shadow_sent[ch] <= 1'b0;
        end
      end
    end
  end

  a_command_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid |-> o_out_valid && (!shadow_sent[o_out_ch] || out_add_r
      || out_icount_r == shadow_landing[o_out_ch]));
  a_command_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid |-> o_cmd.count == out_icount_r + ICOUNT_W'(RESTART_LEAD));
`endif

endmodule
