// Lock and quality monitor unit of the symbol pipeline.
module sdm_monitor
  import sdm_pkg::*;
  import sdm_monitor_pkg::*;
#(
    parameter int CTRL_OFFSET  = CTRL_OFFSET_DEFAULT,
    parameter int A_OFFSET     = A_OFFSET_DEFAULT,
    parameter int PHASE_OFFSET = PHASE_OFFSET_DEFAULT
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
    logic [DWELL_W-1:0] dwell_less;  // max(DWELL, 1) - 1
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
    set_r.dwell_less <= cfg_r.dwell == '0 ? '0 : cfg_r.dwell - 1'b1;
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

  // ERROR POWER AND OUTER DECISION
  localparam logic [POWER_W-1:0] POWER_MAX = '1;
  logic signed [ERR_W-1:0] err_i_r;
  logic signed [ERR_W-1:0] err_q_r;
  logic outer_1_r;
  logic signed [DEC_W-1:0] outer_pos;
  logic signed [DEC_W-1:0] outer_neg;

  assign outer_pos = DEC_W'(outer_level(set_at[0].cfg.modulation));
  assign outer_neg = -outer_pos;

  always_ff @(posedge i_clk) begin
    err_i_r <= i_err_i;
    err_q_r <= i_err_q;
    outer_1_r <= i_dec_i == outer_pos || i_dec_i == outer_neg ||
        i_dec_q == outer_pos || i_dec_q == outer_neg;
  end

  logic [2*ERR_W-1:0] square_i_r;
  logic [2*ERR_W-1:0] square_q_r;
  logic outer_2_r;

  always_ff @(posedge i_clk) begin
    square_i_r <= $unsigned((2 * ERR_W)'(err_i_r) * (2 * ERR_W)'(err_i_r));
    square_q_r <= $unsigned((2 * ERR_W)'(err_q_r) * (2 * ERR_W)'(err_q_r));
    outer_2_r  <= outer_1_r;
  end

  logic [2*ERR_W:0] power_sum;
  logic [POWER_W-1:0] power_r;
  logic outer_3_r;

  assign power_sum = {1'b0, square_i_r} + {1'b0, square_q_r};

  always_ff @(posedge i_clk) begin
    power_r   <= power_sum > (2 * ERR_W + 1)'(POWER_MAX) ? POWER_MAX : POWER_W'(power_sum);
    outer_3_r <= outer_2_r;
  end

  // FOURTH POWER OF THE SYMBOL
  localparam logic signed [QUAD_W-1:0] QUAD_MAX = {1'b0, {(QUAD_W - 1) {1'b1}}};
  localparam logic signed [QUAD_W-1:0] QUAD_MIN = {1'b1, {(QUAD_W - 1) {1'b0}}};
  logic signed [  QUAD_W:0] symbol_i;
  logic signed [  QUAD_W:0] symbol_q;
  logic signed [QUAD_W-1:0] quad_x_r;
  logic signed [QUAD_W-1:0] quad_y_r;

  function automatic logic signed [QUAD_W-1:0] saturate(input logic signed [2*QUAD_W+1:0] value);
    if (value > (2 * QUAD_W + 2)'(QUAD_MAX)) return QUAD_MAX;
    if (value < (2 * QUAD_W + 2)'(QUAD_MIN)) return QUAD_MIN;
    return value[QUAD_W-1:0];
  endfunction

  assign symbol_i = (QUAD_W + 1)'(i_dec_i) * (QUAD_W + 1)'(2 ** LEVEL_SHIFT) + (QUAD_W + 1)'(i_err_i);
  assign symbol_q = (QUAD_W + 1)'(i_dec_q) * (QUAD_W + 1)'(2 ** LEVEL_SHIFT) + (QUAD_W + 1)'(i_err_q);

  always_ff @(posedge i_clk) begin
    quad_x_r <= saturate((2 * QUAD_W + 2)'(symbol_i));
    quad_y_r <= saturate((2 * QUAD_W + 2)'(symbol_q));
  end

  logic signed [2*QUAD_W-1:0] square_x_r;
  logic signed [2*QUAD_W-1:0] square_y_r;
  logic signed [2*QUAD_W-1:0] cross_r;

  always_ff @(posedge i_clk) begin
    square_x_r <= quad_x_r * quad_x_r;
    square_y_r <= quad_y_r * quad_y_r;
    cross_r <= quad_x_r * quad_y_r;
  end

  logic signed [2*QUAD_W-1:0] quad_u_r;
  logic signed [2*QUAD_W-1:0] quad_v_r;

  always_ff @(posedge i_clk) begin
    quad_u_r <= square_x_r - square_y_r;
    quad_v_r <= cross_r;
  end

  // The v shift is one less, which doubles x y
  logic [3:0] quad_k;
  logic signed [QUAD_W-1:0] quad_us_r;
  logic signed [QUAD_W-1:0] quad_vs_r;

  assign quad_k = quad_shift(set_at[3].cfg.modulation);

  always_ff @(posedge i_clk) begin
    quad_us_r <= saturate((2 * QUAD_W + 2)'(quad_u_r >>> quad_k));
    quad_vs_r <= saturate((2 * QUAD_W + 2)'(quad_v_r >>> (quad_k - 4'd1)));
  end

  logic signed [2*QUAD_W-1:0] quad_uu_r;
  logic signed [2*QUAD_W-1:0] quad_vv_r;

  always_ff @(posedge i_clk) begin
    quad_uu_r <= quad_us_r * quad_us_r;
    quad_vv_r <= quad_vs_r * quad_vs_r;
  end

  logic signed [2*QUAD_W-1:0] quad_z_r;

  always_ff @(posedge i_clk) begin
    quad_z_r <= quad_uu_r - quad_vv_r;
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

  // AVERAGES AND WINDOWS, FIRST STEP
  logic [ACC_W-1:0] mer_keep_r;
  logic [ACC_W-1:0] long_keep_r;
  logic [ACC_W-1:0] clip_r;
  logic [7:0] ratio_r;
  logic [ACC_W-1:0] long_factor_r;
  logic end_a_3_r;
  logic end_b_3_r;
  logic [JOB_COUNT_W-1:0] job_count_r;
  logic lock_end_3_r;
  level_ctx_t level_3_r;

  always_ff @(posedge i_clk) begin
    mer_keep_r <= level_ctx.mer_avg - (level_ctx.mer_avg >> MER_SHIFT);
    long_keep_r <= level_ctx.long_avg - (level_ctx.long_avg >> LONG_SHIFT);
    clip_r <= level_ctx.long_avg >> CLIP_SHIFT;
    ratio_r <= set_at[2].hit.ratio;
    long_factor_r <= level_ctx.long_avg;
    end_a_3_r <= level_ctx.job_count[HIT_PHASE_W-1:0] == HIT_PHASE_W'(HIT_WINDOW - 1);
    end_b_3_r <= level_ctx.job_count[HIT_PHASE_W-1:0] == HIT_PHASE_W'(HIT_WINDOW / 2 - 1);
    job_count_r <= level_ctx.job_count + 1'b1;
    lock_end_3_r <= cross_window(
        set_at[2].cfg.modulation
    ) ? &level_ctx.job_count[LOCK_LONG-1:0] : &level_ctx.job_count[LOCK_SHORT-1:0];
    level_3_r <= level_ctx;
  end

  // AVERAGES AND WINDOWS, ADD THE POWER
  logic [ACC_W-1:0] mer_new_r;
  logic [ACC_W-1:0] clipped_r;
  logic [HIT_PRODUCT_W-1:0] product_r;
  logic [HIT_SUM_W-1:0] sum_a_r;
  logic [HIT_SUM_W-1:0] sum_b_r;
  logic within_r;
  logic big_r;
  logic outer_4_r;
  logic [ACC_W-1:0] long_keep_4_r;
  logic end_a_4_r;
  logic end_b_4_r;
  logic [JOB_COUNT_W-1:0] job_count_4_r;
  logic lock_end_4_r;
  level_ctx_t level_4_r;

  always_ff @(posedge i_clk) begin
    mer_new_r <= mer_keep_r + ACC_W'(power_r);
    clipped_r <= ACC_W'(power_r) < clip_r ? ACC_W'(power_r) : clip_r;
    product_r <= HIT_PRODUCT_W'(ratio_r) * HIT_PRODUCT_W'(long_factor_r);
    sum_a_r <= level_3_r.sum_a + HIT_SUM_W'(power_r);
    sum_b_r <= level_3_r.sum_b + HIT_SUM_W'(power_r);
    within_r <= outer_3_r && power_r < set_at[3].occ_square;
    big_r <= outer_3_r && power_r > set_at[3].hit_square;
    outer_4_r <= outer_3_r;
    long_keep_4_r <= long_keep_r;
    end_a_4_r <= end_a_3_r;
    end_b_4_r <= end_b_3_r;
    job_count_4_r <= job_count_r;
    lock_end_4_r <= lock_end_3_r;
    level_4_r <= level_3_r;
  end

  // AVERAGES AND WINDOWS, COMPARE AND COUNT
  localparam logic [ACC_W-1:0] MER_BIAS = ACC_W'(2 ** (MER_SHIFT - 1));
  localparam logic [ACC_W-1:0] COPY_LIMIT = ACC_W'(2 ** (ACC_W - LONG_COPY_SHIFT));
  localparam logic [HIT_COUNT_W-1:0] BIG_MAX = '1;
  logic [ACC_W:0] long_sum;
  logic [HIT_SUM_W-1:0] threshold;
  logic [OCC_COUNT_W:0] occ_outer_sum;
  logic [OCC_COUNT_W:0] occ_within_sum;
  logic [ACC_W-1:0] power_avg_r;
  logic [ACC_W-1:0] long_track_r;
  logic [ACC_W-1:0] long_copy_r;
  logic power_a_r;
  logic power_b_r;
  logic [HIT_COUNT_W-1:0] big_a_r;
  logic [HIT_COUNT_W-1:0] big_b_r;
  logic occ_end_r;
  logic [OCC_COUNT_W:0] occ_within_r;
  level_ctx_t level_5_r;

  assign long_sum = {1'b0, long_keep_4_r} + {1'b0, clipped_r};
  assign occ_outer_sum = {1'b0, level_4_r.occ_outer} + (OCC_COUNT_W + 1)'(outer_4_r);
  assign occ_within_sum = {1'b0, level_4_r.occ_within} + (OCC_COUNT_W + 1)'(within_r);

  // The product stays below 2^40, so the threshold fits the width of a window sum.
  assign threshold = HIT_SUM_W'(product_r >> HIT_RATIO_SHIFT);

  always_ff @(posedge i_clk) begin
    power_avg_r <= mer_new_r > MER_BIAS ? mer_new_r - MER_BIAS : '0;
    long_track_r <= long_sum[ACC_W] ? '1 : long_sum[ACC_W-1:0];
    long_copy_r <= mer_new_r >= COPY_LIMIT ? '1 : mer_new_r << LONG_COPY_SHIFT;
    power_a_r <= set_at[4].hit.ratio != '0 && sum_a_r > threshold;
    power_b_r <= set_at[4].hit.ratio != '0 && sum_b_r > threshold;
    big_a_r <= level_4_r.big_a == BIG_MAX ? BIG_MAX : level_4_r.big_a + HIT_COUNT_W'(big_r);
    big_b_r <= level_4_r.big_b == BIG_MAX ? BIG_MAX : level_4_r.big_b + HIT_COUNT_W'(big_r);
    occ_end_r <= occ_outer_sum == (OCC_COUNT_W + 1)'(OCC_WINDOW);
    occ_within_r <= occ_within_sum;
    level_5_r <= level_4_r;
    level_5_r.mer_avg <= mer_new_r;
    level_5_r.job_count <= job_count_4_r;
    level_5_r.sum_a <= end_a_4_r ? '0 : sum_a_r;
    level_5_r.sum_b <= end_b_4_r ? '0 : sum_b_r;
    level_5_r.occ_outer <= OCC_COUNT_W'(occ_outer_sum);
  end

  logic end_a_5_r;
  logic end_b_5_r;
  logic lock_end_5_r;

  always_ff @(posedge i_clk) begin
    end_a_5_r <= end_a_4_r;
    end_b_5_r <= end_b_4_r;
    lock_end_5_r <= lock_end_4_r;
  end

  // EVENTS OF THE FAST DETECTORS AND THE RING
  logic track_5;
  logic count_a;
  logic count_b;
  logic [OCC_COUNT_W+OCC_SCALE_SHIFT:0] occ_scaled;
  logic [7:0] occupancy_new;
  logic hit_a_r;
  logic hit_b_r;
  logic false_lock_r;
  logic occ_update_r;
  logic lock_end_6_r;
  level_ctx_t level_6_r;

  assign track_5 = set_at[5].state == ST_TRACK;
  assign count_a = set_at[5].hit.outer_needed != '0 && big_a_r >= set_at[5].hit.outer_needed;
  assign count_b = set_at[5].hit.outer_needed != '0 && big_b_r >= set_at[5].hit.outer_needed;
  assign occ_scaled = {occ_within_r, OCC_SCALE_SHIFT'(0)};
  assign occupancy_new = occ_scaled > 'd255 ? 8'd255 : occ_scaled[7:0];

  always_ff @(posedge i_clk) begin
    hit_a_r <= track_5 && level_5_r.locked && end_a_5_r && (power_a_r || count_a);
    hit_b_r <= track_5 && level_5_r.locked && end_b_5_r && (power_b_r || count_b);
    false_lock_r <= occ_end_r && (track_5 || set_at[5].state == ST_NARROW) &&
        occupancy_new < set_at[5].cfg.occ_thresh;
    occ_update_r <= occ_end_r;
    lock_end_6_r <= lock_end_5_r;
    level_6_r <= level_5_r;
    level_6_r.long_avg <= track_5 ? long_track_r : long_copy_r;
    level_6_r.big_a <= end_a_5_r ? '0 : big_a_r;
    level_6_r.big_b <= end_b_5_r ? '0 : big_b_r;
    if (occ_end_r) begin
      level_6_r.occupancy  <= occupancy_new;
      level_6_r.occ_outer  <= '0;
      level_6_r.occ_within <= '0;
    end else begin
      level_6_r.occ_within <= OCC_COUNT_W'(occ_within_r);
    end
  end

  // MER
  logic [MER_W-1:0] mer;

  sdm_monitor_log u_log (
      .i_clk       (i_clk),
      .i_power     (power_avg_r),
      .i_modulation(set_at[5].cfg.modulation),
      .o_mer       (mer)
  );

  // LOCK WINDOW
  logic signed [QUAD_SUM_W-1:0] quad_term;
  logic quad_mixed;
  logic signed [QUAD_SUM_W-1:0] half_r;
  logic signed [QUAD_SUM_W-1:0] neg_half_r;
  logic signed [QUAD_SUM_W-1:0] neg_veto_r;
  logic signed [QUAD_SUM_W-1:0] hit_term;
  logic lock_end_7_r;
  logic end_a_6_r;
  logic end_b_6_r;
  logic end_a_7_r;
  logic end_b_7_r;
  logic hit_a_7_r;
  logic hit_b_7_r;
  level_ctx_t level_7_r;

  assign quad_term = cross_window(
      set_at[6].cfg.modulation
  ) ? quad_z_r >>> LOCK_LONG : quad_z_r >>> LOCK_SHORT;
  assign hit_term = quad_z_r >>> HIT_QUAD_SHIFT;
  assign quad_mixed = level_6_r.quad_mixed ||
      !(set_at[6].state == ST_NARROW || set_at[6].state == ST_TRACK);

  always_ff @(posedge i_clk) begin
    half_r <= $signed(quad_half(set_at[6].cfg.modulation));
    neg_half_r <= -$signed(quad_half(set_at[6].cfg.modulation));
    neg_veto_r <= -$signed(
        quad_half(set_at[6].cfg.modulation) + (quad_half(set_at[6].cfg.modulation) >> 1)
    );
    lock_end_7_r <= lock_end_6_r;
    end_a_6_r <= end_a_5_r;
    end_b_6_r <= end_b_5_r;
    end_a_7_r <= end_a_6_r;
    end_b_7_r <= end_b_6_r;
    hit_a_7_r <= hit_a_r;
    hit_b_7_r <= hit_b_r;
    level_7_r <= level_6_r;
    level_7_r.quad_sum <= level_6_r.quad_sum + quad_term;
    level_7_r.quad_a <= level_6_r.quad_a + hit_term;
    level_7_r.quad_b <= level_6_r.quad_b + hit_term;
    level_7_r.quad_mixed <= quad_mixed;
  end

  // LOCK VERDICT
  logic lock_clean;
  logic lock_below;
  logic lock_above;
  logic lock_pass_8_r;
  logic lock_fail_8_r;
  logic lock_false_8_r;
  logic phase_hit_8_r;
  level_ctx_t level_8_r;

  assign lock_clean = lock_end_7_r && !level_7_r.quad_mixed;
  assign lock_below = level_7_r.quad_sum <= neg_half_r;
  assign lock_above = level_7_r.quad_sum >= half_r;

  always_ff @(posedge i_clk) begin
    lock_pass_8_r <= lock_clean && lock_below;
    lock_fail_8_r <= lock_clean && !lock_below;
    lock_false_8_r <= lock_clean && lock_above;
    phase_hit_8_r <= (hit_a_7_r && level_7_r.quad_a > neg_veto_r) ||
        (hit_b_7_r && level_7_r.quad_b > neg_veto_r);
    level_8_r <= level_7_r;
    if (end_a_7_r) level_8_r.quad_a <= '0;
    if (end_b_7_r) level_8_r.quad_b <= '0;
    if (lock_end_7_r) begin
      level_8_r.quad_sum   <= '0;
      level_8_r.quad_mixed <= 1'b0;
    end
  end

  level_ctx_t level_10;
  logic lock_pass_11;
  logic lock_fail_11;
  logic lock_false_11;

  sdm_delay #(
      .WIDTH($bits(level_ctx_t)),
      .DEPTH(LOG_LATENCY - 3)
  ) u_level_log_delay (
      .i_clk (i_clk),
      .i_data(level_8_r),
      .o_data(level_10)
  );

  logic phase_hit_11;

  sdm_delay #(
      .WIDTH(4),
      .DEPTH(3)
  ) u_verdict_delay (
      .i_clk (i_clk),
      .i_data({lock_pass_8_r, lock_fail_8_r, lock_false_8_r, phase_hit_8_r}),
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
      level_11_r.dwell >= set_at[11].dwell_less;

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
