// Level steps of 6 dB on tracking channels and on channels in acquisition at the top level.
module tb_level_step;

  import sdm_pkg::*;
  import sdm_regs_pkg::*;
  import sdm_tb_pkg::*;
  import top_harness_pkg::*;

  localparam int HOLD_BACK = 64;
  localparam int EARLY = 8;  // symbols before the onset that the pulse tails and the FFE lead reach
  localparam int RECOVERY_LIMIT = 20000;
  localparam int RUN_AGAIN = 1000;  // valid records in a row that count as tracking again
  localparam int INTO_STATE = 200;  // symbols into ACQ or NARROW before the step
  localparam int ACQUIRE_LIMIT = 50000;  // symbols from the add to the state the step waits for
  localparam int MIRROR_LAG = 4;  // jobs between a recovery decision and a status read that shows it
  localparam real SETTLED_SAMPLES = 1.25 * 16384.0;  // age at which the AGC arms its detector, and a margin

  typedef enum int {
    WAIT_FAULT,
    FAULTED,
    DONE
  } phase_e;

  // The step falls in TRACK on channels 0, 1, 4 and 5 of every eight, in ACQ
  // on 2 and 3 and in NARROW on 6 and 7, unless +states gives the letters of
  // the eight (T, S, A or N). Even channels step down, odd ones up. Channels 0
  // and 1 run at the fast rate, the others at the slow one, where ACQ begins
  // after the AGC has armed its detector. SETTLE is only left that late at
  // the slow rate.
  string step_states = "TTAATTNN";

  function automatic state_e step_state(int ch);
    case (step_states[ch%8])
      "S": return ST_SETTLE;
      "A": return ST_ACQ;
      "N": return ST_NARROW;
      default: return ST_TRACK;
    endcase
  endfunction

  // A step in SETTLE only starts the count over, so it adds no relock
  function automatic int relocks_wanted(int ch);
    return step_state(ch) == ST_SETTLE ? 0 : 1;
  endfunction

  top_harness harness ();

  // SETTINGS FROM PLUSARGS
  int channels;
  int points;
  mod_e modulation;
  real esn0_db;
  real symbol_rate;
  real slow_rate;
  int track_records;  // valid records in a row before a step in TRACK
  int poll_cycles;
  longint unsigned base_seed;

  function automatic real channel_rate(int ch);
    return ch % 8 < 2 ? symbol_rate : slow_rate;
  endfunction

  function automatic void fail(string text);
    harness.fail(text);
  endfunction

  // RECOVERY DECISIONS
  // Every T/2 pair gives one record and one recovery job, both counted from
  // the add, so job n decides record n of the harness's decisions.
  longint jobs[NUM_CH];
  longint watch_from[NUM_CH];  // first job whose events count for the step
  longint detect_job[NUM_CH];  // first job with an invalidate from then on
  logic [NUM_EVT-1:0] detect_events[NUM_CH];
  longint step_job[NUM_CH];  // first job with the level step event
  int step_events[NUM_CH];
  int early_events[NUM_CH];  // level step events before the step

  always @(posedge harness.clk) begin
    if (harness.rst_n && harness.dut.u_symbol_path.u_recovery.o_out_valid) begin
      int ch;
      logic [NUM_EVT-1:0] events;
      ch = int'(harness.dut.u_symbol_path.u_recovery.o_out_ch);
      events = harness.dut.u_symbol_path.u_recovery.o_events;
      if (watch_from[ch] >= 0 && jobs[ch] >= watch_from[ch]) begin
        if (detect_job[ch] < 0 && harness.dut.u_symbol_path.u_recovery.o_invalidate) begin
          detect_job[ch] = jobs[ch];
          detect_events[ch] = events;
        end
        if (events[EVT_LEVEL_STEP]) begin
          if (step_job[ch] < 0) step_job[ch] = jobs[ch];
          step_events[ch]++;
        end
      end else if (events[EVT_LEVEL_STEP]) begin
        early_events[ch]++;
      end
      jobs[ch]++;
    end
  end

  // STEPS
  phase_e phase[NUM_CH];
  longint reached[NUM_CH];  // symbols from the add when the step state was first read
  longint onset_symbol[NUM_CH];
  longint onset_record[NUM_CH];  // -1 until the delay is known
  longint step_record[NUM_CH];  // records out when the step was made
  longint fault_delay[NUM_CH];
  int fault_quarters[NUM_CH];
  real level_factor[NUM_CH];
  logic [31:0] relocks_before[NUM_CH];
  int attempts_before[NUM_CH];
  int attempts_most[NUM_CH];  // largest failed attempt count read after the step

  // Transmitter time of the channel in symbols, from its sample count
  function automatic real transmit_time(int ch);
    return real'(harness.source.generator[ch].sample_index) *
        harness.source.generator[ch].symbol_rate *
        (1.0 + harness.source.generator[ch].drift_ppm * 1.0e-6) / SAMPLE_RATE;
  endfunction

  task automatic apply_step(int ch, logic [31:0] state);
    decision_check check;
    logic [31:0] relocks;
    check = harness.check[ch];
    harness.read_word(harness.status_addr(ch, STAT_RELOCKS), relocks);
    harness.write_word(harness.sticky_addr(ch), 32'hFFFF_FFFF);
    relocks_before[ch] = relocks;
    attempts_before[ch] = int'(state[15:8]);
    attempts_most[ch] = attempts_before[ch];
    onset_symbol[ch] = longint'($ceil(transmit_time(ch)));
    step_record[ch] = harness.record_valid[ch].size();
    onset_record[ch] = -1;
    if (check.aligned) begin
      fault_delay[ch] = check.delay;
      fault_quarters[ch] = check.quarters;
      onset_record[ch] = onset_symbol[ch] - check.delay;
      watch_from[ch] = onset_record[ch] - EARLY;
    end else begin
      watch_from[ch] = jobs[ch];
    end
    harness.source.generator[ch].level *= level_factor[ch];
    $display("channel %0d record %0d: level step of %0.1f dB in %s, attempts %0d, RELOCKS 0x%08h",
             ch, step_record[ch], 20.0 * $log10(level_factor[ch]), state_name(state[2:0]),
             attempts_before[ch], relocks);
    phase[ch] = FAULTED;
  endtask

  // Sent symbol of a record at the alignment of the lock before the step
  function automatic bit record_wrong(int ch, longint index);
    int level_i, level_q, want_i, want_q;
    harness.sent_symbol(ch, index + fault_delay[ch], level_i, level_q);
    rotate(level_i, level_q, fault_quarters[ch], want_i, want_q);
    return want_i != harness.record_dec_i[ch][index] || want_q != harness.record_dec_q[ch][index];
  endfunction

  // First record of a run of RUN_AGAIN valid records from record from on, or -1
  function automatic longint tracking_again(int ch, longint from);
    int run;
    run = 0;
    for (longint index = from; index < harness.record_valid[ch].size(); index++) begin
      run = harness.record_valid[ch][index] ? run + 1 : 0;
      if (run == RUN_AGAIN) return index - RUN_AGAIN + 1;
    end
    return -1;
  endfunction

  function automatic longint first_record(int ch);
    return onset_record[ch] >= 0 ? onset_record[ch] : step_record[ch];
  endfunction

  // JUDGEMENT OF ONE CHANNEL
  int latencies[$];

  task automatic judge(int ch);
    longint first, again, latency, limit;
    logic [31:0] relocks, state, sticky;
    bit tracking;
    channel_status_t status;
    tracking = step_state(ch) == ST_TRACK;
    limit = harness.record_valid[ch].size();
    harness.read_status(ch, status);
    $display("%s", harness.status_text(ch, status));
    $display("channel %0d: %0d recovery jobs, %0d records out, %0d held or in flight", ch,
             jobs[ch], limit, jobs[ch] - limit);
    if (jobs[ch] - limit < HOLD_BACK || jobs[ch] - limit > 2 * HOLD_BACK)
      fail($sformatf("channel %0d: recovery jobs and records do not line up", ch));

    // Onset of a step in acquisition, from the delay of the lock after it
    if (onset_record[ch] < 0 && harness.check[ch].aligned)
      onset_record[ch] = onset_symbol[ch] - harness.check[ch].delay;
    if (onset_record[ch] < 0) begin
      fail($sformatf("channel %0d: no lock after the step, so its onset record is unknown", ch));
      return;
    end

    // First affected record, the first wrong decision of a tracking channel
    first = onset_record[ch];
    if (tracking) begin
      first = -1;
      for (longint index = onset_record[ch] - EARLY; index < limit; index++) begin
        if (index < 0) continue;
        if (record_wrong(ch, index)) begin
          first = index;
          break;
        end
      end
      if (first < 0) begin
        fail($sformatf("channel %0d: no wrong decision after the step", ch));
        return;
      end
    end

    // Detection against the hold-back
    if (step_job[ch] < 0) begin
      fail($sformatf("channel %0d: no level step event after the step", ch));
    end else begin
      latency = step_job[ch] - first;
      latencies.push_back(int'(latency));
      $display(
          "channel %0d: first affected record %0d (%0d after the onset), level step event on record %0d, latency %0d records",
          ch, first, first - onset_record[ch], step_job[ch], latency);
      if (latency >= HOLD_BACK)
        fail($sformatf("channel %0d: level step event %0d records after the first affected one, limit %0d",
                       ch, latency, HOLD_BACK - 1));
      if (step_events[ch] != 1)
        fail($sformatf("channel %0d: %0d level step events for one step", ch, step_events[ch]));
    end
    if (tracking) begin
      if (detect_job[ch] < 0) begin
        fail($sformatf("channel %0d: no invalidate after the step", ch));
      end else begin
        $display("channel %0d: first invalidate on record %0d with events 0x%04h, latency %0d records",
                 ch, detect_job[ch], detect_events[ch], detect_job[ch] - first);
        if (detect_job[ch] - first >= HOLD_BACK)
          fail($sformatf("channel %0d: first invalidate %0d records after the first affected one, limit %0d",
                         ch, detect_job[ch] - first, HOLD_BACK - 1));
      end
    end

    // Tracking again
    again = tracking_again(ch, first_record(ch));
    if (again < 0 || again - first > RECOVERY_LIMIT)
      fail($sformatf("channel %0d: no %0d valid records in a row within %0d records of the step",
                     ch, RUN_AGAIN, RECOVERY_LIMIT));
    else
      $display("channel %0d: tracking again from record %0d, %0d records after the first affected one",
               ch, again, again - first);

    // Attempt counters: one re-acquisition (none in SETTLE), no failed attempt
    // and no escalation
    harness.read_word(harness.status_addr(ch, STAT_RELOCKS), relocks);
    harness.read_state(ch, state);
    harness.read_word(harness.sticky_addr(ch), sticky);
    $display("channel %0d: RELOCKS 0x%08h before the step and 0x%08h after, attempts %0d before and at most %0d after, STICKY 0x%04h, %0d level step events before the step",
             ch, relocks_before[ch], relocks, attempts_before[ch], attempts_most[ch],
             sticky[15:0], early_events[ch]);
    if (relocks[15:0] != relocks_before[ch][15:0] + 16'(relocks_wanted(ch)))
      fail($sformatf("channel %0d: %0d re-acquisitions for one step in %s, %0d expected", ch,
                     int'(relocks[15:0]) - int'(relocks_before[ch][15:0]),
                     state_name(3'(step_state(ch))), relocks_wanted(ch)));
    if (relocks[31:16] != relocks_before[ch][31:16])
      fail($sformatf("channel %0d: failed attempts escalated after the step", ch));
    if (attempts_most[ch] > attempts_before[ch])
      fail($sformatf("channel %0d: the step counted a failed attempt (%0d before, %0d after)", ch,
                     attempts_before[ch], attempts_most[ch]));
    if (sticky[EVT_RESTART])
      fail($sformatf("channel %0d: RESTART sticky after the step", ch));
    if (!sticky[EVT_LEVEL_STEP])
      fail($sformatf("channel %0d: no LEVEL_STEP sticky after the step", ch));
  endtask

  // MAIN
  initial begin
    channel_cfg_t cfg[NUM_CH];
    stream_cfg_t stream[NUM_CH];
    logic [31:0] state;
    bit busy;
    longint watchdog;

    if (!$value$plusargs("channels=%d", channels)) channels = 8;
    if (!$value$plusargs("points=%d", points)) points = 256;
    void'($value$plusargs("states=%s", step_states));
    if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = 40.0;
    if (!$value$plusargs("rate=%f", symbol_rate)) symbol_rate = 5.0e6;
    if (!$value$plusargs("slow_rate=%f", slow_rate)) slow_rate = 1.5e6;
    if (!$value$plusargs("track=%d", track_records)) track_records = 2000;
    if (!$value$plusargs("poll=%d", poll_cycles)) poll_cycles = 2000;
    if (!$value$plusargs("seed=%d", base_seed)) base_seed = 1;
    watchdog = longint'(real'(ACQUIRE_LIMIT + track_records + RECOVERY_LIMIT + 2 * RUN_AGAIN) *
                        real'(CLOCK_KHZ) * 1.0e3 / (slow_rate < symbol_rate ? slow_rate : symbol_rate))
        + 400000;
    harness.start("tb_level_step", watchdog);
    modulation = MOD_QAM256;
    for (int m = 0; m < 8; m++)
      if (1 << bits_per_symbol(mod_e'(m)) == points) modulation = mod_e'(m);
    if (1 << bits_per_symbol(modulation) != points)
      fail($sformatf("+points=%0d is no constellation", points));
    if (channels < 1 || channels > NUM_CH) fail($sformatf("+channels=%0d out of range", channels));
    if (step_states.len() != 8) fail($sformatf("+states=%s does not name eight states", step_states));
    foreach (step_states[n])
      if (step_states[n] != "T" && step_states[n] != "S" && step_states[n] != "A" &&
          step_states[n] != "N")
        fail($sformatf("+states=%s holds a letter other than T, S, A and N", step_states));
    harness.sink.keep_records = 1'b0;
    harness.keep_decisions = 1'b1;

    for (int ch = 0; ch < NUM_CH; ch++) begin
      jobs[ch] = 0;
      detect_job[ch] = -1;
      detect_events[ch] = '0;
      step_job[ch] = -1;
      step_events[ch] = 0;
      early_events[ch] = 0;
      watch_from[ch] = -1;
      reached[ch] = -1;
      onset_record[ch] = -1;
      step_record[ch] = -1;
      level_factor[ch] = ch % 2 == 0 ? 0.5 : 2.0;
      phase[ch] = ch < channels ? WAIT_FAULT : DONE;
      if (ch >= channels) continue;
      cfg[ch] = recommended_cfg(modulation, channel_rate(ch));
      stream[ch] = default_stream(base_seed * 1000 + 64'(ch) + 1);
      stream[ch].esn0_db = esn0_db;
      stream[ch].offset_hz = -20.0e3 + 40.0e3 * real'(ch) / real'(channels);
      harness.start_stream(ch, cfg[ch], stream[ch]);
    end
    $display("%0d channels of %0d-QAM at %0.3f and %0.3f Msym/s and %0.1f dB, steps of -6 and +6 dB in %s",
             channels, points, symbol_rate / 1.0e6, slow_rate / 1.0e6, esn0_db, step_states);
    repeat (500) @(posedge harness.clk);
    for (int ch = 0; ch < channels; ch++) harness.add_channel(ch, cfg[ch]);

    busy = 1'b1;
    while (busy) begin
      repeat (poll_cycles) @(posedge harness.clk);
      busy = 1'b0;
      for (int ch = 0; ch < channels; ch++) begin
        case (phase[ch])
          WAIT_FAULT: begin
            bit settled;
            harness.read_state(ch, state);
            settled = real'(harness.symbols_since_add(ch)) >=
                SETTLED_SAMPLES * channel_rate(ch) / SAMPLE_RATE;
            if (step_state(ch) == ST_TRACK) begin
              if (harness.streak[ch] >= track_records && harness.check[ch].aligned && settled)
                apply_step(ch, state);
            end else if (state[2:0] == 3'(step_state(ch))) begin
              if (reached[ch] < 0) reached[ch] = harness.symbols_since_add(ch);
              if (harness.symbols_since_add(ch) >= reached[ch] + INTO_STATE && settled)
                apply_step(ch, state);
            end
            if (phase[ch] == WAIT_FAULT && harness.symbols_since_add(ch) > ACQUIRE_LIMIT)
              fail($sformatf("channel %0d: never ready for its step in %s", ch,
                             state_name(3'(step_state(ch)))));
          end
          FAULTED: begin
            longint again;
            // A loss of lock that the step joins counts a failed attempt until the step's job
            harness.read_state(ch, state);
            if (step_job[ch] >= 0 && jobs[ch] > step_job[ch] + MIRROR_LAG &&
                int'(state[15:8]) > attempts_most[ch])
              attempts_most[ch] = int'(state[15:8]);
            again = tracking_again(ch, step_record[ch]);
            if (again >= 0 || harness.record_valid[ch].size() > step_record[ch] + RECOVERY_LIMIT +
                RUN_AGAIN + 2 * HOLD_BACK)
              phase[ch] = DONE;
          end
          default: ;
        endcase
        if (phase[ch] != DONE) busy = 1'b1;
        if (harness.errors != 0) busy = 1'b0;
      end
    end

    for (int ch = 0; ch < channels; ch++) begin
      harness.judge_decisions(ch, 1'b0);
      if (phase[ch] == DONE && step_record[ch] >= 0) judge(ch);
    end
    if (latencies.size() != 0) begin
      int largest;
      largest = latencies[0];
      foreach (latencies[n]) if (latencies[n] > largest) largest = latencies[n];
      $display("%0d steps detected, largest latency %0d records (limit %0d)", latencies.size(),
               largest, HOLD_BACK - 1);
    end
    harness.finish();
  end

endmodule
