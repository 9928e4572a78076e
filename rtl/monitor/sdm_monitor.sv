// Lock and quality monitor unit of the symbol pipeline.
module sdm_monitor
  import sdm_pkg::*;
  import sdm_monitor_pkg::*;
#(
    parameter int CTRL_OFFSET   = CTRL_OFFSET_DEFAULT,
    parameter int A_OFFSET      = A_OFFSET_DEFAULT,
    parameter int PHASE_OFFSET  = PHASE_OFFSET_DEFAULT,
    parameter int QUALIFY_FLOOR = QUALIFY_FLOOR_DEFAULT
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // job, at issue
    input  logic                            i_job_valid,
    input  logic         [        CH_W-1:0] i_job_ch,
    input  logic                            i_job_reinit,
    input  logic                            i_runaway,
    // job state and configuration, at CTRL_OFFSET
    input  state_e                          i_state,
    input  monitor_cfg_t                    i_cfg,
    input  hit_detect_t                     i_hit_detect,
    // parity injection for RAM 8
    input  logic                            i_inject_arm,
    input  logic         [        CH_W-1:0] i_inject_ch,
    output logic                            o_inject_done,
    // slicer decision and error, at A_OFFSET
    input  logic signed  [       DEC_W-1:0] i_dec_i,
    input  logic signed  [       DEC_W-1:0] i_dec_q,
    input  logic signed  [       ERR_W-1:0] i_err_i,
    input  logic signed  [       ERR_W-1:0] i_err_q,
    // carrier phase and frequency, at PHASE_OFFSET
    input  logic         [     PHASE_W-1:0] i_phase,
    input  logic signed  [     PHASE_W-1:0] i_loop_freq,
    // results, at OUT_OFFSET
    output logic                            o_valid,
    output logic         [        CH_W-1:0] o_ch,
    output logic         [       MER_W-1:0] o_mer,
    output logic                            o_qualified,
    output logic                            o_lock_pass,
    output logic                            o_lock_fail,
    output logic                            o_mer_ok,
    output logic                            o_mer_low,
    output logic         [             7:0] o_occupancy,
    output logic                            o_occ_update,
    output logic         [     NUM_EVT-1:0] o_events,
    output logic         [SLIP_COUNT_W-1:0] o_slips,
    output logic         [SLIP_COUNT_W-1:0] o_quad_jumps
);

  // STAGE OFFSETS FROM ISSUE
  // Level work is counted from the slicer error at A_OFFSET, the slice arriving at A_OFFSET + 2.
  localparam int SLIP_LATENCY = 4;
  localparam int LOG_LATENCY = 5;
  localparam int OUT_OFFSET = A_OFFSET + OUT_LATENCY;
  localparam int RD_LEVEL = ((A_OFFSET - 1) / 2) * 2;
  localparam int LEVEL_AT = A_OFFSET + 2;
  localparam int WR_LEVEL = A_OFFSET + 13 + (A_OFFSET + 13 + 1) % 2;
  localparam int RD_SLIP = ((OUT_OFFSET - 1 - SLIP_LATENCY - 3) / 2) * 2;
  localparam int SLIP_AT = RD_SLIP + 3;
  localparam int SLIP_DONE = SLIP_AT + SLIP_LATENCY;
  localparam int PHASE_AT = PHASE_OFFSET + 1;
  localparam int WR_SLIP_MIN = PHASE_AT > SLIP_DONE ? PHASE_AT : SLIP_DONE;
  localparam int WR_SLIP = WR_SLIP_MIN + (WR_SLIP_MIN + 1) % 2;
  localparam int SET_AT = CTRL_OFFSET + 2;
  localparam int PIPE_DEPTH = (WR_SLIP > OUT_OFFSET ? WR_SLIP : OUT_OFFSET) + 1;

  if (SET_AT > A_OFFSET) begin : g_ctrl_check
    $error("sdm_monitor: job control arrives after the slicer error");
  end
  if (WR_LEVEL - RD_LEVEL >= SYMBOL_SPACING || WR_SLIP - RD_SLIP >= SYMBOL_SPACING) begin : g_window_check
    $error("sdm_monitor: context window reaches the symbol spacing");
  end
  if (RD_LEVEL < 0 || A_OFFSET < 3) begin : g_offset_check
    $error("sdm_monitor: slicer offset too small");
  end
  if (QUALIFY_FLOOR < 1 || QUALIFY_FLOOR >= 2 ** DWELL_W) begin : g_floor_check
    $error("sdm_monitor: QUALIFY_FLOOR outside the dwell count");
  end

  // JOB PIPELINE
  // Stage k holds the job issued k cycles ago.
  logic [CH_W-1:0] ch_r[1:PIPE_DEPTH-1];
  logic reinit_r[1:PIPE_DEPTH-1];
  logic inject_r[1:PIPE_DEPTH-1];
  logic [PIPE_DEPTH-1:0] valid_at;
  logic inject_take;

  sdm_job_pipe #(
      .DEPTH    (PIPE_DEPTH),
      .INJECT_AT(WR_LEVEL)
  ) u_job_pipe (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job_valid  (i_job_valid),
      .i_job_ch     (i_job_ch),
      .i_job_reinit (i_job_reinit),
      .i_inject_arm (i_inject_arm),
      .i_inject_ch  (i_inject_ch),
      .o_valid_at   (valid_at),
      .o_ch         (ch_r),
      .o_reinit     (reinit_r),
      .o_inject     (inject_r),
      .o_inject_take(inject_take)
  );

  assign o_inject_done = inject_take;

  // JOB SETTINGS
  typedef struct packed {
    logic [RADIUS_SQ_W-1:0] occ_square;
    logic [RADIUS_SQ_W-1:0] hit_square;
    logic [DWELL_W-1:0] qualify_less;  // max(DWELL, QUALIFY_FLOOR) - 1
    hit_detect_t hit;
    monitor_cfg_t cfg;
    state_e state;
  } job_set_t;

  state_e state_r;
  monitor_cfg_t cfg_r;
  hit_detect_t hit_r;
  job_set_t set_r;
  logic [RADIUS_W+4:0] occ_radius_lsb;
  logic [RADIUS_W+4:0] hit_radius_lsb;

  // A radius of r spacings in UQ3.5 is r x 32 LSB.
  assign occ_radius_lsb = {cfg_r.occ_radius, 5'd0};
  assign hit_radius_lsb = {hit_r.outer_thresh, 5'd0};

  always_ff @(posedge i_clk) begin
    state_r <= i_state;
    cfg_r <= i_cfg;
    hit_r <= i_hit_detect;
    set_r.occ_square <= RADIUS_SQ_W'(occ_radius_lsb * occ_radius_lsb);
    set_r.hit_square <= RADIUS_SQ_W'(hit_radius_lsb * hit_radius_lsb);
    set_r.qualify_less <= cfg_r.dwell < DWELL_W'(QUALIFY_FLOOR) ? DWELL_W'(QUALIFY_FLOOR - 1) :
        cfg_r.dwell - 1'b1;
    set_r.hit <= hit_r;
    set_r.cfg <= cfg_r;
    set_r.state <= state_r;
  end

  // Stage k of the set array holds the settings of the job at A_OFFSET + k.
  localparam int SET_STAGES = 13;
  job_set_t set_at[SET_STAGES];

  sdm_delay #(
      .WIDTH($bits(job_set_t)),
      .DEPTH(A_OFFSET - SET_AT)
  ) u_set_delay (
      .i_clk (i_clk),
      .i_data(set_r),
      .o_data(set_at[0])
  );

  always_ff @(posedge i_clk) begin
    for (int stage = 1; stage < SET_STAGES; stage++) begin
      set_at[stage] <= set_at[stage-1];
    end
  end

  // LEVEL SLICE
  level_ctx_t level_rdata;
  logic level_par_err;
  logic level_par_bad;
  level_ctx_t level_read_r;
  level_ctx_t level_ctx;
  level_ctx_t level_wr;

  sdm_ram_1p #(
      .DEPTH(NUM_CH),
      .WIDTH($bits(level_ctx_t))
  ) u_level_ram (
      .i_clk      (i_clk),
      .i_en       (valid_at[RD_LEVEL] || valid_at[WR_LEVEL]),
      .i_we       (valid_at[WR_LEVEL]),
      .i_addr     (valid_at[WR_LEVEL] ? ch_r[WR_LEVEL] : ch_r[RD_LEVEL]),
      .i_wdata    (level_wr),
      .i_wpar_flip(inject_take),
      .o_rdata    (level_rdata),
      .o_rpar_err (level_par_err)
  );

  assign level_par_bad = valid_at[RD_LEVEL+2] && !reinit_r[RD_LEVEL+2] && level_par_err;

  always_ff @(posedge i_clk) begin
    level_read_r <= (reinit_r[RD_LEVEL+2] || level_par_err) ? '0 : level_rdata;
  end

  sdm_delay #(
      .WIDTH($bits(level_ctx_t)),
      .DEPTH(LEVEL_AT - RD_LEVEL - 3)
  ) u_level_align (
      .i_clk (i_clk),
      .i_data(level_read_r),
      .o_data(level_ctx)
  );

  // JOB COUNT, LOCK BIT, DWELL AND GEAR
  // The gear steps up on the last job of a span of 2^(6 + g) jobs of the count.
  function automatic logic gear_step(logic [JOB_COUNT_W-1:0] count, logic [GEAR_W-1:0] gear);
    logic [JOB_COUNT_W-1:0] span;
    span = ~({JOB_COUNT_W{1'b1}} << (GEAR_BASE_SHIFT + 1 + int'(gear)));
    return gear != GEAR_W'(GEAR_TOP) && (count & span) == span;
  endfunction

  logic track_locked_2;
  logic [JOB_COUNT_W-1:0] job_count_r;
  logic locked_3_r;
  logic [DWELL_W-1:0] dwell_3_r;
  logic [GEAR_W-1:0] gear_r;
  logic [JOB_COUNT_W-1:0] job_count_8;
  logic locked_8;
  logic [DWELL_W-1:0] dwell_8;
  logic [GEAR_W-1:0] gear_8;

  assign track_locked_2 = set_at[2].state == ST_TRACK && level_ctx.locked;

  always_ff @(posedge i_clk) begin
    job_count_r <= level_ctx.job_count + 1'b1;
    locked_3_r  <= level_ctx.locked;
    dwell_3_r   <= level_ctx.dwell;
    if (!track_locked_2) begin
      gear_r <= '0;
    end else begin
      gear_r <= level_ctx.gear + GEAR_W'(gear_step(level_ctx.job_count, level_ctx.gear));
    end
  end

  sdm_delay #(
      .WIDTH(JOB_COUNT_W + 1 + DWELL_W + GEAR_W),
      .DEPTH(5)
  ) u_count_delay (
      .i_clk (i_clk),
      .i_data({job_count_r, locked_3_r, dwell_3_r, gear_r}),
      .o_data({job_count_8, locked_8, dwell_8, gear_8})
  );

  // ERROR POWER, AVERAGES AND MER
  logic [POWER_W-1:0] power_r;
  logic outer_3_r;
  logic [ACC_W-1:0] mer_avg_6;
  logic [ACC_W-1:0] long_avg_6;
  logic [MER_W-1:0] mer;

  sdm_monitor_average u_average (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dec_i     (i_dec_i),
      .i_dec_q     (i_dec_q),
      .i_err_i     (i_err_i),
      .i_err_q     (i_err_q),
      .i_modulation(set_at[0].cfg.modulation),
      .i_mer_avg   (level_ctx.mer_avg),
      .i_long_avg  (level_ctx.long_avg),
      .i_locked    (level_ctx.locked),
      .i_state     (set_at[5].state),
      .o_power     (power_r),
      .o_outer     (outer_3_r),
      .o_mer_avg   (mer_avg_6),
      .o_long_avg  (long_avg_6),
      .o_mer       (mer)
  );

  // RING OCCUPANCY
  logic [7:0] occupancy_6;
  logic [OCC_COUNT_W-1:0] occ_outer_6;
  logic [OCC_COUNT_W-1:0] occ_within_6;
  logic false_lock_r;
  logic occ_update_r;

  sdm_monitor_occupancy u_occupancy (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_occupancy (level_ctx.occupancy),
      .i_occ_outer (level_ctx.occ_outer),
      .i_occ_within(level_ctx.occ_within),
      .i_power     (power_r),
      .i_outer     (outer_3_r),
      .i_square    (set_at[3].occ_square),
      .i_state     (set_at[5].state),
      .i_thresh    (set_at[5].cfg.occ_thresh),
      .o_occupancy (occupancy_6),
      .o_occ_outer (occ_outer_6),
      .o_occ_within(occ_within_6),
      .o_false_lock(false_lock_r),
      .o_update    (occ_update_r)
  );

  logic [ACC_W-1:0] mer_avg_8;
  logic [ACC_W-1:0] long_avg_8;
  logic [7:0] occupancy_8;
  logic [OCC_COUNT_W-1:0] occ_outer_8;
  logic [OCC_COUNT_W-1:0] occ_within_8;

  sdm_delay #(
      .WIDTH(2 * ACC_W + 8 + 2 * OCC_COUNT_W),
      .DEPTH(2)
  ) u_window_delay (
      .i_clk (i_clk),
      .i_data({mer_avg_6, long_avg_6, occupancy_6, occ_outer_6, occ_within_6}),
      .o_data({mer_avg_8, long_avg_8, occupancy_8, occ_outer_8, occ_within_8})
  );

  // FOURTH-POWER LOCK DETECTOR
  logic signed [2*QUAD_W-1:0] quad_6;
  logic signed [QUAD_SUM_W-1:0] quad_sum_8;
  logic [LOCK_COUNT_W-1:0] lock_jobs_8;
  logic lock_pass_8;
  logic lock_fail_8;
  logic lock_false_8;

  sdm_monitor_lock u_lock (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dec_i     (i_dec_i),
      .i_dec_q     (i_dec_q),
      .i_err_i     (i_err_i),
      .i_err_q     (i_err_q),
      .i_lock_jobs (level_ctx.lock_jobs),
      .i_quad_sum  (level_ctx.quad_sum),
      .i_modulation(set_at[2].cfg.modulation),
      .i_state     (set_at[6].state),
      .o_quad      (quad_6),
      .o_quad_sum  (quad_sum_8),
      .o_lock_jobs (lock_jobs_8),
      .o_pass      (lock_pass_8),
      .o_fail      (lock_fail_8),
      .o_false     (lock_false_8)
  );

  // FAST PHASE-HIT DETECTORS
  logic [HIT_SUM_W-1:0] sum_a_8;
  logic [HIT_SUM_W-1:0] sum_b_8;
  logic [HIT_COUNT_W-1:0] big_a_8;
  logic [HIT_COUNT_W-1:0] big_b_8;
  logic signed [QUAD_SUM_W-1:0] quad_a_8;
  logic signed [QUAD_SUM_W-1:0] quad_b_8;
  logic [ACC_W-1:0] burst_ref_8;
  logic [POWER_W-1:0] previous_power_8;
  logic [POWER_W-1:0] earlier_power_8;
  logic loud_last_8;
  logic phase_hit_8;
  logic burst_8;
  logic single_8;

  sdm_monitor_hit u_hit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_job_phase     (level_ctx.job_count[HIT_PHASE_W-1:0]),
      .i_locked        (level_ctx.locked),
      .i_long_avg      (level_ctx.long_avg),
      .i_sum_a         (level_ctx.sum_a),
      .i_sum_b         (level_ctx.sum_b),
      .i_big_a         (level_ctx.big_a),
      .i_big_b         (level_ctx.big_b),
      .i_quad_a        (level_ctx.quad_a),
      .i_quad_b        (level_ctx.quad_b),
      .i_mer_avg       (level_ctx.mer_avg),
      .i_burst_ref     (level_ctx.burst_ref),
      .i_gear          (level_ctx.gear),
      .i_previous_power(level_ctx.previous_power),
      .i_earlier_power (level_ctx.earlier_power),
      .i_loud_last     (level_ctx.loud_last),
      .i_ratio         (set_at[2].hit.ratio),
      .i_power         (power_r),
      .i_outer         (outer_3_r),
      .i_square        (set_at[3].hit_square),
      .i_state         (set_at[5].state),
      .i_outer_needed  (set_at[5].hit.outer_needed),
      .i_quad          (quad_6),
      .i_modulation    (set_at[6].cfg.modulation),
      .o_sum_a         (sum_a_8),
      .o_sum_b         (sum_b_8),
      .o_big_a         (big_a_8),
      .o_big_b         (big_b_8),
      .o_quad_a        (quad_a_8),
      .o_quad_b        (quad_b_8),
      .o_burst_ref     (burst_ref_8),
      .o_previous_power(previous_power_8),
      .o_earlier_power (earlier_power_8),
      .o_loud_last     (loud_last_8),
      .o_phase_hit     (phase_hit_8),
      .o_burst         (burst_8),
      .o_single        (single_8)
  );

  // DRIFT DETECTOR
  logic signed [BIAS_SUM_W-1:0] bias_a_8;
  logic signed [BIAS_SUM_W-1:0] bias_b_8;
  logic [ENERGY_W-1:0] energy_a_8;
  logic [ENERGY_W-1:0] energy_b_8;
  logic outer_a_8;
  logic outer_b_8;
  logic signed [LAG_SUM_W-1:0] lag_bias_8;
  logic [LAG_ENERGY_W-1:0] lag_energy_8;
  logic drift_8;

  sdm_monitor_drift u_drift (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_dec_i      (i_dec_i),
      .i_dec_q      (i_dec_q),
      .i_err_i      (i_err_i),
      .i_err_q      (i_err_q),
      .i_job_phase  (level_ctx.job_count[HIT_PHASE_W-1:0]),
      .i_locked     (level_ctx.locked),
      .i_long_avg   (level_ctx.long_avg),
      .i_mer_avg    (level_ctx.mer_avg),
      .i_sum_a      (level_ctx.sum_a),
      .i_sum_b      (level_ctx.sum_b),
      .i_lag_bias   (level_ctx.lag_bias),
      .i_lag_energy (level_ctx.lag_energy),
      .i_early_state(set_at[2].state),
      .i_outer_a    (level_ctx.outer_a),
      .i_outer_b    (level_ctx.outer_b),
      .i_bias_a     (level_ctx.bias_a),
      .i_bias_b     (level_ctx.bias_b),
      .i_energy_a   (level_ctx.energy_a),
      .i_energy_b   (level_ctx.energy_b),
      .i_modulation (set_at[2].cfg.modulation),
      .i_power      (power_r),
      .i_outer      (outer_3_r),
      .i_state      (set_at[5].state),
      .o_lag_bias   (lag_bias_8),
      .o_lag_energy (lag_energy_8),
      .o_outer_a    (outer_a_8),
      .o_outer_b    (outer_b_8),
      .o_bias_a     (bias_a_8),
      .o_bias_b     (bias_b_8),
      .o_energy_a   (energy_a_8),
      .o_energy_b   (energy_b_8),
      .o_drift      (drift_8)
  );

  // LEVEL WORD AT A + 8
  level_ctx_t level_8;
  level_ctx_t level_10;
  logic lock_pass_11;
  logic lock_fail_11;
  logic lock_false_11;
  logic phase_hit_11;

  assign level_8 = '{
          burst_ref: burst_ref_8,
          previous_power: previous_power_8,
          earlier_power: earlier_power_8,
          loud_last: loud_last_8,
          lag_energy: lag_energy_8,
          lag_bias: lag_bias_8,
          outer_b: outer_b_8,
          outer_a: outer_a_8,
          energy_b: energy_b_8,
          energy_a: energy_a_8,
          bias_b: bias_b_8,
          bias_a: bias_a_8,
          occupancy: occupancy_8,
          occ_within: occ_within_8,
          occ_outer: occ_outer_8,
          big_b: big_b_8,
          big_a: big_a_8,
          sum_b: sum_b_8,
          sum_a: sum_a_8,
          quad_b: quad_b_8,
          quad_a: quad_a_8,
          quad_sum: quad_sum_8,
          lock_jobs: lock_jobs_8,
          job_count: job_count_8,
          locked: locked_8,
          dwell: dwell_8,
          gear: gear_8,
          long_avg: long_avg_8,
          mer_avg: mer_avg_8
      };

  sdm_delay #(
      .WIDTH($bits(level_ctx_t)),
      .DEPTH(LOG_LATENCY - 3)
  ) u_level_log_delay (
      .i_clk (i_clk),
      .i_data(level_8),
      .o_data(level_10)
  );

  sdm_delay #(
      .WIDTH(4),
      .DEPTH(3)
  ) u_verdict_delay (
      .i_clk (i_clk),
      .i_data({lock_pass_8, lock_fail_8, lock_false_8, phase_hit_8 || burst_8 || single_8 || drift_8}),
      .o_data({lock_pass_11, lock_fail_11, lock_false_11, phase_hit_11})
  );

  // QUALIFICATION
  logic above_r;
  logic below_r;
  logic [MER_W-1:0] mer_11_r;
  level_ctx_t level_11_r;

  always_ff @(posedge i_clk) begin
    above_r <= mer >= set_at[10].cfg.mer_lock;
    below_r <= mer < set_at[10].cfg.mer_loss;
    mer_11_r <= mer;
    level_11_r <= level_10;
  end

  logic track_11;
  logic qualify;
  logic loss_r;
  logic above_12_r;
  logic below_12_r;
  logic [MER_W-1:0] mer_12_r;
  level_ctx_t level_12_r;

  assign track_11 = set_at[11].state == ST_TRACK;
  assign qualify = track_11 && above_r && !lock_fail_11 &&
      level_11_r.dwell >= set_at[11].qualify_less;

  logic lock_pass_12_r;
  logic lock_fail_12_r;
  logic lock_false_12_r;
  logic phase_hit_12_r;

  always_ff @(posedge i_clk) begin
    phase_hit_12_r <= phase_hit_11;
    lock_pass_12_r <= lock_pass_11;
    lock_fail_12_r <= lock_fail_11;
    lock_false_12_r <= lock_false_11;
    loss_r <= track_11 && level_11_r.locked && (below_r || lock_fail_11);
    mer_12_r <= mer_11_r;
    above_12_r <= above_r;
    below_12_r <= below_r;
    level_12_r <= level_11_r;
    if (!track_11 || !above_r || lock_fail_11) begin
      level_12_r.dwell <= '0;
    end else if (level_11_r.dwell != '1) begin
      level_12_r.dwell <= level_11_r.dwell + 1'b1;
    end
    level_12_r.locked <= track_11 && ((level_11_r.locked && !below_r && !lock_fail_11) || qualify);
  end

  sdm_delay #(
      .WIDTH($bits(level_ctx_t)),
      .DEPTH(WR_LEVEL - A_OFFSET - 12)
  ) u_level_wr_delay (
      .i_clk (i_clk),
      .i_data(level_12_r),
      .o_data(level_wr)
  );

  // SLIP SLICE AND TRACKER
  slip_ctx_t slip_rdata;
  logic slip_par_err;
  logic slip_par_bad;
  slip_ctx_t slip_read_r;
  slip_ctx_t slip_new;
  slip_ctx_t slip_new_d;
  slip_ctx_t slip_wr;
  logic slip_event;
  logic jump_event;
  logic [PHASE_W-1:0] phase_r;
  logic signed [PHASE_W-1:0] loop_freq_r;
  logic [$bits(state_e)-1:0] state_wr;

  sdm_ram_1p #(
      .DEPTH(NUM_CH),
      .WIDTH($bits(slip_ctx_t))
  ) u_slip_ram (
      .i_clk      (i_clk),
      .i_en       (valid_at[RD_SLIP] || valid_at[WR_SLIP]),
      .i_we       (valid_at[WR_SLIP]),
      .i_addr     (valid_at[WR_SLIP] ? ch_r[WR_SLIP] : ch_r[RD_SLIP]),
      .i_wdata    (slip_wr),
      .i_wpar_flip(inject_r[WR_SLIP]),
      .o_rdata    (slip_rdata),
      .o_rpar_err (slip_par_err)
  );

  assign slip_par_bad = valid_at[RD_SLIP+2] && !reinit_r[RD_SLIP+2] && slip_par_err;

  always_ff @(posedge i_clk) begin
    slip_read_r <= (reinit_r[RD_SLIP+2] || slip_par_err) ? '0 : slip_rdata;
  end

  sdm_monitor_slip u_slip (
      .i_clk (i_clk),
      .i_ctx (slip_read_r),
      .o_ctx (slip_new),
      .o_slip(slip_event),
      .o_jump(jump_event)
  );

  sdm_delay #(
      .WIDTH($bits(slip_ctx_t)),
      .DEPTH(WR_SLIP - SLIP_DONE)
  ) u_slip_wr_delay (
      .i_clk (i_clk),
      .i_data(slip_new),
      .o_data(slip_new_d)
  );

  logic [2*PHASE_W-1:0] phase_delay_data;

  always_ff @(posedge i_clk) begin
    phase_r <= i_phase;
    loop_freq_r <= i_loop_freq;
  end

  sdm_delay #(
      .WIDTH(2 * PHASE_W),
      .DEPTH(WR_SLIP - PHASE_AT)
  ) u_phase_delay (
      .i_clk (i_clk),
      .i_data({phase_r, loop_freq_r}),
      .o_data(phase_delay_data)
  );

  sdm_delay #(
      .WIDTH($bits(state_e)),
      .DEPTH(WR_SLIP - A_OFFSET - SET_STAGES + 1)
  ) u_state_wr_delay (
      .i_clk (i_clk),
      .i_data(set_at[SET_STAGES-1].state),
      .o_data(state_wr)
  );

  always_comb begin
    slip_wr = slip_new_d;
    {slip_wr.last_phase, slip_wr.last_freq} = phase_delay_data;
    slip_wr.last_track = state_e'(state_wr) == ST_TRACK;
  end

  // OUTPUTS
  logic [2*SLIP_COUNT_W+1:0] slip_out_data;
  logic [1:0] parity_out_data;
  logic runaway_out;
  logic [MER_W+2+8+1+2+2+2-1:0] level_out_data;
  logic [MER_W-1:0] mer_out;
  logic qualified_out;
  logic mer_ok_out;
  logic mer_low_out;
  logic loss_out;
  logic [7:0] occupancy_out;
  logic occ_update_out;
  logic phase_hit_out;
  logic false_lock_out;
  logic lock_pass_out;
  logic lock_fail_out;
  logic false_lock_12;
  logic occ_update_12;

  sdm_delay #(
      .WIDTH(2),
      .DEPTH(6)
  ) u_event_delay (
      .i_clk (i_clk),
      .i_data({false_lock_r, occ_update_r}),
      .o_data({false_lock_12, occ_update_12})
  );

  sdm_delay #(
      .WIDTH(MER_W + 2 + 8 + 1 + 2 + 2 + 2),
      .DEPTH(OUT_LATENCY - 12)
  ) u_level_out_delay (
      .i_clk(i_clk),
      .i_data({
        mer_12_r,
        above_12_r,
        below_12_r,
        level_12_r.locked,
        loss_r,
        level_12_r.occupancy,
        occ_update_12,
        phase_hit_12_r,
        false_lock_12 || lock_false_12_r,
        lock_pass_12_r,
        lock_fail_12_r
      }),
      .o_data(level_out_data)
  );

  assign {mer_out, mer_ok_out, mer_low_out, qualified_out, loss_out, occupancy_out, occ_update_out, phase_hit_out,
          false_lock_out, lock_pass_out, lock_fail_out} = level_out_data;

  sdm_delay #(
      .WIDTH(2 * SLIP_COUNT_W + 2),
      .DEPTH(OUT_OFFSET - SLIP_DONE)
  ) u_slip_out_delay (
      .i_clk (i_clk),
      .i_data({slip_new.slips, slip_new.jumps, slip_event, jump_event}),
      .o_data(slip_out_data)
  );

  sdm_delay #(
      .WIDTH(1),
      .DEPTH(OUT_OFFSET)
  ) u_runaway_delay (
      .i_clk (i_clk),
      .i_data(i_runaway),
      .o_data(runaway_out)
  );

  sdm_delay #(
      .WIDTH(1),
      .DEPTH(OUT_OFFSET - RD_LEVEL - 2)
  ) u_level_par_delay (
      .i_clk (i_clk),
      .i_data(level_par_bad),
      .o_data(parity_out_data[0])
  );

  sdm_delay #(
      .WIDTH(1),
      .DEPTH(OUT_OFFSET - RD_SLIP - 2)
  ) u_slip_par_delay (
      .i_clk (i_clk),
      .i_data(slip_par_bad),
      .o_data(parity_out_data[1])
  );

  always_comb begin
    o_events = '0;
    o_events[EVT_LOSS_OF_LOCK] = loss_out;
    o_events[EVT_FALSE_LOCK] = false_lock_out;
    o_events[EVT_PHASE_HIT] = phase_hit_out;
    o_events[EVT_RUNAWAY] = runaway_out;
    o_events[EVT_SYMBOL_PARITY] = parity_out_data != '0;
    o_events[EVT_CYCLE_SLIP] = slip_out_data[1];
    o_events[EVT_QUAD_JUMP] = slip_out_data[0];
    o_events = valid_at[OUT_OFFSET] ? o_events : '0;
  end

  assign o_valid = valid_at[OUT_OFFSET];
  assign o_ch = ch_r[OUT_OFFSET];
  assign o_mer = mer_out;
  assign o_qualified = qualified_out;
  assign o_lock_pass = valid_at[OUT_OFFSET] && lock_pass_out;
  assign o_lock_fail = valid_at[OUT_OFFSET] && lock_fail_out;
  assign o_mer_ok = mer_ok_out;
  assign o_mer_low = mer_low_out;
  assign o_occupancy = occupancy_out;
  assign o_occ_update = valid_at[OUT_OFFSET] && occ_update_out;
  assign {o_slips, o_quad_jumps} = slip_out_data[2*SLIP_COUNT_W+1:2];

  // ASSERTIONS
