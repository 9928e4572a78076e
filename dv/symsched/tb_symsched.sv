// Testbench of the symbol scheduler with the interpolant FIFOs.
module tb_symsched;

  import sdm_pkg::*;
  import sdm_sched_pkg::*;
  import sdm_symbol_sched_pkg::*;

  // SETTINGS
  localparam int OUT_OFFSET = 46;  // job to arrival at the output stand-in
  localparam int LATENCY = 56;  // job to its last write
  localparam int HOLD_WAIT_LIMIT = 100;  // apply request to copy, cycles
  localparam int DRAIN_LIMIT = 200000;
  localparam int FULL = 1 << 20;  // owed words of a backlogged channel

  string scenario;
  int    max_cycles;
  int    watchdog;
  int    holdback;  // records per channel kept by the output stand-in after add
  int    apply_per_mille;  // apply requests per 1000 cycles
  int    command_per_mille;  // restart and parity commands per 1000 cycles

  // CLOCK AND RESET
  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  int    cycle = 0;  // cycle after reset whose values the reference reads

  always #1 clk = ~clk;

  // DUT SIGNALS
  logic        [      NUM_CH-1:0] active = '0;
  logic        [      NUM_CH-1:0] add = '0;
  logic        [      NUM_CH-1:0] remove = '0;
  logic        [      NUM_CH-1:0] hold = '0;
  logic        [      NUM_CH-1:0] busy;
  logic        [      NUM_CH-1:0] pair_ready;
  logic                           pop_valid;
  logic        [        CH_W-1:0] pop_ch;
  logic                           pair_valid;
  logic        [        CH_W-1:0] pair_ch;
  t2_sample_t                     mid;
  t2_sample_t                     ontime;
  logic        [      FREE_W-1:0] fifo_free = FREE_W'(OUT_FIFO_DEPTH);
  logic                           restart_valid = 1'b0;
  logic        [        CH_W-1:0] restart_ch = '0;
  logic                           restart_full = 1'b0;
  logic                           parity_valid = 1'b0;
  logic        [        CH_W-1:0] parity_ch = '0;
  logic                           job_valid;
  symbol_job_t                    job;
  logic                           wr_valid = 1'b0;
  logic        [        CH_W-1:0] wr_ch = '0;
  t2_sample_t                     wr_data = '0;
  logic        [INTERP_CNT_W-1:0] fifo_count                          [NUM_CH];

  sdm_symbol_sched #(
      .OUT_OFFSET(OUT_OFFSET),
      .LATENCY   (LATENCY)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_active       (active),
      .i_add          (add),
      .i_hold         (hold),
      .o_busy         (busy),
      .i_pair_ready   (pair_ready),
      .o_pop_valid    (pop_valid),
      .o_pop_ch       (pop_ch),
      .i_pair_valid   (pair_valid),
      .i_pair_ch      (pair_ch),
      .i_mid          (mid),
      .i_ontime       (ontime),
      .i_fifo_free    (fifo_free),
      .i_restart_valid(restart_valid),
      .i_restart_ch   (restart_ch),
      .i_restart_full (restart_full),
      .i_parity_valid (parity_valid),
      .i_parity_ch    (parity_ch),
      .o_job_valid    (job_valid),
      .o_job          (job)
  );

  sdm_interp_fifo u_fifo (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_flush     (add | remove),
      .i_wr_valid  (wr_valid),
      .i_wr_ch     (wr_ch),
      .i_wr_data   (wr_data),
      .o_count     (fifo_count),
      .o_pair_ready(pair_ready),
      .i_pop_valid (pop_valid),
      .i_pop_ch    (pop_ch),
      .o_pair_valid(pair_valid),
      .o_pair_ch   (pair_ch),
      .o_mid       (mid),
      .o_ontime    (ontime)
  );

  // REFERENCE STATE
  typedef struct {
    t2_sample_t mid;
    t2_sample_t ontime;
  } pair_t;

  typedef struct {
    int cycle;
    int ch;
  } arrival_t;

  int errors = 0;

  // register stand-in
  bit hold_m[NUM_CH];
  int hold_start[NUM_CH];
  bit active_m[NUM_CH];
  bit prev_active[NUM_CH];
  bit prev_hold[NUM_CH];
  bit prev_add[NUM_CH];

  // sample side stand-in
  int owed[NUM_CH];
  int rate[NUM_CH];  // words per 65536 cycles
  int words[NUM_CH];  // written and not popped
  int next_count[NUM_CH];
  int epoch[NUM_CH];
  t2_sample_t mid_word[NUM_CH];
  bit restart_pend[NUM_CH];
  int restart_at[NUM_CH];
  bit stopping = 0;

  // expected jobs
  pair_t expected[NUM_CH][$];
  int popped[NUM_CH];  // pops waiting for their job
  bit reinit_next[NUM_CH];
  bit reinit_queue[NUM_CH][$];
  bit landing[NUM_CH];
  bit had_job[NUM_CH];
  int last_job[NUM_CH];
  int last_icount[NUM_CH];
  int busy_until[NUM_CH];

  // output stand-in
  arrival_t arrivals[$];
  int push_at[$];
  int out_count = 0;
  int inflight = 0;
  int held_back[NUM_CH];
  int drain_per_mille = 1000;
  int credit_peak = 0;
  bit strict_credit = 0;  // every slot with room must issue
  int sum_before = 0;
  bit slot_checked = 0;
  bit slot_issue = 0;

  // statistics
  int jobs = 0;
  int jobs_of[NUM_CH];
  int min_gap[NUM_CH];
  int max_gap[NUM_CH];
  int reinit_jobs = 0;
  int landings = 0;
  int flagged_plain = 0;
  int applies = 0;
  int commands = 0;
  int count_from = 0;  // first cycle of the measured window
  int arm_at = -1;  // parity report timed to a flagged pair's arrival
  int arm_ch = 0;
  int arrival_arms = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 10) $display("FAIL: cycle %0d: %s", cycle, text);
  endfunction

  // CHANNEL EVENTS
  task automatic clear_channel(int ch);
    epoch[ch]++;
    next_count[ch] = 0;
    words[ch] = 0;
    expected[ch].delete();
    restart_pend[ch] = 0;
    landing[ch] = 0;
    had_job[ch] = 0;
    held_back[ch] = 0;
  endtask

  task automatic set_backlog(int first, int last);
    for (int ch = first; ch <= last; ch++) begin
      hold_m[ch] = 1'b1;
      hold_start[ch] = cycle + 1;
      rate[ch] = -1;
    end
  endtask

  // ONE CYCLE OF THE REFERENCE
  // Runs at the clock edge that ends cycle t. Everything read here holds the
  // value of cycle t, and the nonblocking writes drive cycle t + 1.
  always @(posedge clk) begin
    if (rst_n) begin
      logic [NUM_CH-1:0] add_next;
      logic [NUM_CH-1:0] remove_next;
      logic [NUM_CH-1:0] hold_next;
      int                sum;
      int                pick;
      int                best;

      cycle <= cycle + 1;

      // Pops
      if (pop_valid) begin
        int ch;
        ch = pop_ch;
        if (!prev_active[ch] || prev_hold[ch] || prev_add[ch]) begin
          fail($sformatf("ch %0d granted while inactive, held or added", ch));
        end
        if (expected[ch].size() <= popped[ch]) fail($sformatf("ch %0d popped without a pair", ch));
        if (expected[ch].size() > popped[ch] && expected[ch][popped[ch]].mid.restart &&
            !landing[ch] && arm_at < 0 && !stopping && $urandom_range(
                1
            ) == 0) begin
          arm_at = cycle + 4;
          arm_ch = ch;
          arrival_arms++;
        end
        popped[ch]++;
        words[ch] -= 2;
        reinit_queue[ch].push_back(reinit_next[ch]);
        reinit_next[ch] = 0;
        inflight++;
      end

      // Jobs
      if (job_valid) begin
        int    ch;
        pair_t want;
        bit    want_reinit;
        ch = job.ch;
        if (cycle % 2 != 0) fail("job on phase 1");
        if (popped[ch] == 0 || expected[ch].size() == 0) begin
          fail($sformatf("ch %0d job without a pop", ch));
        end else begin
          popped[ch]--;
          want = expected[ch].pop_front();
          want_reinit = reinit_queue[ch].pop_front();
          if (job.mid !== want.mid || job.ontime !== want.ontime) begin
            fail($sformatf(
                 "ch %0d pair %h %h, expected %h %h", ch, job.mid, job.ontime, want.mid, want.ontime
                 ));
          end
          if (job.icount !== want.mid.i[ICOUNT_W-1:0]) begin
            fail($sformatf(
                 "ch %0d icount %0d, expected %0d", ch, job.icount, want.mid.i[ICOUNT_W-1:0]));
          end
          if (want.mid.restart) begin
            if (landing[ch]) landings++;
            else flagged_plain++;
            want_reinit = want_reinit || landing[ch];
            landing[ch] = 0;
          end
          if (job.reinit !== want_reinit) begin
            fail($sformatf("ch %0d reinit %0b, expected %0b", ch, job.reinit, want_reinit));
          end
          if (job.reinit) reinit_jobs++;
        end
        if (had_job[ch]) begin
          int gap;
          gap = cycle - last_job[ch];
          if (gap < SYMBOL_SPACING) fail($sformatf("ch %0d jobs %0d cycles apart", ch, gap));
          if (cycle >= count_from) begin
            if (gap < min_gap[ch]) min_gap[ch] = gap;
            if (gap > max_gap[ch]) max_gap[ch] = gap;
          end
        end
        if (cycle >= count_from) begin
          jobs++;
          jobs_of[ch]++;
        end
        had_job[ch] = 1;
        last_job[ch] = cycle;
        last_icount[ch] = job.icount;
        busy_until[ch] = cycle + LATENCY;
        arrivals.push_back('{cycle: cycle + OUT_OFFSET, ch: ch});
      end

      // Full restarts and parity errors arm the landing from the cycle after
      if (restart_valid && restart_full && active[restart_ch]) landing[restart_ch] = 1;
      if (parity_valid && active[parity_ch]) landing[parity_ch] = 1;

      // Output stand-in: every job in flight, every record waiting to be
      // pushed and every record in the FIFO must fit
      sum = inflight + out_count + push_at.size();
      if (sum > OUT_FIFO_DEPTH) fail($sformatf("%0d records for %0d places", sum, OUT_FIFO_DEPTH));
      if (sum > credit_peak) credit_peak = sum;

      // With a backlog on every channel, a slot issues exactly when the
      // cycle before it had room
      if (slot_checked && pop_valid !== slot_issue) begin
        fail($sformatf(
             "slot issue %0b with %0d of %0d places taken before it",
             pop_valid,
             sum_before,
             OUT_FIFO_DEPTH
             ));
      end
      slot_checked = strict_credit && cycle % 2 == 0;
      slot_issue   = sum_before < OUT_FIFO_DEPTH;
      sum_before   = sum;
      while (arrivals.size() > 0 && arrivals[0].cycle == cycle) begin
        arrival_t arrival;
        arrival = arrivals.pop_front();
        inflight--;
        if (held_back[arrival.ch] < holdback) held_back[arrival.ch]++;
        else push_at.push_back(cycle + 2);
      end
      if (arrivals.size() > 0 && arrivals[0].cycle < cycle) fail("arrival missed");
      if (out_count > 0 && $urandom_range(999) < drain_per_mille) out_count--;
      while (push_at.size() > 0 && push_at[0] <= cycle + 1) begin
        void'(push_at.pop_front());
        out_count++;
      end
      fifo_free <= FREE_W'(OUT_FIFO_DEPTH - out_count - push_at.size());

      // Register stand-in: copy when held and not busy
      add_next = '0;
      remove_next = '0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        prev_active[ch] = active[ch];
        prev_hold[ch] = hold[ch];
        prev_add[ch] = add[ch];
        if (hold[ch] && !busy[ch]) begin
          if (popped[ch] != 0 || cycle <= busy_until[ch]) begin
            fail($sformatf("ch %0d copied with a job in flight", ch));
          end
          if (cycle - hold_start[ch] > HOLD_WAIT_LIMIT) begin
            fail($sformatf("ch %0d apply waited %0d cycles", ch, cycle - hold_start[ch]));
          end
          applies++;
          hold_m[ch] = 0;
          if (rate[ch] < 0) begin
            // backlog set-up, always an add
            add_next[ch] = 1;
            active_m[ch] = 1;
            owed[ch] = FULL;
            clear_channel(ch);
            reinit_next[ch] = 1;
          end else begin
            pick = $urandom_range(99);
            if (active_m[ch] && pick < 40) begin
              remove_next[ch] = 1;
              active_m[ch] = 0;
              clear_channel(ch);
            end else if (pick < 75 && !stopping) begin
              add_next[ch] = 1;
              active_m[ch] = 1;
              clear_channel(ch);
              reinit_next[ch] = 1;
            end
          end
        end else if (hold[ch] && busy[ch] && cycle - hold_start[ch] > HOLD_WAIT_LIMIT) begin
          fail($sformatf("ch %0d busy for too long", ch));
          hold_m[ch] = 0;
        end
      end
      if (!stopping && $urandom_range(999) < apply_per_mille) begin
        pick = $urandom_range(NUM_CH - 1);
        if (!hold_m[pick] && !add_next[pick] && !remove_next[pick]) begin
          hold_m[pick] = 1;
          hold_start[pick] = cycle + 1;
        end
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        hold_next[ch] = hold_m[ch];
        active[ch] <= active_m[ch];
      end
      hold <= hold_next;
      add <= add_next;
      remove <= remove_next;

      // Recovery stand-in: restart commands and parity reports
      restart_valid <= 1'b0;
      parity_valid <= 1'b0;
      if (arm_at == cycle + 1) begin
        parity_valid <= 1'b1;
        parity_ch <= CH_W'(arm_ch);
        arm_at = -1;
      end else if (!stopping && $urandom_range(999) < command_per_mille) begin
        pick = $urandom_range(NUM_CH - 1);
        if (active_m[pick] && !hold_next[pick] && !add_next[pick] && had_job[pick]) begin
          int kind;
          kind = $urandom_range(3);
          commands++;
          if (kind != 3) begin
            restart_valid <= 1'b1;
            restart_ch <= CH_W'(pick);
            restart_full <= kind != 0;
            if (!restart_pend[pick]) begin
              restart_pend[pick] = 1;
              restart_at[pick]   = (last_icount[pick] + 16) % 256;
            end
          end
          if (kind >= 2) begin
            parity_valid <= 1'b1;
            parity_ch <= CH_W'(pick);
          end
        end
      end

      // Sample side stand-in: one T/2 word per cycle at most, to the channel
      // with the fewest words
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (rate[ch] > 0 && !stopping && $urandom_range(65535) < rate[ch] && owed[ch] < 64) begin
          owed[ch]++;
        end
      end
      best = -1;
      for (int step = 0; step < NUM_CH; step++) begin
        int ch;
        ch = (cycle + step) % NUM_CH;
        if (active_m[ch] && !hold_next[ch] && !add_next[ch] && !remove_next[ch] &&
            words[ch] < INTERP_DEPTH && (owed[ch] > 0 || next_count[ch] % 2 == 1)) begin
          if (best < 0 || words[ch] < words[best]) best = ch;
        end
      end
      wr_valid <= 1'b0;
      if (best >= 0) begin
        t2_sample_t word;
        word = '0;
        word.tsnap = TSNAP_W'($urandom());
        word.timing_lock = 1'($urandom());
        word.sparity = $urandom_range(31) == 0;
        word.los = $urandom_range(31) == 0;
        word.gap = $urandom_range(31) == 0;
        word.ontime = next_count[best] % 2 == 1;
        word.i = {8'(epoch[best]), 8'(next_count[best])};
        word.q = {CH_W'(best), 11'($urandom())};
        if (restart_pend[best] && restart_at[best] == next_count[best]) begin
          word.restart = 1'b1;
          restart_pend[best] = 0;
        end
        if (word.ontime) expected[best].push_back('{mid: mid_word[best], ontime: word});
        else mid_word[best] = word;
        if (owed[best] > 0 && owed[best] < FULL) owed[best]--;
        words[best]++;
        next_count[best] = (next_count[best] + 1) % 256;
        wr_valid <= 1'b1;
        wr_ch <= CH_W'(best);
        wr_data <= word;
      end
    end
  end

  // SCENARIOS
  task automatic run_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_drained();
    int limit;
    limit = cycle + DRAIN_LIMIT;
    stopping = 1;
    for (int ch = 0; ch < NUM_CH; ch++) owed[ch] = 0;
    drain_per_mille = 500;
    forever begin
      bit done;
      @(posedge clk);
      done = out_count == 0 && push_at.size() == 0 && inflight == 0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (hold_m[ch] || expected[ch].size() != 0 || popped[ch] != 0) done = 0;
      end
      if (done) break;
      if (cycle > limit) begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (expected[ch].size() != 0 || hold_m[ch]) begin
            fail($sformatf(
                 "ch %0d not drained: %0d pairs, hold %0b, active %0b",
                 ch,
                 expected[ch].size(),
                 hold_m[ch],
                 active_m[ch]
                 ));
          end
        end
        break;
      end
    end
  endtask

  task automatic start_window();
    count_from = cycle + 1;
    jobs = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      jobs_of[ch] = 0;
      min_gap[ch] = 1 << 30;
      max_gap[ch] = 0;
    end
  endtask

  task automatic random_rates();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      case ($urandom_range(
          4
      ))
        0: rate[ch] = 0;
        1: rate[ch] = 65536 / 300;
        2: rate[ch] = 65536 / 82;
        3: rate[ch] = 65536 / 41;
        default: begin
          rate[ch] = 65536 / 41;
          owed[ch] = 64;
        end
      endcase
    end
  endtask

  task automatic scenario_random();
    int period;
    holdback = 3;
    apply_per_mille = 4;
    command_per_mille = 6;
    random_rates();
    for (int ch = 0; ch < NUM_CH; ch++) if ($urandom_range(3) != 0) hold_m[ch] = 1;
    for (int ch = 0; ch < NUM_CH; ch++) hold_start[ch] = 0;
    start_window();
    while (cycle < max_cycles) begin
      period = 2000 + $urandom_range(6000);
      case ($urandom_range(
          5
      ))
        0: drain_per_mille = 0;
        1: drain_per_mille = 20;
        2: drain_per_mille = 200;
        default: drain_per_mille = 1000;
      endcase
      if ($urandom_range(2) == 0) random_rates();
      run_cycles(period);
    end
    wait_drained();
    $display("random: %0d jobs, %0d applies, %0d commands, %0d reinit jobs, %0d landings,", jobs,
             applies, commands, reinit_jobs, landings);
    $display("        %0d flagged pairs without a landing, credit peak %0d of %0d", flagged_plain,
             credit_peak, OUT_FIFO_DEPTH);
    $display("        %0d parity reports in the arrival cycle of a flagged pair", arrival_arms);
    if (landings == 0 || flagged_plain == 0 || reinit_jobs <= landings || arrival_arms == 0) begin
      fail("restarts not covered");
    end
    if (credit_peak != OUT_FIFO_DEPTH) fail("the output FIFO never filled");
  endtask

  task automatic scenario_ceiling();
    holdback = 0;
    apply_per_mille = 0;
    command_per_mille = 0;
    set_backlog(5, 5);
    run_cycles(500);
    start_window();
    run_cycles(20000);
    $display("ceiling alone: %0d jobs, gaps %0d to %0d cycles", jobs_of[5], min_gap[5], max_gap[5]);
    if (min_gap[5] != SYMBOL_SPACING || max_gap[5] != SYMBOL_SPACING)
      fail("alone, not every 48 cycles");
    if (jobs_of[5] < 20000 / SYMBOL_SPACING - 1) fail("alone, too few jobs");

    // 24 channels fill every slot at the ceiling
    set_backlog(6, 28);
    run_cycles(2000);
    start_window();
    run_cycles(24000);
    for (int ch = 5; ch <= 28; ch++) begin
      if (min_gap[ch] != SYMBOL_SPACING || max_gap[ch] != SYMBOL_SPACING) begin
        fail($sformatf("24 channels, ch %0d gaps %0d to %0d", ch, min_gap[ch], max_gap[ch]));
      end
    end
    $display("ceiling with 24 channels: %0d jobs in 24000 cycles", jobs);
    wait_drained();
  endtask

  task automatic scenario_fair();
    int least;
    int most;
    holdback = 0;
    apply_per_mille = 0;
    command_per_mille = 0;
    set_backlog(0, NUM_CH - 1);
    run_cycles(3000);
    start_window();
    run_cycles(32000);
    least = 1 << 30;
    most  = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (jobs_of[ch] < least) least = jobs_of[ch];
      if (jobs_of[ch] > most) most = jobs_of[ch];
    end
    $display("fair: %0d jobs in 32000 cycles, %0d to %0d per channel", jobs, least, most);
    if (most - least > 1) fail("unfair share");
    if (jobs < 32000 / 2 - 1) fail("idle slots with every channel backlogged");
    wait_drained();
  endtask

  task automatic scenario_credit();
    holdback = 0;
    apply_per_mille = 0;
    command_per_mille = 0;
    set_backlog(0, NUM_CH - 1);
    run_cycles(3000);
    start_window();
    drain_per_mille = 25;
    strict_credit   = 1;
    run_cycles(40000);
    strict_credit = 0;
    $display("credit: %0d jobs in 40000 cycles at a drain of 25 per 1000, peak %0d of %0d", jobs,
             credit_peak, OUT_FIFO_DEPTH);
    if (credit_peak != OUT_FIFO_DEPTH) fail("credits never limited issue");
    if (jobs < 40000 * 25 / 1000 * 9 / 10) fail("issue fell well below the drain rate");
    wait_drained();
  endtask

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 300000;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 2 * max_cycles + 400000;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      hold_m[ch] = 0;
      active_m[ch] = 0;
      owed[ch] = 0;
      rate[ch] = 0;
      words[ch] = 0;
      next_count[ch] = 0;
      epoch[ch] = $urandom_range(255);
      restart_pend[ch] = 0;
      popped[ch] = 0;
      reinit_next[ch] = 0;
      landing[ch] = 0;
      had_job[ch] = 0;
      busy_until[ch] = -1;
      held_back[ch] = 0;
      prev_active[ch] = 0;
      prev_hold[ch] = 0;
      prev_add[ch] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (scenario)
      "random": scenario_random();
      "ceiling": scenario_ceiling();
      "fair": scenario_fair();
      "credit": scenario_credit();
      default: fail({"unknown scenario ", scenario});
    endcase

    if (errors == 0) begin
      $display("PASS tb_symsched %s", scenario);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_symsched %s: %0d errors", scenario, errors);
    end
  end

  // Cycle watchdog
  initial begin
    #1;
    wait (rst_n);
    wait (cycle >= watchdog);
    $fatal(1, "FAIL tb_symsched: watchdog at cycle %0d", cycle);
  end

endmodule
