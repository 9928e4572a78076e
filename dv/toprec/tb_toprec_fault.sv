// Slow loss of lock and level steps on tracking channels at the top level.
module tb_toprec_fault;

  import sdm_pkg::*;
  import sdm_regs_pkg::*;
  import sdm_tb_pkg::*;
  import top_harness_pkg::*;

  localparam int HOLD_BACK = 64;
  localparam int EARLY = 8;  // symbols before the onset that the pulse tails and the FFE lead reach
  localparam int RECOVERY_LIMIT = 20000;
  localparam int RUN_AGAIN = 1000;  // valid records in a row that count as tracking again
  localparam logic [NUM_EVT-1:0] INVALIDATING = ~(NUM_EVT'(1) << EVT_LOCK);

  typedef enum int {
    WAIT_TRACK,
    FAULTED,
    DONE
  } phase_e;

  top_harness harness ();

  // SETTINGS FROM PLUSARGS
  string scenario;
  int channels;
  real esn0_db;
  real symbol_rate;
  int track_records;  // valid records in a row before the fault
  real ramp_khz;  // frequency rise per 1,000 symbols
  int ramp_symbols;  // length of the rise, the offset is held after it
  int poll_cycles;
  longint unsigned base_seed;

  function automatic void fail(string text);
    harness.fail(text);
  endfunction

  // RECOVERY CONTROLLER EVENTS
  // Every T/2 pair gives one record and one job, both counted from the add,
  // so job n decides record n of the harness's decisions. Every event but
  // LOCK invalidates the held records, whichever unit raised it.
  longint jobs[NUM_CH];
  longint detect_job[NUM_CH];
  logic [NUM_EVT-1:0] detect_events[NUM_CH];
  longint watch_from[NUM_CH];  // first job whose events count for the fault

  always @(posedge harness.clk) begin
    if (harness.rst_n && harness.dut.u_symbol_path.u_recovery.o_out_valid) begin
      int ch;
      logic [NUM_EVT-1:0] events;
      ch = int'(harness.dut.u_symbol_path.u_recovery.o_out_ch);
      events = harness.dut.u_symbol_path.u_recovery.o_events;
      if (watch_from[ch] >= 0 && jobs[ch] >= watch_from[ch] && detect_job[ch] < 0 &&
          (events & INVALIDATING) != 0) begin
        detect_job[ch] = jobs[ch];
        detect_events[ch] = events;
      end
      jobs[ch]++;
    end
  end

  // FAULTS
  phase_e state[NUM_CH];
  longint onset_symbol[NUM_CH];
  longint onset_record[NUM_CH];
  longint fault_delay[NUM_CH];
  int fault_quarters[NUM_CH];
  longint wrong_before[NUM_CH];
  bit ramp_on[NUM_CH];
  real level_factor[NUM_CH];

  // Transmitter time of the channel in symbols, from its sample count
  function automatic real transmit_time(int ch);
    return real'(harness.source.generator[ch].sample_index) *
        harness.source.generator[ch].symbol_rate *
        (1.0 + harness.source.generator[ch].drift_ppm * 1.0e-6) / SAMPLE_RATE;
  endfunction

  // Carrier phase of the ramp, in radians, t symbols after its onset
  function automatic real ramp_phase(real t);
    real rise, held;
    rise = ramp_khz * 1.0e3 / 1000.0 / symbol_rate;  // cycles per symbol, per symbol
    if (t <= 0.0) return 0.0;
    if (t <= real'(ramp_symbols)) return PI * rise * t * t;
    held = real'(ramp_symbols);
    return PI * rise * held * held + 2.0 * PI * rise * held * (t - held);
  endfunction

  always @(posedge harness.clk) begin
    for (int ch = 0; ch < NUM_CH; ch++)
    if (ramp_on[ch])
      harness.source.generator[ch].walk_phase =
          ramp_phase(transmit_time(ch) - real'(onset_symbol[ch]));
  end

  task automatic apply_fault(int ch);
    decision_check check;
    check = harness.check[ch];
    onset_symbol[ch] = longint'($ceil(transmit_time(ch)));
    fault_delay[ch] = check.delay;
    fault_quarters[ch] = check.quarters;
    wrong_before[ch] = check.wrong;
    onset_record[ch] = onset_symbol[ch] - check.delay;
    watch_from[ch] = onset_record[ch] - EARLY;
    if (scenario == "ramp") begin
      ramp_on[ch] = 1'b1;
      $display("channel %0d record %0d: frequency ramp of %0.1f kHz per 1,000 symbols for %0d symbols",
               ch, harness.record_valid[ch].size(), ramp_khz, ramp_symbols);
    end else begin
      harness.source.generator[ch].level *= level_factor[ch];
      $display("channel %0d record %0d: level step of %0.1f dB", ch,
               harness.record_valid[ch].size(), 20.0 * $log10(level_factor[ch]));
    end
    state[ch] = FAULTED;
  endtask

  // Sent symbol of a record at the alignment of the lock before the fault
  function automatic bit record_wrong(int ch, longint index);
    int level_i, level_q, want_i, want_q;
    harness.sent_symbol(ch, index + fault_delay[ch], level_i, level_q);
    rotate(level_i, level_q, fault_quarters[ch], want_i, want_q);
    return want_i != harness.record_dec_i[ch][index] || want_q != harness.record_dec_q[ch][index];
  endfunction

  // First record of a run of RUN_AGAIN valid records after the fault, or -1
  function automatic longint tracking_again(int ch, longint from);
    int run;
    run = 0;
    for (longint index = from; index < harness.record_valid[ch].size(); index++) begin
      run = harness.record_valid[ch][index] ? run + 1 : 0;
      if (run == RUN_AGAIN) return index - RUN_AGAIN + 1;
    end
    return -1;
  endfunction

  function automatic string event_names(logic [NUM_EVT-1:0] bits);
    string text = "";
    for (int b = 0; b < NUM_EVT; b++) begin
      string name;
      case (b)
        EVT_LOSS_OF_LOCK: name = "LOSS_OF_LOCK";
        EVT_FALSE_LOCK: name = "FALSE_LOCK";
        EVT_PHASE_HIT: name = "PHASE_HIT";
        default: name = $sformatf("event %0d", b);
      endcase
      if (bits[b]) text = {text, text == "" ? "" : " ", name};
    end
    return text;
  endfunction

  // JUDGEMENT OF ONE CHANNEL
  int latencies[$];

  task automatic judge(int ch);
    longint first, again, latency, limit, wrong_valid, wrong_after;
    first = -1;
    limit = harness.record_valid[ch].size();
    for (longint index = onset_record[ch] - EARLY; index < limit; index++) begin
      if (index < 0) continue;
      if (record_wrong(ch, index)) begin
        first = index;
        break;
      end
    end
    again = tracking_again(ch, onset_record[ch]);
    $display("channel %0d: %0d jobs, %0d records out, %0d held or in flight", ch, jobs[ch],
             harness.record_valid[ch].size(), jobs[ch] - harness.record_valid[ch].size());
    if (jobs[ch] - harness.record_valid[ch].size() < HOLD_BACK ||
        jobs[ch] - harness.record_valid[ch].size() > 2 * HOLD_BACK)
      fail($sformatf("channel %0d: jobs and records do not line up", ch));
    if (first < 0) begin
      fail($sformatf("channel %0d: no wrong decision after the fault", ch));
      return;
    end

    // Records of the lock before the fault, from the first affected one to the end of its run
    wrong_valid = 0;
    for (longint index = first; index < limit && (again < 0 || index < again); index++)
      if (harness.record_valid[ch][index] && record_wrong(ch, index)) wrong_valid++;

    if (detect_job[ch] < 0) begin
      fail($sformatf("channel %0d: fault not detected, first affected record %0d", ch, first));
    end else begin
      latency = detect_job[ch] - first;
      latencies.push_back(int'(latency));
      $display(
          "channel %0d: first affected record %0d (%0d after the onset), detected on record %0d with %s, latency %0d records",
          ch, first, first - onset_record[ch], detect_job[ch], event_names(detect_events[ch]),
          latency);
      if (latency >= HOLD_BACK)
        fail($sformatf("channel %0d: detected %0d records after the first affected one, limit %0d",
                       ch, latency, HOLD_BACK - 1));
    end
    if (wrong_valid != 0)
      fail($sformatf("channel %0d: %0d valid records after the first affected one are wrong", ch,
                     wrong_valid));
    if (again < 0 || again - first > RECOVERY_LIMIT)
      fail($sformatf("channel %0d: no %0d valid records in a row within %0d records of the fault",
                     ch, RUN_AGAIN, RECOVERY_LIMIT));
    else
      $display("channel %0d: tracking again from record %0d, %0d records after the first affected one",
               ch, again, again - first);
    wrong_after = harness.check[ch].wrong - wrong_before[ch];
    $display("channel %0d: %0d wrong valid decisions after the fault in the runs after recovery",
             ch, wrong_after);
  endtask

  // MAIN
  initial begin
    channel_cfg_t cfg[NUM_CH];
    stream_cfg_t stream[NUM_CH];
    bit busy;
    longint watchdog;

    if (!$value$plusargs("scenario=%s", scenario)) scenario = "";
    if (!$value$plusargs("channels=%d", channels)) channels = 8;
    if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = 35.0;
    if (!$value$plusargs("rate=%f", symbol_rate)) symbol_rate = 5.0e6;
    if (!$value$plusargs("track=%d", track_records)) track_records = 2000;
    if (!$value$plusargs("ramp_khz=%f", ramp_khz)) ramp_khz = 40.0;
    if (!$value$plusargs("ramp_symbols=%d", ramp_symbols)) ramp_symbols = 5000;
    if (!$value$plusargs("poll=%d", poll_cycles)) poll_cycles = 2000;
    if (!$value$plusargs("seed=%d", base_seed)) base_seed = 1;
    watchdog = longint'(real'(50000 + track_records + RECOVERY_LIMIT + 2 * RUN_AGAIN) *
                        real'(CLOCK_KHZ) * 1.0e3 / symbol_rate) + 400000;
    harness.start({"tb_toprec_fault ", scenario}, watchdog);
    if (scenario != "ramp" && scenario != "level")
      fail($sformatf("+scenario=%s is not ramp or level", scenario));
    harness.sink.keep_records = 1'b0;
    harness.keep_decisions = 1'b1;

    for (int ch = 0; ch < NUM_CH; ch++) begin
      jobs[ch] = 0;
      detect_job[ch] = -1;
      detect_events[ch] = '0;
      watch_from[ch] = -1;
      ramp_on[ch] = 1'b0;
      level_factor[ch] = ch % 2 == 0 ? 0.5 : 2.0;
      state[ch] = ch < channels ? WAIT_TRACK : DONE;
      if (ch >= channels) continue;
      cfg[ch] = recommended_cfg(MOD_QAM256, symbol_rate);
      stream[ch] = default_stream(base_seed * 1000 + 64'(ch) + 1);
      stream[ch].esn0_db = esn0_db;
      stream[ch].offset_hz = -20.0e3 + 40.0e3 * real'(ch) / real'(channels);
      harness.start_stream(ch, cfg[ch], stream[ch]);
    end
    $display("scenario %s, %0d channels of 256-QAM at %0.3f Msym/s and %0.1f dB", scenario,
             channels, symbol_rate / 1.0e6, esn0_db);
    repeat (500) @(posedge harness.clk);
    for (int ch = 0; ch < channels; ch++) harness.add_channel(ch, cfg[ch]);

    busy = 1'b1;
    while (busy) begin
      repeat (poll_cycles) @(posedge harness.clk);
      busy = 1'b0;
      for (int ch = 0; ch < channels; ch++) begin
        case (state[ch])
          WAIT_TRACK: begin
            if (harness.streak[ch] >= track_records && harness.check[ch].aligned) apply_fault(ch);
            else if (harness.symbols_since_add(ch) > 50000)
              fail($sformatf("channel %0d: no %0d valid records in a row before the fault", ch,
                             track_records));
          end
          FAULTED: begin
            longint again;
            again = tracking_again(ch, onset_record[ch]);
            if (again >= 0 || harness.record_valid[ch].size() > onset_record[ch] + RECOVERY_LIMIT +
                RUN_AGAIN + HOLD_BACK)
              state[ch] = DONE;
          end
          default: ;
        endcase
        if (state[ch] != DONE) busy = 1'b1;
        if (harness.errors != 0) busy = 1'b0;
      end
    end

    for (int ch = 0; ch < channels; ch++) begin
      harness.judge_decisions(ch, 1'b0);
      if (onset_record[ch] > 0) judge(ch);
    end
    if (latencies.size() != 0) begin
      int largest;
      largest = latencies[0];
      foreach (latencies[n]) if (latencies[n] > largest) largest = latencies[n];
      $display("%0d faults detected, largest latency %0d records (limit %0d)", latencies.size(),
               largest, HOLD_BACK - 1);
    end
    harness.finish();
  end

endmodule