`ifndef SYNTHESIS
  slot_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |=> !i_job_valid);
  level_ram_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(valid_at[RD_LEVEL] && valid_at[WR_LEVEL]));
  slip_ram_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(valid_at[RD_SLIP] && valid_at[WR_SLIP]));
  events_with_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid |-> o_events == '0);
  verdict_one_of :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_lock_pass && o_lock_fail));
  occupancy_with_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_occ_update |-> o_valid);

  // Gear against the word read
  logic track_locked_3_r;
  logic [GEAR_W-1:0] gear_read_3_r;

  always_ff @(posedge i_clk) begin
    track_locked_3_r <= track_locked_2;
    gear_read_3_r <= level_ctx.gear;
  end

  gear_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !track_locked_3_r |-> gear_r == '0);
  gear_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_locked_3_r |->
      gear_r == gear_read_3_r || {1'b0, gear_r} == {1'b0, gear_read_3_r} + 1'b1);
  gear_holds_top :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_locked_3_r && gear_read_3_r == GEAR_W'(GEAR_TOP) |-> gear_r == GEAR_W'(GEAR_TOP));

  outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_mer, o_qualified, o_occupancy, o_events, o_slips, o_quad_jumps}
  ));

  // Spacing of the channel's jobs
  sdm_spacing_check #(
      .SPACING(SYMBOL_SPACING),
      .UNIT   ("sdm_monitor")
  ) u_spacing (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_job_valid),
      .i_ch   (i_job_ch)
  );
`endif

endmodule
