// Gardner detector, PI loop filter with runaway limit, timing lock and the T/2 flags.
module sdm_timing_loop
  import sdm_pkg::*;
  import sdm_timing_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  job_t                    i_job,
    input  iq_t                     i_t2,          // two cycles after i_valid
    input  logic         [     7:0] i_loop_kp,     // KP and KP_TRACK
    input  logic         [     7:0] i_loop_ki,     // KI and KI_TRACK
    input  logic         [    15:0] i_runaway,
    output logic                    o_t2_valid,
    output logic         [CH_W-1:0] o_t2_ch,
    output t2_sample_t              o_t2,
    output logic                    o_loop_valid,
    output timing_loop_t            o_loop
);

  localparam int WORD_BITS = $bits(loop_word_t);
  localparam int DATA = 2;  // read data and T/2 sample arrive
  localparam int LOOP_OUT = LAT_LOOP - INTERP_JOB_LAT;
  localparam int WRITE = LOOP_OUT + 2;  // the lock count settles two cycles after the output
  localparam int LAST = WRITE;
  localparam int CUT_W = 8;  // low half of the mid sample in the detector product

  typedef logic signed [GARDNER_W-1:0] gardner_t;
  typedef logic signed [GARDNER_W:0] wide_t;
  typedef logic signed [LOCK_W:0] lock_sum_t;
  typedef logic signed [2*DATA_W+1:0] product_t;
  typedef logic signed [DATA_W+CUT_W+1:0] half_t;

  logic valid_r[1:LAST];
  job_t job_r[1:LAST];
  logic t2_r[1:LAST];  // the job completes a T/2 sample
  logic update_r[1:LAST];  // and it is on-time
  loop_word_t word_r[3:LAST];

  logic [WORD_BITS-1:0] rdata;
  logic perr;
  loop_word_t word_old;
  iq_t sample_r;
  flags_t job_flags;
  logic has_t2;

  logic signed [DATA_W:0] diff_i_r;
  logic signed [DATA_W:0] diff_q_r;
  iq_t mid_r;
  half_t product_high_i_r;
  half_t product_high_q_r;
  half_t product_low_i_r;
  half_t product_low_q_r;
  product_t product_i_r;
  product_t product_q_r;
  gardner_t gardner_r;
  gardner_t norm_r;
  gardner_t prop_r[9:10];
  gardner_t integ_step_r;
  lock_sum_t mean_step_r;
  logic signed [LOCK_W-1:0] input_abs_r;
  wide_t integ_sum_r[10:11];
  wide_t out_sum_r;
  wide_t out_high_r;
  wide_t out_low_r;
  logic above_r;
  logic below_r;
  logic signed [LOCK_W-1:0] mean_r[10:12];
  lock_sum_t magnitude_step_r;
  logic signed [LOCK_W-1:0] magnitude_r[11:12];
  logic signed [LOCK_W-1:0] mean_abs_r;
  logic good_r;
  logic signed [INTEG_W-1:0] integ_r;
  logic runaway_r;
  logic [LOCK_COUNT_W-1:0] count_r;
  logic signed [TLOOP_W-1:0] loop_value_r;
  logic [4:0] kp_shift_r;
  logic [4:0] ki_shift_r;
  logic near_above_r;
  logic near_below_r;
  wide_t limit;
  wide_t limit_neg_r;  // negated once, off the compare path
  wide_t near_limit_r;  // 7/8 of the limit
  wide_t near_limit_neg_r;
  t2_sample_t t2_out_r;
  logic t2_valid_r;
  logic loop_valid_r;
  logic [SEQ_W-1:0] loop_seq_r;
  logic [CH_W-1:0] loop_ch_r;
  logic [CH_W-1:0] t2_ch_r;

  assign limit = wide_t'({i_runaway, LIMIT_SHIFT'(0)});

  always_ff @(posedge i_clk) begin
    limit_neg_r <= -limit;
    near_limit_r <= limit - (limit >>> 3);
    near_limit_neg_r <= (limit >>> 3) - limit;
  end

  // JOB PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 1; n <= LAST; n++) valid_r[n] <= 1'b0;
    end else begin
      valid_r[1] <= i_valid;
      for (int n = 2; n <= LAST; n++) valid_r[n] <= valid_r[n-1];
    end
  end

  assign has_t2 = (i_job.nco.owed == 2'd2) || (i_job.nco.owed == 2'd1 && i_job.nco.t4_phase);

  always_ff @(posedge i_clk) begin
    job_r[1] <= i_job;
    t2_r[1] <= has_t2;
    update_r[1] <= has_t2 && i_job.first_ontime;
    for (int n = 2; n <= LAST; n++) begin
      job_r[n] <= job_r[n-1];
      t2_r[n] <= t2_r[n-1];
      update_r[n] <= update_r[n-1];
    end

    // A parity error joins the job where it is found
    job_r[3].flags.sparity <= job_r[DATA].flags.sparity | (perr & ~job_r[DATA].reinit);
  end

  // LOOP WORD
  sdm_ram_1r1w #(
      .DEPTH(NUM_CH),
      .WIDTH(WORD_BITS)
  ) u_loop_ram (
      .i_clk      (i_clk),
      .i_we       (valid_r[WRITE]),
      .i_waddr    (job_r[WRITE].ch),
      .i_wdata    (word_r[WRITE]),
      .i_wpar_flip(job_r[WRITE].flip.loop),
      .i_re       (i_valid),
      .i_raddr    (i_job.ch),
      .o_rdata    (rdata),
      .o_rpar_err (perr)
  );

  assign word_old = (job_r[DATA].reinit || perr) ? '0 : loop_word_t'(rdata);

  always_ff @(posedge i_clk) begin
    word_r[3] <= word_old;
    sample_r  <= i_t2;
  end

  // T/2 SAMPLE AND FLAGS
  assign job_flags = job_r[3].flags;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) t2_valid_r <= 1'b0;
    else t2_valid_r <= valid_r[3] && t2_r[3];
    t2_ch_r <= job_r[3].ch;
    t2_out_r.i <= sample_r.i;
    t2_out_r.q <= sample_r.q;
    t2_out_r.ontime <= job_r[3].first_ontime;
    t2_out_r.gap <= job_flags.gap | word_r[3].pending.gap;
    t2_out_r.los <= job_flags.los | word_r[3].pending.los;
    t2_out_r.sparity <= job_flags.sparity | word_r[3].pending.sparity;
    t2_out_r.restart <= job_flags.restart | word_r[3].pending.restart;
    t2_out_r.step <= job_flags.step | word_r[3].pending.step;
    t2_out_r.timing_lock <= word_r[3].lock;
    t2_out_r.tsnap <= {word_r[3].runaway, word_r[3].integ[TSNAP_SHIFT+:TSNAP_W-1]};
  end

  // GARDNER DETECTOR
  always_ff @(posedge i_clk) begin
    diff_i_r <= (DATA_W + 1)'(word_r[3].ontime.i) - (DATA_W + 1)'(sample_r.i);
    diff_q_r <= (DATA_W + 1)'(word_r[3].ontime.q) - (DATA_W + 1)'(sample_r.q);
    mid_r <= word_r[3].mid;

    product_high_i_r <= diff_i_r * $signed(mid_r.i[DATA_W-1:CUT_W]);
    product_high_q_r <= diff_q_r * $signed(mid_r.q[DATA_W-1:CUT_W]);
    product_low_i_r <= diff_i_r * $signed({1'b0, mid_r.i[CUT_W-1:0]});
    product_low_q_r <= diff_q_r * $signed({1'b0, mid_r.q[CUT_W-1:0]});

    product_i_r <= (product_t'(product_high_i_r) <<< CUT_W) + product_t'(product_low_i_r);
    product_q_r <= (product_t'(product_high_q_r) <<< CUT_W) + product_t'(product_low_q_r);

    gardner_r <= gardner_t'(product_i_r >>> 2) + gardner_t'(product_q_r >>> 2);

    norm_r <= normalize(gardner_r, job_r[7].norm);
  end

  function automatic gardner_t normalize(gardner_t value, logic [NORM_W-1:0] shift);
    logic signed [GARDNER_W+7:0] wide;
    wide = (GARDNER_W + 8)'(value) <<< shift;
    if (wide > (GARDNER_W + 8)'(2 ** (GARDNER_W - 1) - 1))
      return GARDNER_W'(2 ** (GARDNER_W - 1) - 1);
    if (wide < -(GARDNER_W + 8)'(2 ** (GARDNER_W - 1))) return GARDNER_W'(-(2 ** (GARDNER_W - 1)));
    return wide[GARDNER_W-1:0];
  endfunction

  // LOOP FILTER AND LOCK
  always_ff @(posedge i_clk) begin
    // Gain set from the stored lock, or held narrow while the channel tracks
    kp_shift_r <= geared_shift(i_loop_kp, word_r[7].lock || job_r[7].track);
    ki_shift_r <= geared_shift(i_loop_ki, word_r[7].lock || job_r[7].track);

    // Shifts and the lock input
    prop_r[9] <= norm_r >>> kp_shift_r;
    integ_step_r <= norm_r >>> ki_shift_r;
    mean_step_r <= lock_sum_t'(norm_r >>> LOCK_INPUT_SHIFT) - lock_sum_t'(word_r[8].mean);
    input_abs_r <= abs_lock(LOCK_W'(norm_r >>> LOCK_INPUT_SHIFT));

    // Integrator and mean
    integ_sum_r[10] <= wide_t'(word_r[9].integ) + wide_t'(integ_step_r);
    mean_r[10] <= word_r[9].mean + LOCK_W'(mean_step_r >>> LOCK_AVERAGE_SHIFT);
    magnitude_step_r <= lock_sum_t'(input_abs_r) - lock_sum_t'(word_r[9].magnitude);
    prop_r[10] <= prop_r[9];

    // Limit compare, the three candidate outputs and the magnitude
    above_r <= integ_sum_r[10] >= limit;
    below_r <= integ_sum_r[10] <= limit_neg_r;
    near_above_r <= integ_sum_r[10] >= near_limit_r;
    near_below_r <= integ_sum_r[10] <= near_limit_neg_r;
    integ_sum_r[11] <= integ_sum_r[10];
    out_sum_r <= wide_t'(prop_r[10]) + integ_sum_r[10];
    out_high_r <= wide_t'(prop_r[10]) + limit;
    out_low_r <= wide_t'(prop_r[10]) + limit_neg_r;
    magnitude_r[11] <= word_r[10].magnitude + LOCK_W'(magnitude_step_r >>> LOCK_AVERAGE_SHIFT);
    mean_abs_r <= abs_lock(mean_r[10]);
    mean_r[11] <= mean_r[10];

    // Clamp, loop output and lock test
    if (above_r) integ_r <= INTEG_W'(limit);
    else if (below_r) integ_r <= INTEG_W'(limit_neg_r);
    else integ_r <= INTEG_W'(integ_sum_r[11]);
    runaway_r <= above_r | below_r;
    if (above_r) loop_value_r <= sat_loop(out_high_r);
    else if (below_r) loop_value_r <= sat_loop(out_low_r);
    else loop_value_r <= sat_loop(out_sum_r);
    good_r <= (wide_t'(mean_abs_r) <<< 2) < wide_t'(magnitude_r[11]) && !near_above_r
        && !near_below_r;
    mean_r[12] <= mean_r[11];
    magnitude_r[12] <= magnitude_r[11];

    // Lock count
    count_r <= next_count(word_r[12].count, good_r);
  end

  // Low five bits are the shift, the next three the extra shift used in lock
  function automatic logic [4:0] geared_shift(logic [7:0] field, logic lock);
    logic [5:0] sum;
    sum = 6'(field[4:0]) + (lock ? 6'(field[7:5]) : 6'd0);
    return sum[5] ? 5'd31 : sum[4:0];
  endfunction

  // The most negative value saturates, so its magnitude stays positive
  function automatic logic signed [LOCK_W-1:0] abs_lock(logic signed [LOCK_W-1:0] value);
    if (value == {1'b1, {(LOCK_W - 1) {1'b0}}}) return {1'b0, {(LOCK_W - 1) {1'b1}}};
    return value < 0 ? -value : value;
  endfunction

  function automatic logic signed [TLOOP_W-1:0] sat_loop(wide_t value);
    if (value > wide_t'(2 ** (TLOOP_W - 1) - 1)) return TLOOP_W'(2 ** (TLOOP_W - 1) - 1);
    if (value < -wide_t'(2 ** (TLOOP_W - 1))) return TLOOP_W'(-(2 ** (TLOOP_W - 1)));
    return value[TLOOP_W-1:0];
  endfunction

  function automatic logic [LOCK_COUNT_W-1:0] next_count(logic [LOCK_COUNT_W-1:0] count,
                                                         logic good);
    if (good) return (count == '1) ? count : count + 1'b1;
    return (count < LOCK_COUNT_W'(LOCK_DOWN_STEP)) ? '0 : count - LOCK_COUNT_W'(LOCK_DOWN_STEP);
  endfunction

  // WORD UPDATE
  always_ff @(posedge i_clk) begin
    word_r[4] <= word_r[3];
    if (t2_r[3]) word_r[4].pending <= '0;
    else word_r[4].pending <= word_r[3].pending | job_flags;
    if (t2_r[3] && job_r[3].first_ontime) word_r[4].ontime <= sample_r;
    if (t2_r[3] && !job_r[3].first_ontime) word_r[4].mid <= sample_r;

    for (int n = 5; n <= LAST; n++) word_r[n] <= word_r[n-1];

    if (update_r[12]) begin
      word_r[13].integ <= integ_r;
      word_r[13].runaway <= runaway_r;
      word_r[13].mean <= mean_r[12];
      word_r[13].magnitude <= magnitude_r[12];
    end
    if (update_r[13]) begin
      word_r[14].count <= count_r;
      word_r[14].lock  <= lock_after(word_r[13].lock, count_r);
    end
  end

  function automatic logic lock_after(logic lock, logic [LOCK_COUNT_W-1:0] count);
    if (count == '1) return 1'b1;
    if (count == '0) return 1'b0;
    return lock;
  endfunction

  // OUTPUTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) loop_valid_r <= 1'b0;
    else loop_valid_r <= valid_r[LOOP_OUT-1] && update_r[LOOP_OUT-1];
    loop_seq_r <= job_r[LOOP_OUT-1].seq;
    loop_ch_r  <= job_r[LOOP_OUT-1].ch;
  end

  assign o_loop_valid = loop_valid_r;
  assign o_loop.value = loop_value_r;
  assign o_loop.seq = loop_seq_r;
  assign o_loop.ch = loop_ch_r;
  assign o_t2_valid = t2_valid_r;
  assign o_t2_ch = t2_ch_r;
  assign o_t2 = t2_out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // A read of the loop word must not meet a job of its channel before that job's write
  logic loop_conflict;

  always_comb begin
    loop_conflict = 1'b0;
    for (int n = 1; n <= WRITE; n++) begin
      loop_conflict |= valid_r[n] && job_r[n].ch == i_job.ch;
    end
  end

  a_loop_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !loop_conflict);

  // Whole detector products, beside the halves
  product_t product_whole_i_r;
  product_t product_whole_q_r;

  always_ff @(posedge i_clk) begin
    product_whole_i_r <= product_t'(mid_r.i) * product_t'(diff_i_r);
    product_whole_q_r <= product_t'(mid_r.q) * product_t'(diff_q_r);
  end

  a_gardner_products :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[5] |-> (product_t'(product_high_i_r) <<< CUT_W) + product_t'(product_low_i_r)
      == product_whole_i_r
      && (product_t'(product_high_q_r) <<< CUT_W) + product_t'(product_low_q_r)
      == product_whole_q_r);

  a_integrator_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[LOOP_OUT] && update_r[LOOP_OUT] |-> wide_t'(integ_r) <= limit
      && wide_t'(integ_r) >= -limit);
  logic [4:0] kp_narrow_r;
  logic [4:0] ki_narrow_r;

  always_ff @(posedge i_clk) begin
    kp_narrow_r <= geared_shift(i_loop_kp, 1'b1);
    ki_narrow_r <= geared_shift(i_loop_ki, 1'b1);
  end

  a_track_lock_gear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[8] && job_r[8].track |-> kp_shift_r == kp_narrow_r && ki_shift_r == ki_narrow_r);
  a_loop_needs_t2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) update_r[1] |-> t2_r[1]);
`endif

endmodule
