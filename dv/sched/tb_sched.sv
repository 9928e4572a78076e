// Testbench of the sample scheduler, the timing NCO and the interpolant FIFOs.
module tb_sched;

  import sdm_pkg::*;
  import sdm_sched_pkg::*;

  // SETTINGS
  localparam int WRITE_LATENCY = 30;  // job to T/2 write in the stand-in
  localparam longint ONE = 64'sd1 <<< TNCO_FRAC_W;
  localparam real CLOCK_MHZ = 575.0;

  string  scenario;
  int     seed;
  int     loop_latency;  // job to loop output in the stand-in
  int     pop_spacing;  // symbol-side cycles between pops of one channel
  int     pause_percent;  // symbol-side random pauses
  int     loop_range;  // loop outputs are drawn from +-loop_range
  longint max_cycles;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT SIGNALS
  logic         [      NUM_CH-1:0] active = '0;
  logic         [      NUM_CH-1:0] add = '0;
  logic         [      NUM_CH-1:0] hold = '0;
  logic         [      NUM_CH-1:0] flush = '0;
  rate_plan_e                      rate_plan            [NUM_CH];
  logic         [      TNCO_W-1:0] nco_inc              [NUM_CH];
  logic         [      NUM_CH-1:0] busy;
  logic         [      NUM_CH-1:0] nonempty;
  logic         [      NUM_CH-1:0] backlog;
  logic                            axis_valid = 1'b0;
  logic                            axis_ready;
  logic         [            31:0] axis_data = '0;
  logic         [        CH_W-1:0] axis_user = '0;
  logic                            word_valid;
  ingest_word_t                    word_out;
  logic                            word_par_err;
  logic         [      NUM_CH-1:0] overflow_evt;
  logic         [      NUM_CH-1:0] los_status;
  logic         [      NUM_CH-1:0] los_evt;
  logic                            pop_valid;
  logic         [        CH_W-1:0] pop_ch;
  logic                            job_valid;
  sample_job_t                     job;
  logic                            loop_valid = 1'b0;
  timing_loop_t                    loop = '0;
  logic                            restart_valid = 1'b0;
  sample_cmd_t                     restart = '0;
  logic                            t2_valid = 1'b0;
  logic         [        CH_W-1:0] t2_ch = '0;
  t2_sample_t                      t2_data = '0;
  logic         [INTERP_CNT_W-1:0] fifo_count           [NUM_CH];
  logic         [      NUM_CH-1:0] pair_ready;
  logic                            fifo_pop = 1'b0;
  logic         [        CH_W-1:0] fifo_pop_ch = '0;
  logic                            pair_valid;
  logic         [        CH_W-1:0] pair_ch;
  t2_sample_t                      pair_mid;
  t2_sample_t                      pair_ontime;

  sdm_ingest u_ingest (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_s_axis_tvalid(axis_valid),
      .o_s_axis_tready(axis_ready),
      .i_s_axis_tdata (axis_data),
      .i_s_axis_tuser (axis_user),
      .i_active       (active),
      .i_flush        (flush),
      .i_los_power    ('0),
      .i_los_timeout  ('0),
      .o_nonempty     (nonempty),
      .o_backlog      (backlog),
      .i_pop_valid    (pop_valid),
      .i_pop_ch       (pop_ch),
      .o_word_valid   (word_valid),
      .o_word         (word_out),
      .o_word_par_err (word_par_err),
      .o_overflow_evt (overflow_evt),
      .o_los_status   (los_status),
      .o_los_evt      (los_evt)
  );

  sdm_sample_sched u_sched (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_active       (active),
      .i_rate_plan    (rate_plan),
      .i_nco_inc      (nco_inc),
      .i_add          (add),
      .i_hold         (hold),
      .o_busy         (busy),
      .i_nonempty     (nonempty),
      .i_backlog      (backlog),
      .o_pop_valid    (pop_valid),
      .o_pop_ch       (pop_ch),
      .o_job_valid    (job_valid),
      .o_job          (job),
      .i_loop_valid   (loop_valid),
      .i_loop         (loop),
      .i_cmd_valid    (restart_valid),
      .i_cmd          (restart),
      .i_t2_valid     (t2_valid),
      .i_t2_ch        (t2_ch),
      .i_fifo_count   (fifo_count)
  );

  sdm_interp_fifo u_fifo (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_flush     (flush),
      .i_wr_valid  (t2_valid),
      .i_wr_ch     (t2_ch),
      .i_wr_data   (t2_data),
      .o_count     (fifo_count),
      .o_pair_ready(pair_ready),
      .i_pop_valid (fifo_pop),
      .i_pop_ch    (fifo_pop_ch),
      .o_pair_valid(pair_valid),
      .o_pair_ch   (pair_ch),
      .o_mid       (pair_mid),
      .o_ontime    (pair_ontime)
  );

  // ERRORS
  int errors = 0;

  function automatic void fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  int arrivals[$];  // channels waiting for the input bus

  // SAMPLE TAGS
  // I carries the sample number of the channel, Q the channel and its epoch,
  // so a word that leaves the wrong FIFO, or one of an earlier occupant, shows.
  int epoch[NUM_CH];

  function automatic adc_sample_t make_sample(input int ch);
    adc_sample_t sample;
    sample.i = ADC_W'(sent[ch]);
    sample.q = ADC_W'({epoch[ch][6:0], ch[4:0]});
    return sample;
  endfunction

  // INGEST SCOREBOARD
  // Samples of a channel are numbered from zero. Every number sent after the
  // add must come out in order, except those dropped at a full FIFO, which
  // the overflow events count and the gap mark on the next word shows.
  int sent[NUM_CH];
  int dropped[NUM_CH];  // overflow events since add
  int skipped[NUM_CH];  // numbers missing in the word order
  int next_word[NUM_CH];

  task automatic send_sample(input int ch);
    axis_valid <= 1'b1;
    axis_user  <= CH_W'(ch);
    axis_data  <= {4'h0, make_sample(ch).q, 4'h0, make_sample(ch).i};
    sent[ch]++;
  endtask

  // REFERENCE TIMING NCO, ONE STATE PER CHANNEL
  typedef struct {
    longint p;
    bit owe;
    bit t4;
    int t2_count;
    bit half;
    int job;  // jobs since add
    int boundary;  // first job whose loop outputs count
    longint in_force;
    longint loop_value[$];
    int loop_job[$];
    bit restart_pending;  // the pending slot holds a restart
    int restart_count;
    bit track_pending;  // the pending slot holds a tracking change
    bit track_kind;  // 1 track on, 0 track off
    int track_count;
    bit track;  // the tracking bit
  } ref_t;

  ref_t model[NUM_CH];

  function automatic void ref_add(input int ch);
    model[ch].p = -ONE;
    model[ch].owe = 0;
    model[ch].t4 = 0;
    model[ch].t2_count = 0;
    model[ch].half = 0;
    model[ch].job = 0;
    model[ch].boundary = 0;
    model[ch].in_force = 0;
    model[ch].loop_value.delete();
    model[ch].loop_job.delete();
    model[ch].restart_pending = 0;
    model[ch].track_pending = 0;
    model[ch].track = 0;
  endfunction

  // Pending slot rules of the sample scheduler section, for a command taken now
  int cmd_overridden = 0;  // tracking changes dropped by a restart
  int cmd_replaced = 0;  // tracking changes replaced by a newer one
  int cmd_ignored = 0;  // tracking changes ignored under a pending restart
  int track_landed[NUM_CH];

  function automatic void ref_command(input int ch, input sample_cmd_e kind, input int count);
    if (kind == CMD_RESTART) begin
      if (model[ch].restart_pending) return;
      if (model[ch].track_pending) cmd_overridden++;
      model[ch].track_pending = 0;
      model[ch].restart_pending = 1;
      model[ch].restart_count = count & 8'hFF;
    end else if (model[ch].restart_pending) begin
      cmd_ignored++;
    end else begin
      if (model[ch].track_pending) cmd_replaced++;
      model[ch].track_pending = 1;
      model[ch].track_kind = kind == CMD_TRACK_ON;
      model[ch].track_count = count & 8'hFF;
    end
  endfunction

  // Deterministic loop output of a job, so runs alone and under load can be compared
  function automatic longint loop_output(input int ch, input int job_number);
    int unsigned hash;
    hash = (ch * 32'd7919 + job_number * 32'd104729 + epoch[ch] * 32'd131) * 32'd2654435761;
    hash = hash ^ (hash >> 15);
    return longint'(hash % (2 * loop_range + 1)) - loop_range;
  endfunction

  // Expected step of one job, which also advances the model
  typedef struct {
    nco_step_t step;
    bit repeat_job;
    bit reinit;
    bit restart;
    bit track;
    bit first_ontime;
    bit t2;
    int t2_count;
    longint loop_value;  // returned when the T/2 is on-time
  } expect_t;

  function automatic expect_t ref_step(input int ch);
    expect_t result;
    longint inc;
    int fn;
    int taken;
    longint mu[2];
    int base[2];

    result = '{default: 0};
    result.repeat_job = model[ch].owe;
    result.reinit = model[ch].job == 0;

    // Loop output in force, the newest from jobs up to this one minus 3
    while (model[ch].loop_job.size() > 0 && model[ch].loop_job[0] <= model[ch].job - 3) begin
      model[ch].in_force = model[ch].loop_value[0];
      void'(model[ch].loop_job.pop_front());
      void'(model[ch].loop_value.pop_front());
    end
    inc = longint'(nco_inc[ch]) + model[ch].in_force;
    if (inc < 0) inc = 0;
    if (inc > 64'hFFFF_FFFF) inc = 64'hFFFF_FFFF;

    if (model[ch].owe) fn = 0;
    else if (rate_plan[ch] == RATE_UP2) fn = 2;
    else if (rate_plan[ch] == RATE_DOWN2) fn = model[ch].half ? 1 : 0;
    else fn = 1;

    model[ch].p -= fn * ONE;
    taken = 0;
    while (model[ch].p < -ONE && taken < 2) begin
      mu[taken]   = (model[ch].p & (ONE - 1)) >> (TNCO_FRAC_W - MU_W);
      base[taken] = -int'(model[ch].p >>> TNCO_FRAC_W);
      model[ch].p += inc;
      taken++;
    end
    model[ch].owe = model[ch].p < -ONE;

    result.step = '0;
    result.step.farrow_new = 2'(fn);
    result.step.t4_phase = model[ch].t4;
    result.step.owed = 2'(taken);
    if (taken > 0) begin
      result.step.mu0   = MU_W'(mu[0]);
      result.step.base0 = 2'(base[0] - 2);
    end
    if (taken > 1) begin
      result.step.mu1   = MU_W'(mu[1]);
      result.step.base1 = 2'(base[1] - 2);
    end

    result.first_ontime = model[ch].t2_count[0];
    result.t2 = taken == 2 || (taken == 1 && model[ch].t4);
    result.t2_count = model[ch].t2_count;
    model[ch].t4 = model[ch].t4 ^ taken[0];

    if (!result.repeat_job) model[ch].half = !model[ch].half;

    if (result.t2 && result.first_ontime) begin
      result.loop_value = loop_output(ch, model[ch].job);
      model[ch].loop_job.push_back(model[ch].job);
      model[ch].loop_value.push_back(result.loop_value);
    end

    if (result.t2 && model[ch].restart_pending &&
        model[ch].restart_count == (model[ch].t2_count & 8'hFF)) begin
      result.restart = 1;
      result.reinit = 1;
      model[ch].restart_pending = 0;
      model[ch].p = -ONE;
      model[ch].owe = 0;
      model[ch].half = !result.repeat_job;
      model[ch].in_force = 0;
      model[ch].boundary = model[ch].job;
      while (model[ch].loop_job.size() > 0 && model[ch].loop_job[0] < model[ch].boundary) begin
        void'(model[ch].loop_job.pop_front());
        void'(model[ch].loop_value.pop_front());
      end
      model[ch].track = 0;
    end

    // A tracking change lands at the job that produces its count
    if (result.t2 && model[ch].track_pending &&
        model[ch].track_count == (model[ch].t2_count & 8'hFF)) begin
      model[ch].track_pending = 0;
      model[ch].track = model[ch].track_kind;
      track_landed[ch]++;
    end
    result.track = model[ch].track;

    if (result.t2) model[ch].t2_count++;
    model[ch].job++;
    return result;
  endfunction

  // STAND-IN FOR THE AGC AND TIMING UNITS
  typedef struct {
    longint due;
    int ch;
    t2_sample_t data;
  } write_t;

  typedef struct {
    longint due;
    timing_loop_t value;
  } loop_t;

  write_t write_queue[$];
  loop_t loop_queue[$];
  longint last_job_cycle[NUM_CH];
  longint first_job_cycle[NUM_CH];
  int jobs_seen[NUM_CH];
  int repeats_seen[NUM_CH];
  int restarts_seen[NUM_CH];
  int words_seen[NUM_CH];
  int t2_written[NUM_CH];
  int gaps_seen[NUM_CH];

  // Signature of every step of a channel, for the alone and loaded comparison
  bit record_on[NUM_CH];
  longint record[NUM_CH][$];

  task automatic check_job(input sample_job_t seen, input ingest_word_t word, input bit has_word);
    int ch;
    expect_t expected;
    ch = seen.ch;

    if (!active[ch]) fail($sformatf("job of inactive channel %0d", ch));
    if (jobs_seen[ch] > 0 && cycle - last_job_cycle[ch] < SAMPLE_SPACING) begin
      fail($sformatf("channel %0d jobs %0d cycles apart", ch, cycle - last_job_cycle[ch]));
    end
    last_job_cycle[ch] = cycle;
    if (jobs_seen[ch] == 0) first_job_cycle[ch] = cycle;
    jobs_seen[ch]++;

    expected = ref_step(ch);
    if (seen.repeat_job) repeats_seen[ch]++;
    if (seen.restart) restarts_seen[ch]++;

    if (seen.nco !== expected.step || seen.repeat_job !== expected.repeat_job ||
        seen.reinit !== expected.reinit || seen.restart !== expected.restart ||
        seen.track !== expected.track ||
        seen.first_ontime !== expected.first_ontime || seen.seq !== SEQ_W'(model[ch].job - 1)) begin
      fail($sformatf(
           "channel %0d job %0d: got nco %h rep %b reinit %b restart %b track %b ontime %b seq %0d, expected nco %h rep %b reinit %b restart %b track %b ontime %b",
           ch,
           model[ch].job - 1,
           seen.nco,
           seen.repeat_job,
           seen.reinit,
           seen.restart,
           seen.track,
           seen.first_ontime,
           seen.seq,
           expected.step,
           expected.repeat_job,
           expected.reinit,
           expected.restart,
           expected.track,
           expected.first_ontime
           ));
    end

    if (record_on[ch]) begin
      record[ch].push_back(
          {seen.nco, seen.repeat_job, seen.reinit, seen.restart, seen.track, seen.first_ontime, seen.seq});
    end

    // Ingest word, exactly the next one of the channel
    if (seen.repeat_job) begin
      if (has_word) fail($sformatf("channel %0d repeat job popped a word", ch));
    end else if (!has_word) begin
      fail($sformatf("channel %0d job without its word", ch));
    end else begin
      int missing;
      missing = (int'(word.sample.i) - next_word[ch]) & (2 ** ADC_W - 1);
      if (word.sample.q !== ADC_W'({epoch[ch][6:0], ch[4:0]})) begin
        fail($sformatf("channel %0d word %h of another channel or occupant", ch, word.sample));
      end else if (missing > dropped[ch] - skipped[ch]) begin
        fail($sformatf(
             "channel %0d word %0d, expected %0d", ch, word.sample.i, next_word[ch] % 2 ** ADC_W));
      end else if (word.gap !== (missing != 0)) begin
        fail(
            $sformatf(
            "channel %0d word %0d gap mark %b after %0d drops", ch, word.sample.i, word.gap, missing
            ));
      end
      if (word.los) fail($sformatf("channel %0d word with LOS", ch));
      skipped[ch] += missing;
      next_word[ch] += missing + 1;
      words_seen[ch]++;
      if (word.gap) gaps_seen[ch]++;
    end

    // Stand-in output
    if (expected.t2) begin
      write_t write;
      write.due = cycle + WRITE_LATENCY - 1;
      write.ch = ch;
      write.data = '0;
      write.data.i = DATA_W'(expected.t2_count);
      write.data.q = DATA_W'({epoch[ch][10:0], ch[4:0]});
      write.data.ontime = seen.first_ontime;
      write.data.restart = seen.restart;
      write.data.gap = has_word && word.gap;
      write_queue.push_back(write);
      if (seen.first_ontime) begin
        loop_t item;
        item.due = cycle + loop_latency - 1;
        item.value.value = TLOOP_W'(expected.loop_value);
        item.value.seq = seen.seq;
        item.value.ch = seen.ch;
        loop_queue.push_back(item);
      end
    end
  endtask

  // SYMBOL-SIDE POPPER
  typedef struct {
    int ch;
    int count;
    int epoch;
  } pair_expect_t;

  pair_expect_t pair_queue[$];
  int pairs_popped[NUM_CH];  // since add
  longint last_pop_cycle[NUM_CH];
  longint last_any_pop = 0;
  int rr_next = 0;
  int restart_at[NUM_CH];  // pair count that sends a restart, -1 for none
  int restart_named[NUM_CH][$];  // named T/2 counts of restarts sent
  int restart_flags[NUM_CH];
  int restarts_sent[NUM_CH];
  int restart_every;  // random scenario: mean pairs between restarts, 0 for none
  bit restart_echo[NUM_CH];
  int echoes_sent = 0;
  sample_cmd_e track_plan[NUM_CH][int];  // commands of the track scenario, by pair

  task automatic popper();
    int pick;
    fifo_pop <= 1'b0;
    if (cycle - last_any_pop < 2) return;
    if ($urandom_range(99) < pause_percent) return;
    pick = -1;
    for (int offset = 0; offset < NUM_CH; offset++) begin
      int ch;
      ch = (rr_next + offset) % NUM_CH;
      if (pair_ready[ch] && active[ch] && !hold[ch] && !flush[ch] &&
          cycle - last_pop_cycle[ch] >= pop_spacing) begin
        pick = ch;
        break;
      end
    end
    if (pick < 0) return;
    rr_next = (pick + 1) % NUM_CH;
    fifo_pop <= 1'b1;
    fifo_pop_ch <= CH_W'(pick);
    last_pop_cycle[pick] = cycle;
    last_any_pop = cycle;
    pair_queue.push_back('{ch: pick, count: 2 * pairs_popped[pick], epoch: epoch[pick]});

    // Restart named at the pair being processed plus 16
    if (track_plan[pick].exists(pairs_popped[pick])) begin
      sample_cmd_e kind;
      kind = track_plan[pick][pairs_popped[pick]];
      restart_valid <= 1'b1;
      restart.kind <= kind;
      restart.ch <= CH_W'(pick);
      restart.count <= ICOUNT_W'(2 * pairs_popped[pick] + 16);
      if (kind == CMD_RESTART && !model[pick].restart_pending) begin
        restart_named[pick].push_back(2 * pairs_popped[pick] + 16);
        restarts_sent[pick]++;
      end
      ref_command(pick, kind, 2 * pairs_popped[pick] + 16);
    end else if (pairs_popped[pick] == restart_at[pick]) begin
      restart_valid <= 1'b1;
      restart.kind <= CMD_RESTART;
      restart.ch <= CH_W'(pick);
      restart.count <= ICOUNT_W'(2 * pairs_popped[pick] + 16);
      if (!model[pick].restart_pending) begin
        ref_command(pick, CMD_RESTART, 2 * pairs_popped[pick] + 16);
        restart_named[pick].push_back(2 * pairs_popped[pick] + 16);
        restarts_sent[pick]++;
      end
      restart_at[pick]   = -1;
      restart_echo[pick] = restart_every > 0 && $urandom_range(1) == 1;
    end else if (restart_echo[pick]) begin
      // A second command while the first is pending must be ignored. It is
      // sent one pair later, well before the first one's count is produced.
      restart_valid <= 1'b1;
      restart.kind <= CMD_RESTART;
      restart.ch <= CH_W'(pick);
      restart.count <= ICOUNT_W'(2 * pairs_popped[pick] + 16);
      restart_echo[pick] = 0;
      echoes_sent++;
    end
    if (restart_every > 0 && restart_at[pick] < 0 && !model[pick].restart_pending && $urandom_range(
            restart_every - 1
        ) == 0) begin
      restart_at[pick] = pairs_popped[pick] + 1 + $urandom_range(3);
    end
    pairs_popped[pick]++;
  endtask

  task automatic check_pair();
    pair_expect_t expected;
    if (pair_queue.size() == 0) begin
      fail("pair out with no pop");
      return;
    end
    expected = pair_queue.pop_front();
    if (pair_ch !== CH_W'(expected.ch))
      fail($sformatf("pair of channel %0d, expected %0d", pair_ch, expected.ch));
    if (pair_mid.ontime !== 1'b0 || pair_ontime.ontime !== 1'b1) fail("pair out of phase");
    if (pair_mid.i !== DATA_W'(expected.count) || pair_ontime.i !== DATA_W'(expected.count + 1))
      fail($sformatf(
           "channel %0d pair %0d/%0d, expected %0d",
           expected.ch,
           pair_mid.i,
           pair_ontime.i,
           expected.count
           ));
    if (pair_mid.q !== DATA_W'({expected.epoch[10:0], expected.ch[4:0]}) ||
        pair_ontime.q !== pair_mid.q)
      fail($sformatf("channel %0d pair from another occupant", expected.ch));
    if (pair_mid.sparity || pair_ontime.sparity) fail("interpolant FIFO parity error");
    if (pair_ontime.restart) fail("restart flag on an on-time interpolant");
    if (restart_named[expected.ch].size() > 0 &&
        (expected.count & 8'hFF) == (restart_named[expected.ch][0] & 8'hFF)) begin
      void'(restart_named[expected.ch].pop_front());
      if (!pair_mid.restart)
        fail($sformatf(
             "channel %0d no restart flag at its named count %0d", expected.ch, expected.count));
    end else if (pair_mid.restart) begin
      fail($sformatf("channel %0d restart flag at count %0d, not named", expected.ch, expected.count
           ));
    end
    if (pair_mid.restart) restart_flags[expected.ch]++;
  endtask

  // CHANNEL CONFIGURATION
  function automatic void set_rate(input int ch, input real symbol_rate);
    real fs;
    fs = 14.0;
    if (symbol_rate > 3.5) begin
      rate_plan[ch] = RATE_UP2;
      nco_inc[ch]   = TNCO_W'(longint'(2.0 ** 28 * 2.0 * fs / (4.0 * symbol_rate) + 0.5));
    end else if (symbol_rate >= 1.75) begin
      rate_plan[ch] = RATE_BYPASS;
      nco_inc[ch]   = TNCO_W'(longint'(2.0 ** 28 * fs / (4.0 * symbol_rate) + 0.5));
    end else begin
      rate_plan[ch] = RATE_DOWN2;
      nco_inc[ch]   = TNCO_W'(longint'(2.0 ** 28 * fs / (8.0 * symbol_rate) + 0.5));
    end
  endfunction

  // Add and remove go through hold and busy, as the apply logic does
  bit [NUM_CH-1:0] want_add = '0;
  bit [NUM_CH-1:0] apply_hold = '0;
  bit [NUM_CH-1:0] test_hold = '0;  // scenarios that stop a channel
  bit [NUM_CH-1:0] want_remove = '0;

  function automatic void clear_counts(input int ch);
    dropped[ch] = 0;
    skipped[ch] = 0;
    next_word[ch] = sent[ch];
    arrivals = arrivals.find(item) with (item != ch);
    pairs_popped[ch] = 0;
    last_pop_cycle[ch] = -100;
    restart_at[ch] = -1;
    restart_echo[ch] = 0;
    restart_named[ch].delete();
    track_plan[ch].delete();
    track_landed[ch] = 0;
    jobs_seen[ch]  = 0;
    t2_written[ch] = 0;
  endfunction

  task automatic apply_step();
    add   <= '0;
    flush <= '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if ((want_add[ch] || want_remove[ch]) && hold[ch] && !busy[ch]) begin
        flush[ch] <= 1'b1;
        apply_hold[ch] = 1'b0;
        if (want_add[ch]) begin
          active[ch] <= 1'b1;
          add[ch] <= 1'b1;
          epoch[ch]++;
          ref_add(ch);
        end else begin
          active[ch] <= 1'b0;
        end
        clear_counts(ch);
        want_add[ch] = 0;
        want_remove[ch] = 0;
      end else if (want_add[ch] || want_remove[ch]) begin
        apply_hold[ch] = 1'b1;
      end
    end
  endtask

  // INPUT SOURCE
  // Each active channel gets 14 Msample/s on average. Arrivals wait in a
  // queue for the one-per-cycle bus, which mixes the channels. In burst mode a
  // channel sometimes sends several samples in a row.
  real phase[NUM_CH];
  real rate_per_cycle[NUM_CH];
  int burst_percent;
  bit source_on = 1;

  // In frame order every sending channel gets one sample per frame, in channel order, as the
  // channelizer sends them: sample k of channel c in cycle t0 + c + k x 575 / 14.
  bit frame_order = 0;
  real frame_phase = 0.0;

  task automatic source_step();
    if (source_on && frame_order) begin
      frame_phase += 14.0 / CLOCK_MHZ;
      if (frame_phase >= 1.0) begin
        frame_phase -= 1.0;
        for (int ch = 0; ch < NUM_CH; ch++) if (rate_per_cycle[ch] > 0.0) arrivals.push_back(ch);
      end
    end else if (source_on) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (rate_per_cycle[ch] <= 0.0) continue;
        phase[ch] += rate_per_cycle[ch];
        if (phase[ch] >= 1.0) begin
          phase[ch] -= 1.0;
          if (burst_percent > 0 && $urandom_range(99) < burst_percent) begin
            int length;
            length = 2 + $urandom_range(10);
            for (int k = 0; k < length; k++) arrivals.push_back(ch);
            phase[ch] -= real'(length - 1);
          end else if (arrivals.size() > 0 && $urandom_range(1) == 1) begin
            arrivals.insert($urandom_range(arrivals.size() - 1), ch);
          end else begin
            arrivals.push_back(ch);
          end
        end
      end
    end
    axis_valid <= 1'b0;
    if (arrivals.size() > 0) send_sample(arrivals.pop_front());
  endtask

  // MAIN LOOP
  task automatic cycle_step();
    ingest_word_t word;
    bit has_word;

    // Ingest word, three cycles after the pop
    has_word = word_valid;
    word = word_out;
    if (word_valid && word_par_err) fail("ingest parity error");
    if (!axis_ready) fail("TREADY low out of reset");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (overflow_evt[ch]) dropped[ch]++;
      if (los_evt[ch] || los_status[ch]) fail($sformatf("channel %0d LOS", ch));
    end

    if (job_valid) check_job(job, word, has_word);
    else if (has_word) fail("ingest word with no job");

    // Stand-in outputs
    t2_valid <= 1'b0;
    if (write_queue.size() > 0 && write_queue[0].due <= cycle) begin
      write_t write;
      write = write_queue.pop_front();
      t2_valid <= 1'b1;
      t2_ch <= CH_W'(write.ch);
      t2_data <= write.data;
      t2_written[write.ch]++;
    end
    loop_valid <= 1'b0;
    if (loop_queue.size() > 0 && loop_queue[0].due <= cycle) begin
      loop_t item;
      item = loop_queue.pop_front();
      loop_valid <= 1'b1;
      loop <= item.value;
    end

    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (fifo_count[ch] > INTERP_DEPTH) fail($sformatf("interpolant FIFO %0d overflow", ch));
    end

    // Symbol side
    restart_valid <= 1'b0;
    if (pair_valid) check_pair();
    popper();

    apply_step();
    hold <= apply_hold | test_hold;
    source_step();

  endtask

  always @(posedge clk) begin
    if (rst_n) cycle_step();
  end

  // HELPERS FOR THE SCENARIOS
  task automatic wait_cycles(input longint count);
    repeat (count) @(posedge clk);
  endtask

  task automatic add_channel(input int ch, input real symbol_rate);
    @(posedge clk);
    want_add[ch] = 1;
    set_rate(ch, symbol_rate);
    rate_per_cycle[ch] = 0.0;
    wait (!want_add[ch]);
    @(posedge clk);
  endtask

  task automatic remove_channel(input int ch);
    @(posedge clk);
    rate_per_cycle[ch] = 0.0;
    want_remove[ch] = 1;
    wait (!want_remove[ch]);
    @(posedge clk);
  endtask

  task automatic start_source(input int ch);
    rate_per_cycle[ch] = 14.0 / CLOCK_MHZ;
    phase[ch] = $urandom_range(999) / 1000.0;
  endtask

  task automatic drain();
    longint start;
    source_on = 0;
    start = cycle;
    wait (arrivals.size() == 0);
    for (int ch = 0; ch < NUM_CH; ch++) rate_per_cycle[ch] = 0.0;
    // Stop once every FIFO is empty and nothing is in flight
    forever begin
      bit idle;
      wait_cycles(100);
      idle = write_queue.size() == 0 && loop_queue.size() == 0 && pair_queue.size() == 0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (nonempty[ch] || busy[ch] || pair_ready[ch]) idle = 0;
      end
      if (idle) break;
      if (cycle - start > 200000) begin
        fail("drain did not finish");
        break;
      end
    end
  endtask

  // Every sample that was stored came out as a job, in order
  task automatic check_drained(input int ch);
    int expected;
    if (!active[ch]) return;
    expected = sent[ch] - next_word[ch] - (dropped[ch] - skipped[ch]);
    if (nonempty[ch] || expected != 0) begin
      fail($sformatf("channel %0d: %0d samples never issued", ch, expected));
    end
    // Any leftover T/2 sample is one half of a pair
    if (fifo_count[ch] > 1)
      fail($sformatf("channel %0d: %0d interpolants left", ch, fifo_count[ch]));
  endtask

  // SCENARIOS
  task automatic scenario_random();
    // A quarter of the channels at 7 Msym/s, where negative loop outputs owe repeat jobs
    for (int ch = 0; ch < NUM_CH; ch++) begin
      add_channel(ch, ch % 4 == 0 ? 7.0 : 1.0 + 6.0 * $urandom_range(1000) / 1000.0);
      start_source(ch);
    end
    restart_every = 40;
    wait_cycles(max_cycles / 2);
    // Re-add a few channels under load
    for (int round = 0; round < 4; round++) begin
      int ch;
      ch = $urandom_range(NUM_CH - 1);
      remove_channel(ch);
      wait_cycles($urandom_range(200));
      add_channel(ch, 1.0 + 6.0 * $urandom_range(1000) / 1000.0);
      start_source(ch);
      wait_cycles(max_cycles / 10);
    end
    restart_every = 0;
    drain();
    for (int ch = 0; ch < NUM_CH; ch++) check_drained(ch);
  endtask

  // One channel with a full FIFO must be served every SAMPLE_SPACING cycles
  real ceiling_alone;
  real ceiling_loaded;

  task automatic measure_ceiling(input int ch, output real msps);
    longint start;
    int jobs;
    // Fill the FIFO without popping it
    test_hold[ch] = 1'b1;
    @(posedge clk);
    for (int k = 0; k < INGEST_DEPTH; k++) arrivals.push_front(ch);
    wait (arrivals.size() == 0);
    wait_cycles(100);
    jobs = jobs_seen[ch];
    test_hold[ch] = 1'b0;
    wait (jobs_seen[ch] == jobs + 1);
    start = cycle;
    wait (jobs_seen[ch] == jobs + 25);
    msps = CLOCK_MHZ * 24.0 / real'(cycle - start);
  endtask

  task automatic scenario_ceiling();
    int ch;
    ch = 7;
    pop_spacing = 4;
    pause_percent = 0;
    add_channel(ch, 7.0);
    measure_ceiling(ch, ceiling_alone);
    $display("ceiling alone: %0.2f Msample/s", ceiling_alone);
    if (ceiling_alone < 28.0) fail("ceiling alone below 28 Msample/s");
    wait_cycles(2000);
    for (int other = 0; other < NUM_CH; other++) begin
      if (other == ch) continue;
      add_channel(other, 7.0);
      start_source(other);
    end
    wait_cycles(3000);
    measure_ceiling(ch, ceiling_loaded);
    $display("ceiling among 31 channels at 14 Msample/s: %0.2f Msample/s", ceiling_loaded);
    if (ceiling_loaded <= 14.0) fail("a channel under load cannot catch up");
    start_source(ch);
    drain();
    for (int other = 0; other < NUM_CH; other++) check_drained(other);
  endtask

  // Channels that fall behind at full load in frame order must catch up at one job per
  // SAMPLE_SPACING, whatever their place in the frame
  localparam int BEHIND_FRAMES = 20;
  localparam int CATCHUP_WINDOW = 500;
  // The backlog must drain at 0.8 of the input rate or better, so within 1.25 times the
  // cycles it took to build up
  localparam longint DRAIN_LIMIT = longint'(1.25 * BEHIND_FRAMES * CLOCK_MHZ / 14.0);

  task automatic fall_behind(input bit [NUM_CH-1:0] channels, output int jobs[NUM_CH],
                             output longint drained[NUM_CH]);
    longint release_cycle;
    int start_jobs[NUM_CH];
    bit [NUM_CH-1:0] waiting;
    test_hold |= channels;
    wait_cycles(longint'(BEHIND_FRAMES * CLOCK_MHZ / 14.0) + 1);
    test_hold &= ~channels;
    release_cycle = cycle;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      start_jobs[ch] = jobs_seen[ch];
      drained[ch] = -1;
    end
    waiting = channels;
    while (waiting != 0) begin
      @(posedge clk);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (cycle - release_cycle == CATCHUP_WINDOW) jobs[ch] = jobs_seen[ch] - start_jobs[ch];
        if (waiting[ch] && cycle - release_cycle > 10 && !backlog[ch]) begin
          waiting[ch] = 1'b0;
          drained[ch] = cycle - release_cycle;
        end
      end
      if (cycle - release_cycle > 20 * CATCHUP_WINDOW) begin
        fail($sformatf("backlog of channels %h not drained", waiting));
        break;
      end
    end
    if (cycle - release_cycle < CATCHUP_WINDOW) wait_cycles(CATCHUP_WINDOW);
  endtask

  task automatic scenario_catchup();
    int jobs[NUM_CH];
    longint drained[NUM_CH];
    bit [NUM_CH-1:0] group;
    pop_spacing   = 4;
    pause_percent = 0;
    burst_percent = 0;
    frame_order   = 1;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      add_channel(ch, 7.0);
      start_source(ch);
    end
    wait_cycles(3000);

    // One channel behind, then four at once, spread over the frame
    for (int ch = 5; ch < NUM_CH; ch += 13) begin
      fall_behind(NUM_CH'(1) << ch, jobs, drained);
      $display("channel %0d alone behind: %0d jobs in %0d cycles, drained in %0d cycles", ch,
               jobs[ch], CATCHUP_WINDOW, drained[ch]);
      if (jobs[ch] < CATCHUP_WINDOW / SAMPLE_SPACING - 1)
        fail($sformatf(
             "channel %0d caught up at %0d jobs in %0d cycles", ch, jobs[ch], CATCHUP_WINDOW));
      if (drained[ch] < 0 || drained[ch] > DRAIN_LIMIT)
        fail($sformatf("channel %0d backlog drained in %0d cycles", ch, drained[ch]));
      wait_cycles(2000);
    end
    group = '0;
    for (int ch = 2; ch < NUM_CH; ch += 8) group[ch] = 1'b1;
    fall_behind(group, jobs, drained);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!group[ch]) continue;
      $display("channel %0d of four behind: %0d jobs in %0d cycles, drained in %0d cycles", ch,
               jobs[ch], CATCHUP_WINDOW, drained[ch]);
      if (jobs[ch] < CATCHUP_WINDOW / SAMPLE_SPACING - 2)
        fail($sformatf(
             "channel %0d caught up at %0d jobs in %0d cycles", ch, jobs[ch], CATCHUP_WINDOW));
      if (drained[ch] < 0 || drained[ch] > DRAIN_LIMIT)
        fail($sformatf("channel %0d backlog drained in %0d cycles", ch, drained[ch]));
    end
    wait_cycles(2000);

    // Every channel behind at once. Each must keep at least its input rate while the
    // backlogs drain, so no place in the frame or the pointer is starved.
    fall_behind('1, jobs, drained);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (jobs[ch] < int'(CATCHUP_WINDOW * 14.0 / CLOCK_MHZ))
        fail($sformatf("channel %0d of 32 behind got %0d jobs in %0d cycles", ch, jobs[ch],
                       CATCHUP_WINDOW));
    end
    $display("all 32 behind: %0d to %0d jobs in %0d cycles, drained in %0d to %0d cycles",
             jobs.min()[0], jobs.max()[0], CATCHUP_WINDOW, drained.min()[0], drained.max()[0]);
    wait_cycles(2000);
    drain();
    for (int ch = 0; ch < NUM_CH; ch++) check_drained(ch);
  endtask

  // A held channel fills its FIFO. The 33rd sample is dropped and the next
  // stored word carries the gap mark.
  task automatic scenario_overflow();
    int ch;
    ch = 12;
    add_channel(ch, 5.0);
    test_hold[ch] = 1'b1;
    @(posedge clk);
    for (int k = 0; k < INGEST_DEPTH + 5; k++) arrivals.push_back(ch);
    wait (arrivals.size() == 0);
    wait_cycles(20);
    if (dropped[ch] != 5) fail($sformatf("%0d samples dropped, expected 5", dropped[ch]));
    test_hold[ch] = 1'b0;
    wait_cycles(INGEST_DEPTH * SAMPLE_SPACING + 200);
    arrivals.push_back(ch);
    start_source(ch);
    wait_cycles(2000);
    drain();
    check_drained(ch);
    if (gaps_seen[ch] != 1)
      fail($sformatf("%0d words with the gap mark, expected 1", gaps_seen[ch]));
  endtask

  // The NCO sequence of one channel, alone and among 32 loaded channels, with
  // a restart at the same named count in both runs
  // Tracking commands on one channel, alone and among 31 loaded channels that get their own.
  // The plan covers a landing on and off, a restart that overrides a pending track on, a
  // newer tracking change that replaces a pending one and one ignored under a pending restart.
  task automatic set_track_plan(input int ch, input int start);
    track_plan[ch][start+30]  = CMD_TRACK_ON;
    track_plan[ch][start+70]  = CMD_TRACK_OFF;
    track_plan[ch][start+100] = CMD_TRACK_ON;
    track_plan[ch][start+101] = CMD_RESTART;
    track_plan[ch][start+140] = CMD_TRACK_ON;
    track_plan[ch][start+180] = CMD_TRACK_OFF;
    track_plan[ch][start+181] = CMD_TRACK_ON;
    track_plan[ch][start+220] = CMD_RESTART;
    track_plan[ch][start+221] = CMD_TRACK_OFF;
    track_plan[ch][start+260] = CMD_TRACK_ON;
    track_plan[ch][start+300] = CMD_TRACK_OFF;
  endtask

  task automatic scenario_track();
    int ch;
    int length;
    longint alone[$];
    int ones;
    ch = 9;
    length = 760;
    loop_range = 1 << 20;
    restart_every = 0;

    // Alone
    add_channel(ch, 7.0);
    set_track_plan(ch, 0);
    record_on[ch] = 1;
    start_source(ch);
    wait (record[ch].size() >= length);
    alone = record[ch];
    record[ch].delete();
    record_on[ch] = 0;
    ones = 0;
    foreach (alone[k]) ones += int'(alone[k][SEQ_W+1]);
    $display("alone: %0d jobs, %0d with track, %0d landings, %0d restarts, %0d overridden, %0d replaced, %0d ignored",
             jobs_seen[ch], ones, track_landed[ch], restarts_seen[ch], cmd_overridden,
             cmd_replaced, cmd_ignored);
    if (pairs_popped[ch] <= 300) fail("the alone run ended before the last command");
    if (track_landed[ch] != 6) fail($sformatf("%0d tracking landings, expected 6", track_landed[ch]));
    if (restarts_seen[ch] != 2) fail($sformatf("%0d restarts, expected 2", restarts_seen[ch]));
    if (cmd_overridden != 1 || cmd_replaced != 1 || cmd_ignored != 1) fail("slot rules not all hit");
    if (ones == 0) fail("no job carried the tracking bit");
    remove_channel(ch);

    // Among 31 loaded channels with bursts, pauses and commands of their own
    burst_percent = 5;
    pause_percent = 30;
    for (int other = 0; other < NUM_CH; other++) begin
      if (other == ch) continue;
      add_channel(other, 1.0 + 6.0 * $urandom_range(1000) / 1000.0);
      set_track_plan(other, $urandom_range(40));
      start_source(other);
    end
    wait_cycles(2000);
    epoch[ch] = epoch[ch] - 1;  // same loop outputs as the alone run
    restarts_seen[ch] = 0;
    add_channel(ch, 7.0);
    set_track_plan(ch, 0);
    record_on[ch] = 1;
    start_source(ch);
    wait (record[ch].size() >= length);
    record_on[ch] = 0;
    $display("loaded: %0d landings, %0d restarts", track_landed[ch], restarts_seen[ch]);
    for (int k = 0; k < length; k++) begin
      if (record[ch][k] != alone[k]) begin
        fail($sformatf("channel %0d job %0d differs between alone and loaded", ch, k));
        break;
      end
    end
    if (track_landed[ch] != 6) fail($sformatf("%0d tracking landings loaded, expected 6",
                                              track_landed[ch]));
    if (restarts_seen[ch] != 2) fail("restarts did not land in the loaded run");
    drain();
    for (int other = 0; other < NUM_CH; other++) check_drained(other);
  endtask

  task automatic scenario_nco();
    int ch;
    int length;
    longint alone[$];
    ch = 5;
    length = 400;
    loop_range = 1 << 22;
    restart_every = 0;

    // Alone
    add_channel(ch, 7.0);
    record_on[ch]  = 1;
    restart_at[ch] = 60;
    start_source(ch);
    wait (record[ch].size() >= length);
    alone = record[ch];
    record[ch].delete();
    record_on[ch] = 0;
    $display("alone: %0d jobs, %0d repeat jobs, %0d restarts", jobs_seen[ch], repeats_seen[ch],
             restarts_seen[ch]);
    if (repeats_seen[ch] == 0) fail("no repeat job in the alone run");
    if (restarts_seen[ch] != 1) fail("restart did not land in the alone run");
    remove_channel(ch);

    // Among 32 loaded channels, with bursts and pauses
    burst_percent = 5;
    pause_percent = 30;
    for (int other = 0; other < NUM_CH; other++) begin
      if (other == ch) continue;
      add_channel(other, 1.0 + 6.0 * $urandom_range(1000) / 1000.0);
      start_source(other);
    end
    wait_cycles(2000);
    epoch[ch] = epoch[ch] - 1;  // same loop outputs as the alone run
    repeats_seen[ch] = 0;
    restarts_seen[ch] = 0;
    add_channel(ch, 7.0);
    record_on[ch]  = 1;
    restart_at[ch] = 60;
    start_source(ch);
    wait (record[ch].size() >= length);
    record_on[ch] = 0;
    $display("loaded: %0d repeat jobs, %0d restarts", repeats_seen[ch], restarts_seen[ch]);
    for (int k = 0; k < length; k++) begin
      if (record[ch][k] != alone[k]) begin
        fail($sformatf("channel %0d job %0d differs between alone and loaded", ch, k));
        break;
      end
    end
    if (restarts_seen[ch] != 1) fail("restart did not land in the loaded run");
    drain();
    for (int other = 0; other < NUM_CH; other++) check_drained(other);
  endtask

  // Re-add under full load with nothing of the previous occupant coming out
  task automatic scenario_readd();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      add_channel(ch, 7.0);
      start_source(ch);
    end
    burst_percent = 3;
    wait_cycles(3000);
    for (int round = 0; round < 6; round++) begin
      int ch;
      ch = (round * 11) % NUM_CH;
      // Leave samples and interpolants of the old occupant in the FIFOs
      remove_channel(ch);
      add_channel(ch, 1.0 + 6.0 * $urandom_range(1000) / 1000.0);
      start_source(ch);
      wait_cycles(1500);
      if (jobs_seen[ch] == 0) fail($sformatf("re-added channel %0d got no job", ch));
    end
    drain();
    for (int ch = 0; ch < NUM_CH; ch++) check_drained(ch);
  endtask

  // A slow symbol side backs the pipeline up, so the interpolant FIFOs fill
  // to exactly their depth and the ingest FIFOs overflow.
  task automatic scenario_backpressure();
    int full_seen;
    int total_dropped;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      add_channel(ch, 1.0 + 6.0 * $urandom_range(1000) / 1000.0);
      start_source(ch);
    end
    pause_percent = 97;
    full_seen = 0;
    for (int k = 0; k < max_cycles / 4; k++) begin
      @(posedge clk);
      for (int ch = 0; ch < NUM_CH; ch++) if (fifo_count[ch] == INTERP_DEPTH) full_seen++;
    end
    pause_percent = 0;
    total_dropped = 0;
    for (int ch = 0; ch < NUM_CH; ch++) total_dropped += dropped[ch];
    $display("backpressure: %0d channel-cycles with a full interpolant FIFO, %0d samples dropped",
             full_seen, total_dropped);
    if (full_seen == 0) fail("no interpolant FIFO ever filled");
    if (total_dropped == 0) fail("no input overflow under backpressure");
    drain();
    for (int ch = 0; ch < NUM_CH; ch++) check_drained(ch);
  endtask

  // RUN
  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("loop_latency=%d", loop_latency)) loop_latency = 50;
    if (!$value$plusargs("pop_spacing=%d", pop_spacing)) pop_spacing = SYMBOL_SPACING;
    if (!$value$plusargs("pause=%d", pause_percent)) pause_percent = 20;
    if (!$value$plusargs("loop_range=%d", loop_range)) loop_range = 1 << 21;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 60000;
    if (!$value$plusargs("burst=%d", burst_percent)) burst_percent = 5;
    restart_every = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      rate_plan[ch] = RATE_BYPASS;
      nco_inc[ch] = 32'h1000_0000;
      epoch[ch] = 0;
      sent[ch] = 0;
      rate_per_cycle[ch] = 0.0;
      phase[ch] = 0.0;
      record_on[ch] = 0;
      repeats_seen[ch] = 0;
      restarts_seen[ch] = 0;
      restart_flags[ch] = 0;
      restarts_sent[ch] = 0;
      words_seen[ch] = 0;
      gaps_seen[ch] = 0;
      ref_add(ch);
      clear_counts(ch);
    end
    if (scenario == "none") $finish;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (scenario)
      "random":       scenario_random();
      "ceiling":      scenario_ceiling();
      "catchup":      scenario_catchup();
      "overflow":     scenario_overflow();
      "nco":          scenario_nco();
      "track":        scenario_track();
      "readd":        scenario_readd();
      "backpressure": scenario_backpressure();
      default:        fail({"unknown scenario ", scenario});
    endcase

    begin
      int total_jobs;
      int total_repeats;
      int total_restarts;
      int total_flags;
      int total_sent;
      total_jobs = 0;
      total_repeats = 0;
      total_restarts = 0;
      total_flags = 0;
      total_sent = 0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        total_repeats += repeats_seen[ch];
        total_restarts += restarts_seen[ch];
        total_flags += restart_flags[ch];
        total_sent += restarts_sent[ch];
        total_jobs += words_seen[ch];
      end
      $display(
          "%s: %0d words, %0d repeat jobs, %0d restarts sent, %0d landed, %0d flagged, %0d ignored",
          scenario, total_jobs, total_repeats, total_sent, total_restarts, total_flags,
          echoes_sent);
      if (total_jobs == 0) fail("no job issued");
    end
    if (errors == 0) begin
      $display("PASS tb_sched %s", scenario);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_sched %s: %0d errors", scenario, errors);
    end
  end

  // Cycle watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 2000000;
    wait (cycle >= limit);
    $fatal(1, "FAIL tb_sched: watchdog at cycle %0d", cycle);
  end

endmodule
