// Testbench of the carrier unit with the FFE, DFE and slicer played behaviourally.
module tb_carrier_unit
  import sdm_pkg::*;
  import sdm_carrier_pkg::*;
#(
    parameter int Y_OFFSET       = Y_OFFSET_DEFAULT,
    parameter int DFE_LATENCY    = DFE_LATENCY_DEFAULT,
    parameter int SLICER_LATENCY = SLICER_LATENCY_DEFAULT,
    parameter int CTRL_OFFSET    = CTRL_OFFSET_DEFAULT
);

  localparam int Z_OFFSET = Y_OFFSET + 4;
  localparam int Q_OFFSET = Z_OFFSET + DFE_LATENCY;
  localparam int A_OFFSET = Q_OFFSET + SLICER_LATENCY;
  localparam int ERR_FFE_OFFSET = A_OFFSET + 4;
  localparam int WINDOW_OFFSET = A_OFFSET + 7;
  localparam int LOOP_OFFSET = A_OFFSET + 14;
  localparam int CORDIC_READY = Y_OFFSET + 23;
  localparam int STATUS_OFFSET = (LOOP_OFFSET > CORDIC_READY ? LOOP_OFFSET : CORDIC_READY) + 3;
  localparam int RING = 64;
  localparam int MAX_JOBS = 400_000;
  localparam int WATCHDOG_SLACK = 1000;

  localparam int RESET_CYCLES = 6;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  int   reset_left = RESET_CYCLES;
  int   reset_job = -1;  // job whose issue is replaced by a reset in mid-traffic
  int   killed = 0;  // jobs in flight at that reset, which never complete

  always #1 i_clk = ~i_clk;

  // JOB TABLE
  typedef struct {
    int ch;
    int reinit;
    int gear;
    int freeze;
    int centre_load;
    int centre;
    int modulation;
    int acq_det;
    int tau_acq;
    int tau_narrow;
    int scurve;
    int scurve_det;
    int scurve_phase;
    longint window;
    longint limit;
    int profile;
    int y_i;
    int y_q;
    int ym_i;
    int ym_q;
    int x_i;
    int x_q;
    int inject;
    longint ring_weight;
  } job_t;

  job_t jobs[$];
  int issued_at[$];
  int z_i_log[$];
  int z_q_log[$];
  int err_ffe_i_log[$];
  int err_ffe_q_log[$];

  // DUT SIGNALS
  logic job_valid;
  logic [CH_W-1:0] job_ch;
  logic job_reinit;
  carrier_ctl_t ctl;
  carrier_cfg_t cfg;
  carrier_window_t window;
  gain_profile_t [3:0] profiles;
  logic [STATS_COUNT_W-1:0] stats_window;
  logic inject_arm;
  logic [CH_W-1:0] inject_ch;
  logic inject_done;
  logic signed [DATA_W-1:0] y_i;
  logic signed [DATA_W-1:0] y_q;
  logic signed [DATA_W-1:0] ym_i;
  logic signed [DATA_W-1:0] ym_q;
  logic signed [DATA_W-1:0] x_i;
  logic signed [DATA_W-1:0] x_q;
  logic signed [DATA_W-1:0] z_i;
  logic signed [DATA_W-1:0] z_q;
  logic signed [DATA_W-1:0] q_i;
  logic signed [DATA_W-1:0] q_q;
  logic signed [DEC_W-1:0] dec_i;
  logic signed [DEC_W-1:0] dec_q;
  logic signed [ERR_W-1:0] err_i;
  logic signed [ERR_W-1:0] err_q;
  logic signed [ERR_W-1:0] err_ffe_i;
  logic signed [ERR_W-1:0] err_ffe_q;
  logic status_valid;
  logic [CH_W-1:0] status_ch;
  logic parity_err;
  logic [PHASE_W-1:0] phase;
  logic signed [PHASE_W-1:0] loop_freq;
  logic signed [PHASE_W-1:0] coarse_freq;
  logic signed [PHASE_W-1:0] resolved_freq;
  logic signed [PHASE_W-1:0] r3_freq;
  logic alias_flag;
  logic beyond_flag;
  logic pinned_flag;
  logic det_active;
  logic signed [PERR_W-1:0] det_err;
  logic stats_valid;
  carrier_stats_t stats;
  logic starvation;

  sdm_carrier #(
      .Y_OFFSET      (Y_OFFSET),
      .DFE_LATENCY   (DFE_LATENCY),
      .SLICER_LATENCY(SLICER_LATENCY),
      .CTRL_OFFSET   (CTRL_OFFSET)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_job_valid   (job_valid),
      .i_job_ch      (job_ch),
      .i_job_reinit  (job_reinit),
      .i_ctl         (ctl),
      .i_cfg         (cfg),
      .i_window      (window),
      .i_profiles    (profiles),
      .i_stats_window(stats_window),
      .i_inject_arm  (inject_arm),
      .i_inject_ch   (inject_ch),
      .o_inject_done (inject_done),
      .i_y_i         (y_i),
      .i_y_q         (y_q),
      .i_x_i         (x_i),
      .i_x_q         (x_q),
      .i_x_mid_i     (ym_i),
      .i_x_mid_q     (ym_q),
      .o_z_i         (z_i),
      .o_z_q         (z_q),
      .i_q_i         (q_i),
      .i_q_q         (q_q),
      .i_dec_i       (dec_i),
      .i_dec_q       (dec_q),
      .i_err_i       (err_i),
      .i_err_q       (err_q),
      .o_err_ffe_i   (err_ffe_i),
      .o_err_ffe_q   (err_ffe_q),
      .o_status_valid(status_valid),
      .o_status_ch   (status_ch),
      .o_parity_err  (parity_err),
      .o_phase       (phase),
      .o_loop_freq   (loop_freq),
      .o_coarse_freq (coarse_freq),
      .o_resolved_freq(resolved_freq),
      .o_r3_freq     (r3_freq),
      .o_alias       (alias_flag),
      .o_beyond      (beyond_flag),
      .o_pinned      (pinned_flag),
      .o_det_active  (det_active),
      .o_det_err     (det_err),
      .o_stats_valid (stats_valid),
      .o_stats       (stats),
      .o_starvation  (starvation)
  );

  // BEHAVIOURAL SLICER, NEAREST VALID POINT
  function automatic int outer_level(int modulation);
    case (modulation)
      0: return 1;
      1: return 3;
      2: return 5;
      3: return 7;
      4: return 11;
      5: return 15;
      6: return 23;
      default: return 31;
    endcase
  endfunction

  function automatic int corner_limit(int modulation);
    case (modulation)
      2: return 3;
      4: return 7;
      6: return 15;
      default: return 99;
    endcase
  endfunction

  function automatic int axis_level(int value, int outer);
    int level;
    level = 2 * ((value >= 0) ? value / 1024 : -((-value + 1023) / 1024)) + 1;
    if (level > outer) level = outer;
    if (level < -outer) level = -outer;
    return level;
  endfunction

  function automatic int sat16(int value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  // STIMULUS SCHEDULE, INDEXED BY CYCLE MODULO RING
  int job_at[RING];  // job issued in that cycle, or -1
  int q_i_hist[RING];
  int q_q_hist[RING];
  int cycle = 0;
  int next_job = 0;
  int last_issue[NUM_CH];
  int status_count = 0;
  int out_file;
  int inject_job = -1;

  function automatic int job_from(int offset);
    return job_at[(cycle-offset+RING)%RING];
  endfunction

  initial begin
    for (int index = 0; index < RING; index++) job_at[index] = -1;
    for (int index = 0; index < NUM_CH; index++) last_issue[index] = -1000;
  end

  // Outputs are sampled and inputs driven on the falling edge, in the middle of the cycle.
  always @(negedge i_clk) begin
    int issue_job;
    int index;
    int level_i;
    int level_q;
    int corner;

    if (i_rst_n) begin
      // SAMPLE OUTPUTS OF THIS CYCLE
      index = job_from(Z_OFFSET);
      if (index >= 0) begin
        z_i_log[index] = z_i;
        z_q_log[index] = z_q;
      end
      q_i_hist[cycle%RING] = (index >= 0) ? int'(z_i) : 0;
      q_q_hist[cycle%RING] = (index >= 0) ? int'(z_q) : 0;
      index = job_from(ERR_FFE_OFFSET);
      if (index >= 0) begin
        err_ffe_i_log[index] = err_ffe_i;
        err_ffe_q_log[index] = err_ffe_q;
      end
      if (status_valid) begin
        index = job_from(STATUS_OFFSET);
        if (index < 0 || status_ch != CH_W'(jobs[index].ch)) begin
          $display("FAIL: status in cycle %0d does not belong to an issued job", cycle);
          $finish;
        end
        $fwrite(out_file, "J %0d %0d %0d %0d %0d", index, z_i_log[index], z_q_log[index],
                err_ffe_i_log[index], err_ffe_q_log[index]);
        $fwrite(out_file, " %0d %0d %0d %0d", int'(parity_err), longint'(phase), int'(loop_freq),
                int'(coarse_freq));
        $fwrite(out_file, " %0d %0d %0d %0d", int'(alias_flag), int'(det_active), int'(det_err),
                int'(stats_valid));
        $fwrite(out_file, " %0d %0d %0d %0d %0d", int'(stats.symbols), int'(stats.active),
                int'(stats.total), longint'(stats.squares), int'(starvation));
        $fwrite(out_file, " %0d %0d %0d %0d\n", int'(beyond_flag), int'(pinned_flag),
                int'(resolved_freq), int'(r3_freq));
        status_count++;
      end
    end

    // RESET, AT START AND ONCE IN MID-TRAFFIC
    if (next_job == reset_job && reset_job >= 0 && i_rst_n) begin
      reset_left = RESET_CYCLES;
      killed = next_job - status_count;
      reset_job = -1;
      $display("reset in cycle %0d with %0d jobs in flight", cycle, killed);
      for (int slot = 0; slot < RING; slot++) job_at[slot] = -1;
      for (int ch = 0; ch < NUM_CH; ch++) last_issue[ch] = -1000;
    end
    i_rst_n = reset_left == 0;
    if (reset_left > 0) reset_left--;

    // ISSUE
    issue_job = -1;
    if (i_rst_n && cycle % 2 == 0 && next_job < jobs.size()) begin
      if (cycle - last_issue[jobs[next_job].ch] >= SYMBOL_SPACING) begin
        issue_job = next_job;
        last_issue[jobs[next_job].ch] = cycle;
        issued_at.push_back(cycle);
        next_job++;
      end
    end
    job_at[cycle%RING] = issue_job;
    job_valid          = issue_job >= 0;
    job_ch             = (issue_job >= 0) ? CH_W'(jobs[issue_job].ch) : CH_W'($urandom);
    job_reinit         = (issue_job >= 0) ? jobs[issue_job].reinit[0] : 1'($urandom);

    // CONTROL AND CONFIGURATION
    index              = job_from(CTRL_OFFSET);
    if (index >= 0) begin
      ctl.gear         = gear_e'(jobs[index].gear);
      ctl.freeze       = jobs[index].freeze[0];
      ctl.centre_load  = jobs[index].centre_load[0];
      ctl.centre       = jobs[index].centre;
      cfg.modulation   = mod_e'(jobs[index].modulation);
      cfg.acq_det      = det_e'(jobs[index].acq_det);
      cfg.tau_acq      = TAU_W'(jobs[index].tau_acq);
      cfg.tau_narrow   = TAU_W'(jobs[index].tau_narrow);
      cfg.scurve       = jobs[index].scurve[0];
      cfg.scurve_det   = det_e'(jobs[index].scurve_det);
      cfg.scurve_phase = 16'(jobs[index].scurve_phase);
      cfg.profile      = 2'(jobs[index].profile);
      cfg.ring_weight  = ring_weights_t'(jobs[index].ring_weight);
    end else begin
      ctl = carrier_ctl_t'($bits(carrier_ctl_t)'({$urandom, $urandom}));
      cfg = carrier_cfg_t'($bits(carrier_cfg_t)'({$urandom, $urandom, $urandom, $urandom}));
    end

    // WINDOW AND LIMIT
    index = job_from(WINDOW_OFFSET);
    if (index >= 0) begin
      window.freq_window = PHASE_W'(jobs[index].window);
      window.freq_limit  = PHASE_W'(jobs[index].limit);
    end else begin
      window = carrier_window_t'({$urandom, $urandom});
    end

    // FFE OUTPUTS
    index = job_from(Y_OFFSET);
    y_i   = (index >= 0) ? DATA_W'(jobs[index].y_i) : DATA_W'($urandom);
    y_q   = (index >= 0) ? DATA_W'(jobs[index].y_q) : DATA_W'($urandom);
    ym_i  = (index >= 0) ? DATA_W'(jobs[index].ym_i) : DATA_W'($urandom);
    ym_q  = (index >= 0) ? DATA_W'(jobs[index].ym_q) : DATA_W'($urandom);
    x_i   = (index >= 0) ? DATA_W'(jobs[index].x_i) : DATA_W'($urandom);
    x_q   = (index >= 0) ? DATA_W'(jobs[index].x_q) : DATA_W'($urandom);

    // DFE OUTPUT IS ZERO, SO Q IS Z
    q_i   = DATA_W'(q_i_hist[(cycle-DFE_LATENCY+RING)%RING]);
    q_q   = DATA_W'(q_q_hist[(cycle-DFE_LATENCY+RING)%RING]);

    // SLICER
    index = job_from(A_OFFSET);
    if (index >= 0) begin
      int value_i;
      int value_q;
      value_i = q_i_hist[(cycle-DFE_LATENCY-SLICER_LATENCY+RING)%RING];
      value_q = q_q_hist[(cycle-DFE_LATENCY-SLICER_LATENCY+RING)%RING];
      level_i = axis_level(value_i, outer_level(jobs[index].modulation));
      level_q = axis_level(value_q, outer_level(jobs[index].modulation));
      corner  = corner_limit(jobs[index].modulation);
      if ((level_i > corner || level_i < -corner) && (level_q > corner || level_q < -corner)) begin
        if ((value_i < 0 ? -value_i : value_i) < (value_q < 0 ? -value_q : value_q)) begin
          level_i = (level_i > 0) ? corner : -corner;
        end else begin
          level_q = (level_q > 0) ? corner : -corner;
        end
      end
      dec_i = DEC_W'(level_i);
      dec_q = DEC_W'(level_q);
      err_i = ERR_W'(sat16(value_i - level_i * 512));
      err_q = ERR_W'(sat16(value_q - level_q * 512));
    end else begin
      dec_i = DEC_W'($urandom);
      dec_q = DEC_W'($urandom);
      err_i = ERR_W'($urandom);
      err_q = ERR_W'($urandom);
    end

    // PARITY INJECTION, ARMED AT THE ISSUE OF THE CHOSEN JOB
    if (issue_job >= 0 && issue_job == inject_job) begin
      inject_arm = 1'b1;
      inject_ch  = CH_W'(jobs[issue_job].ch);
    end

    cycle++;
  end

  // The arm clears at the edge that takes it, like the register.
  always @(posedge i_clk) begin
    if (i_rst_n && inject_done) inject_arm <= 1'b0;
  end

  // SETUP
  initial begin
    string in_name;
    string out_name;
    int in_file;
    int code;
    longint value[24];
    longint profile_word[4];
    longint window_value;
    job_t job;
    int limit_cycles;

    if (!$value$plusargs("in=%s", in_name) || !$value$plusargs("out=%s", out_name)) begin
      $display("FAIL: +in= and +out= are needed");
      $finish;
    end
    in_file = $fopen(in_name, "r");
    code = $fscanf(
        in_file,
        "G %d %d %d %d %d\n",
        profile_word[0],
        profile_word[1],
        profile_word[2],
        profile_word[3],
        window_value
    );
    if (code != 5) begin
      $display("FAIL: no global line in %s", in_name);
      $finish;
    end
    for (int index = 0; index < 4; index++) profiles[index] = gain_profile_t'(profile_word[index]);
    stats_window = STATS_COUNT_W'(window_value);
    while (!$feof(
        in_file
    ) && jobs.size() < MAX_JOBS) begin
      code = $fscanf(
          in_file,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
          value[0],
          value[1],
          value[2],
          value[3],
          value[4],
          value[5],
          value[6],
          value[7],
          value[8],
          value[9],
          value[10],
          value[11],
          value[12],
          value[13],
          value[14],
          value[15],
          value[16],
          value[17],
          value[18],
          value[19],
          value[20],
          value[21],
          value[22],
          value[23]
      );
      if (code != 24) break;
      job.ch = int'(value[0]);
      job.reinit = int'(value[1]);
      job.gear = int'(value[2]);
      job.freeze = int'(value[3]);
      job.centre_load = int'(value[4]);
      job.centre = int'(value[5]);
      job.modulation = int'(value[6]);
      job.acq_det = int'(value[7]);
      job.tau_acq = int'(value[8]);
      job.tau_narrow = int'(value[9]);
      job.scurve = int'(value[10]);
      job.scurve_det = int'(value[11]);
      job.scurve_phase = int'(value[12]);
      job.window = value[13];
      job.limit = value[14];
      job.profile = int'(value[15]);
      job.y_i = int'(value[16]);
      job.y_q = int'(value[17]);
      job.ym_i = int'(value[18]);
      job.ym_q = int'(value[19]);
      job.inject = int'(value[20]);
      job.ring_weight = value[21];
      job.x_i = int'(value[22]);
      job.x_q = int'(value[23]);
      if (job.inject != 0 && inject_job < 0) inject_job = jobs.size();
      jobs.push_back(job);
      z_i_log.push_back(0);
      z_q_log.push_back(0);
      err_ffe_i_log.push_back(0);
      err_ffe_q_log.push_back(0);
    end
    $fclose(in_file);
    out_file   = $fopen(out_name, "w");
    inject_arm = 1'b0;
    inject_ch  = '0;

    if (!$value$plusargs("reset_job=%d", reset_job)) reset_job = -1;

    // WATCHDOG, THE TIME OF ONE CHANNEL AT ITS SPACING
    limit_cycles = SYMBOL_SPACING * jobs.size() + WATCHDOG_SLACK;
    fork
      begin
        wait (status_count + killed == jobs.size());
        repeat (4) @(posedge i_clk);
      end
      begin
        repeat (limit_cycles) @(posedge i_clk);
        $display("FAIL: watchdog, %0d of %0d jobs done after %0d cycles", status_count,
                 jobs.size(), limit_cycles);
        $finish;
      end
    join_any
    $fclose(out_file);
    $display("carrier unit: %0d jobs run in %0d cycles", jobs.size(), cycle);
    $finish;
  end

endmodule
