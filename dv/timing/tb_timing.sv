// Drives sample jobs with a behavioural scheduler and timing NCO, and logs the unit's outputs.
module tb_timing;

  import sdm_pkg::*;
  import sdm_timing_pkg::*;

  localparam int MAX_CH = 8;
  localparam int MAX_SAMPLES = 1 << 20;
  localparam int MAX_JOBS = 1 << 18;
  localparam longint ONE = 64'sd1 <<< TNCO_FRAC_W;

  // CONFIGURATION FROM THE STIMULUS FILE
  int num_ch;
  int kp, ki, runaway;
  int max_cycles;
  int idle_permille;
  int flag_permille;
  int restart_permille;
  int inject_permille;
  int ch_id[MAX_CH];
  int ch_plan[MAX_CH];
  int ch_mod[MAX_CH];
  longint ch_inc[MAX_CH];
  int ch_count[MAX_CH];
  int ch_offset[MAX_CH];
  logic [31:0] samples[MAX_SAMPLES];

  // DUT
  logic i_clk = 1'b0;
  logic i_rst_n;
  logic i_valid;
  sample_flow_t i_flow;
  rate_plan_e i_rate_plan[NUM_CH];
  mod_e i_modulation[NUM_CH];
  logic i_pinj_arm;
  logic [CH_W-1:0] i_pinj_ch;
  logic [3:0] i_pinj_ram;
  logic o_pinj_done;
  logic o_t2_valid;
  logic [CH_W-1:0] o_t2_ch;
  t2_sample_t o_t2;
  logic o_loop_valid;
  timing_loop_t o_loop;

  sdm_timing u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_valid),
      .i_flow      (i_flow),
      .i_rate_plan (i_rate_plan),
      .i_modulation(i_modulation),
      .i_loop_kp   (8'(kp)),
      .i_loop_ki   (8'(ki)),
      .i_runaway   (16'(runaway)),
      .i_pinj_arm  (i_pinj_arm),
      .i_pinj_ch   (i_pinj_ch),
      .i_pinj_ram  (i_pinj_ram),
      .o_pinj_done (o_pinj_done),
      .o_t2_valid  (o_t2_valid),
      .o_t2_ch     (o_t2_ch),
      .o_t2        (o_t2),
      .o_loop_valid(o_loop_valid),
      .o_loop      (o_loop)
  );

  always #1 i_clk = ~i_clk;

  // BEHAVIOURAL SCHEDULER STATE, PER CHANNEL SLOT
  longint p[MAX_CH];
  longint loop_in_force[MAX_CH];
  int next_sample[MAX_CH];
  int pops[MAX_CH];
  int jobs_done[MAX_CH];
  int first_valid_job[MAX_CH];  // loop outputs of earlier jobs are dropped after a restart
  logic owe_repeat[MAX_CH];
  logic t4_parity[MAX_CH];
  logic t2_ontime[MAX_CH];
  logic restart_due[MAX_CH];
  logic tracking[MAX_CH];  // the channel's tracking bit, toggled at random
  int track_permille;
  longint last_issue[MAX_CH];
  int extra_gap[MAX_CH];
  longint loop_value_at[MAX_CH][int];  // job index it applies from, value

  // Expected outputs in issue order, per channel slot
  int t2_queue[MAX_CH][$];
  int loop_queue[MAX_CH][$];
  longint serial_cycle[MAX_JOBS];
  int serial_job_index[MAX_JOBS];
  int serial_seq[MAX_JOBS];

  longint cycle;
  int serial;
  int last_issue_serial;
  int last_issue_slot;
  int errors;
  int fd_jobs, fd_out;
  longint arm_cycle;

  function automatic int slot_of(int ch);
    for (int n = 0; n < num_ch; n++) if (ch_id[n] == ch) return n;
    return -1;
  endfunction

  // Printing a signed struct field directly gives wrong upper bits in this simulator
  function automatic int to_int(logic [15:0] value);
    return int'($signed(value));
  endfunction

  function automatic int loop_int(logic [TLOOP_W-1:0] value);
    return int'($signed(value));
  endfunction

  function automatic int effective_plan(int plan);
    return (plan == 0 || plan == 2) ? plan : 1;
  endfunction

  task automatic fail(string text);
    $display("FAIL: %s (cycle %0d)", text, cycle);
    errors++;
  endtask

  // STIMULUS FILE
  task automatic load(string name);
    int fd, code;
    string sample_file;
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "FAIL: cannot open %s", name);
    code = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %s",
        num_ch,
        kp,
        ki,
        runaway,
        max_cycles,
        idle_permille,
        flag_permille,
        restart_permille,
        inject_permille,
        sample_file
    );
    for (int n = 0; n < num_ch; n++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d",
          ch_id[n],
          ch_plan[n],
          ch_mod[n],
          ch_inc[n],
          ch_count[n],
          ch_offset[n]
      );
    end
    $fclose(fd);
    $readmemh(sample_file, samples);
  endtask

  // ONE JOB
  task automatic issue(int slot);
    sample_job_t job;
    logic [31:0] word;
    int plan;
    int taken;
    longint inc;
    logic [1:0] farrow_new;
    logic has_t2;

    plan = effective_plan(ch_plan[slot]);
    job = '0;
    job.ch = CH_W'(ch_id[slot]);
    job.seq = SEQ_W'(jobs_done[slot]);
    job.reinit = (jobs_done[slot] == 0) || restart_due[slot];
    job.restart = restart_due[slot] && jobs_done[slot] != 0;
    if ($urandom_range(999) < track_permille) tracking[slot] = !tracking[slot];
    job.track = tracking[slot];
    if (job.reinit) begin
      p[slot] = -ONE;
      loop_in_force[slot] = 0;
      pops[slot] = 0;
      first_valid_job[slot] = jobs_done[slot];
      restart_due[slot] = 1'b0;
      loop_value_at[slot].delete();
    end

    // Loop outputs take effect three jobs after the job that produced them
    if (loop_value_at[slot].exists(jobs_done[slot])) begin
      loop_in_force[slot] = loop_value_at[slot][jobs_done[slot]];
      loop_value_at[slot].delete(jobs_done[slot]);
    end
    if (loop_queue[slot].size() != 0
        && serial_job_index[loop_queue[slot][0]] + 3 <= jobs_done[slot])
      fail($sformatf(
           "loop output of channel %0d job %0d was not back in time",
           ch_id[slot],
           serial_job_index[loop_queue[slot][0]]
           ));

    // Sample or repeat
    job.repeat_job = owe_repeat[slot];
    if (!owe_repeat[slot]) begin
      word = samples[ch_offset[slot]+next_sample[slot]];
      next_sample[slot]++;
      pops[slot]++;
      if ($urandom_range(999) < flag_permille) job.word.gap = 1'b1;
      if ($urandom_range(999) < flag_permille) job.word.los = 1'b1;
    end else word = '0;
    case (plan)
      0: farrow_new = job.repeat_job ? 2'd0 : 2'd2;
      1: farrow_new = job.repeat_job ? 2'd0 : 2'd1;
      default: farrow_new = (!job.repeat_job && pops[slot] % 2 == 0) ? 2'd1 : 2'd0;
    endcase

    // Timing NCO step
    inc = ch_inc[slot] + loop_in_force[slot];
    p[slot] -= longint'(farrow_new) * ONE;
    taken = 0;
    job.nco.farrow_new = farrow_new;
    job.nco.t4_phase = t4_parity[slot];
    while (p[slot] < -ONE && taken < 2) begin
      longint base;
      logic [MU_W-1:0] mu;
      base = -(p[slot] >>> TNCO_FRAC_W);
      mu   = MU_W'((p[slot] & (ONE - 1)) >>> (TNCO_FRAC_W - MU_W));
      if (base != 2 && base != 3) fail($sformatf("NCO base %0d", base));
      if (taken == 0) begin
        job.nco.base0 = 2'(base - 2);
        job.nco.mu0   = mu;
      end else begin
        job.nco.base1 = 2'(base - 2);
        job.nco.mu1   = mu;
      end
      p[slot] += inc;
      taken++;
    end
    owe_repeat[slot] = p[slot] < -ONE;
    job.nco.owed = 2'(taken);
    has_t2 = taken == 2 || (taken == 1 && t4_parity[slot]);
    job.first_ontime = t2_ontime[slot];
    t4_parity[slot] ^= 1'(taken);
    if (has_t2) t2_ontime[slot] = !t2_ontime[slot];

    // Flow word as the AGC would pass it on
    i_flow = '0;
    i_flow.i = job.repeat_job ? '0 : word[15:0];
    i_flow.q = job.repeat_job ? '0 : word[31:16];
    i_flow.sparity = $urandom_range(999) < flag_permille;
    i_flow.step = $urandom_range(999) < flag_permille;
    i_flow.los = job.word.los;
    i_flow.gap = job.word.gap;
    i_flow.nco = job.nco;
    i_flow.first_ontime = job.first_ontime;
    i_flow.restart = job.restart;
    i_flow.track = job.track;
    i_flow.repeat_job = job.repeat_job;
    i_flow.reinit = job.reinit;
    i_flow.seq = job.seq;
    i_flow.ch = job.ch;
    i_valid = 1'b1;

    $fdisplay(
        fd_jobs,
        "J %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
        serial, cycle, job.ch, job.seq, job.reinit, job.restart, job.repeat_job, job.first_ontime,
        i_flow.gap, i_flow.los, i_flow.sparity, farrow_new, taken, job.nco.t4_phase, job.nco.base0,
        job.nco.mu0, job.nco.base1, job.nco.mu1, to_int(i_flow.i), to_int(i_flow.q), ch_plan[slot],
        ch_mod[slot], job.track, i_flow.step);

    serial_cycle[serial] = cycle;
    serial_job_index[serial] = jobs_done[slot];
    serial_seq[serial] = int'(job.seq);
    if (has_t2) t2_queue[slot].push_back(serial);
    if (has_t2 && job.first_ontime) loop_queue[slot].push_back(serial);
    last_issue_serial = serial;
    last_issue_slot   = slot;
    serial++;
    jobs_done[slot]++;
    last_issue[slot] = cycle;
    extra_gap[slot]  = $urandom_range(6);
  endtask

  // OUTPUT CHECKS AND LOG
  always @(posedge i_clk) begin
    if (i_rst_n && o_t2_valid) begin
      int slot, expected;
      slot = slot_of(int'(o_t2_ch));
      if (slot < 0 || t2_queue[slot].size() == 0) fail("unexpected T/2 sample");
      else begin
        expected = t2_queue[slot].pop_front();
        if (cycle != serial_cycle[expected] + LAT_T2)
          fail($sformatf("T/2 of job %0d after %0d cycles", expected, cycle - serial_cycle[expected]
               ));
        $fdisplay(fd_out, "T %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", expected, to_int(
                  o_t2.i), to_int(o_t2.q), o_t2.ontime, o_t2.gap, o_t2.los, o_t2.sparity,
                  o_t2.restart, o_t2.timing_lock, o_t2.tsnap, o_t2_ch, o_t2.step);
      end
    end
    if (i_rst_n && o_loop_valid) begin
      int slot, expected;
      slot = slot_of(int'(o_loop.ch));
      if (slot < 0 || loop_queue[slot].size() == 0) fail("unexpected loop output");
      else begin
        expected = loop_queue[slot].pop_front();
        if (cycle != serial_cycle[expected] + LAT_LOOP)
          fail($sformatf(
               "loop output of job %0d after %0d cycles", expected, cycle - serial_cycle[expected]
               ));
        if (cycle - serial_cycle[expected] > 60) fail("loop output later than 60 cycles");
        if (int'(o_loop.seq) != serial_seq[expected]) fail("loop output seq");
        if (serial_job_index[expected] >= first_valid_job[slot])
          loop_value_at[slot][serial_job_index[expected]+3] = longint'(loop_int(o_loop.value));
        $fdisplay(fd_out, "L %0d %0d", expected, loop_int(o_loop.value));
      end
    end
  end

  // MAIN
  initial begin
    string stim, out_dir;
    logic busy;
    if (!$value$plusargs("stim=%s", stim)) $fatal(1, "FAIL: no +stim");
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "FAIL: no +out");
    if (!$value$plusargs("track_permille=%d", track_permille)) track_permille = 0;
    load(stim);
    fd_jobs = $fopen({out_dir, "/jobs.txt"}, "w");
    fd_out  = $fopen({out_dir, "/outputs.txt"}, "w");

    for (int ch = 0; ch < NUM_CH; ch++) begin
      i_rate_plan[ch]  = RATE_BYPASS;
      i_modulation[ch] = MOD_QPSK;
    end
    for (int n = 0; n < num_ch; n++) begin
      i_rate_plan[ch_id[n]] = rate_plan_e'(ch_plan[n]);
      i_modulation[ch_id[n]] = mod_e'(ch_mod[n]);
      owe_repeat[n] = 1'b0;
      t4_parity[n] = 1'b0;
      t2_ontime[n] = 1'b0;
      tracking[n] = 1'b0;
      restart_due[n] = 1'b0;
      last_issue[n] = -100;
      next_sample[n] = 0;
      jobs_done[n] = 0;
      first_valid_job[n] = 0;
    end
    errors = 0;
    serial = 0;
    cycle = 0;
    i_valid = 1'b0;
    i_flow = '0;
    i_pinj_arm = 1'b0;
    i_pinj_ch = '0;
    i_pinj_ram = '0;
    arm_cycle = 0;
    last_issue_serial = -1;
    i_rst_n = 1'b0;
    repeat (5) @(negedge i_clk);
    i_rst_n = 1'b1;

    busy = 1'b1;
    while (busy) begin
      @(negedge i_clk);
      cycle++;
      i_valid = 1'b0;

      // Parity injection, cleared as the register would after the hit. An arming that names
      // a RAM outside the unit is withdrawn after a while.
      if (o_pinj_done) begin
        $fdisplay(fd_out, "P %0d %0d", last_issue_serial, i_pinj_ram);
        i_pinj_arm = 1'b0;
      end else if (i_pinj_arm && cycle - arm_cycle > 200) begin
        i_pinj_arm = 1'b0;
      end else if (!i_pinj_arm && $urandom_range(999) < inject_permille) begin
        arm_cycle  = cycle;
        i_pinj_arm = 1'b1;
        i_pinj_ch  = CH_W'(ch_id[$urandom_range(num_ch-1)]);
        i_pinj_ram = 4'($urandom_range(4));
      end

      // Sample-side restarts land on a pair boundary
      for (int n = 0; n < num_ch; n++)
      if ($urandom_range(99999) < restart_permille && !t2_ontime[n]) restart_due[n] = 1'b1;

      // Round robin over channels past their spacing
      if ($urandom_range(999) >= idle_permille) begin
        for (int step = 0; step < num_ch; step++) begin
          int slot;
          slot = (int'(cycle) + step) % num_ch;
          if (cycle - last_issue[slot] >= SAMPLE_SPACING + extra_gap[slot]
              && (owe_repeat[slot] || next_sample[slot] < ch_count[slot])) begin
            issue(slot);
            break;
          end
        end
      end

      busy = 1'b0;
      for (int n = 0; n < num_ch; n++)
      if (owe_repeat[n] || next_sample[n] < ch_count[n]) busy = 1'b1;
      if (cycle > max_cycles) begin
        fail("watchdog: stimulus not finished");
        busy = 1'b0;
      end
    end

    for (int n = 0; n < LAT_LOOP + 10; n++) begin
      @(negedge i_clk);
      cycle++;
      i_valid = 1'b0;
    end
    for (int n = 0; n < num_ch; n++)
    if (t2_queue[n].size() != 0 || loop_queue[n].size() != 0) fail("outputs missing at the end");
    $fclose(fd_jobs);
    $fclose(fd_out);
    if (errors != 0) $fatal(1, "FAIL: %0d testbench errors", errors);
    $display("testbench done, %0d jobs in %0d cycles", serial, cycle);
    $finish;
  end

endmodule
