module tb_top_throughput;

  import sdm_pkg::*;
  import sdm_regs_pkg::*;
  import sdm_tb_pkg::*;
  import top_harness_pkg::*;

  localparam int ACQ_LIMIT = 50000;
  localparam int LOAD_WINDOW = 1024;  // cycles per scheduler load sample
  localparam int OVERFLOW_BIT = 5;

  top_harness harness ();

  real symbol_rate;
  real drift_ppm;
  real ready_low;
  int track_records;
  longint run_cycles;
  bit measuring = 1'b0;

  function automatic void fail(string text);
    harness.fail(text);
  endfunction

  // STALL PATTERNS
  // +pattern selects a TREADY pattern fed in the channelizer's frame:
  // random (TREADY low on 10% of cycles at random), long (random, then
  // stalls of up to 1,400 cycles), short (random, then stalls of 1 to 300
  // cycles) or single (single stalls of 800 to 1,400 cycles between 30,000
  // ready cycles). +seed draws the modulations, offsets and stalls. Without
  // +pattern the source feeds its own slot schedule.
  typedef enum int {
    STEP_RANDOM,
    STEP_LONG,
    STEP_SHORT,
    STEP_SINGLE,
    STEP_TAIL,
    STEP_DONE
  } step_e;

  localparam int STEPS = 5;
  localparam int LONG_STALL_MAX = 1400;
  localparam real LONG_STALL_START = 0.005;
  localparam int LONG_READY_RATIO = 9;  // ready cycles per stall cycle after a stall
  localparam int SHORT_STALL_MAX = 300;
  localparam real SHORT_STALL_START = 1.0 / 1354.0;
  localparam int SINGLE_READY = 30000;
  localparam int SINGLE_STALLS = 7;
  localparam int SINGLE_LENGTH[SINGLE_STALLS] = '{800, 1000, 1100, 1200, 1300, 1400, 1400};
  localparam int TAIL_CYCLES = 5000;

  string pattern = "";
  int stimulus_seed;
  longint stall_cycles;
  longint step_cycles[STEPS];
  longint step_low[STEPS];
  real low_min[STEPS];
  real low_max[STEPS];
  step_e step = STEP_DONE;
  longint step_left;
  step_e after_random;
  tb_rng ready_rng;
  bit ready_low_now = 1'b0;
  int stall_left = 0;
  longint ready_since = 0;
  int previous_stall = 0;
  int single_index = 0;

  longint stall_start[$];
  int stall_length[$];
  step_e stall_step[$];
  int stall_peak[$];  // highest ingest FIFO count from the stall to the next one
  int stall_peak_channel[$];

  function automatic string step_name(step_e value);
    case (value)
      STEP_RANDOM: return "random 10%";
      STEP_LONG: return "long stalls";
      STEP_SHORT: return "short stalls";
      STEP_SINGLE: return "single stalls";
      default: return "ready tail";
    endcase
  endfunction

  function automatic void start_stall(int length);
    stall_start.push_back(harness.cycle + 1);
    stall_length.push_back(length);
    stall_step.push_back(step);
    stall_peak.push_back(0);
    stall_peak_channel.push_back(0);
    stall_left = length;
  endfunction

  function automatic void next_step(step_e value, longint cycles);
    step = value;
    step_left = cycles;
    stall_left = 0;
    ready_since = 0;
    previous_stall = 0;
  endfunction

  function automatic longint step_length(step_e value);
    longint cycles;
    if (value != STEP_SINGLE) return stall_cycles;
    cycles = longint'(SINGLE_STALLS + 1) * SINGLE_READY;
    foreach (SINGLE_LENGTH[n]) cycles += SINGLE_LENGTH[n];
    return cycles;
  endfunction

  // TREADY of the next cycle, decided at the falling edge
  function automatic bit stall_cycle();
    bit low;
    case (step)
      STEP_RANDOM: low = ready_rng.uniform() < 0.1;
      // A long stall may start only once the ready time after the previous
      // one has reached nine times its length
      STEP_LONG: begin
        if (stall_left == 0 && ready_since >= longint'(LONG_READY_RATIO) * previous_stall &&
            ready_rng.uniform() < LONG_STALL_START) begin
          start_stall(1 + int'(ready_rng.below(LONG_STALL_MAX)));
          previous_stall = stall_left;
        end
        low = stall_left > 0;
      end
      STEP_SHORT: begin
        if (stall_left == 0 && ready_rng.uniform() < SHORT_STALL_START)
          start_stall(1 + int'(ready_rng.below(SHORT_STALL_MAX)));
        low = stall_left > 0;
      end
      STEP_SINGLE: begin
        if (stall_left == 0 && ready_since >= SINGLE_READY && single_index < SINGLE_STALLS) begin
          start_stall(SINGLE_LENGTH[single_index]);
          single_index++;
        end
        low = stall_left > 0;
      end
      default: low = 1'b0;
    endcase
    if (stall_left > 0) begin
      stall_left--;
      if (stall_left == 0) ready_since = 0;
    end else begin
      ready_since++;
    end
    return low;
  endfunction

  always @(negedge harness.clk) begin
    if (step != STEP_DONE) begin
      bit low;
      low = stall_cycle();
      step_cycles[step]++;
      if (low) step_low[step]++;
      if (low != ready_low_now) begin
        if (low) harness.sink.set_stalls(1, 1);
        else harness.sink.set_always_ready();
        ready_low_now = low;
      end
      step_left--;
      if (step_left == 0) begin
        // A stall still running is cut at the end of its step
        if (stall_left > 0) stall_length[$] -= stall_left;
        case (step)
          STEP_RANDOM: next_step(after_random, step_length(after_random));
          STEP_TAIL: step = STEP_DONE;
          default: next_step(STEP_TAIL, TAIL_CYCLES);
        endcase
      end
    end
  end

  function automatic string stall_text(longint when);
    int n;
    n = -1;
    foreach (stall_start[k]) if (stall_start[k] <= when) n = k;
    if (n < 0) return "before the first stall";
    return $sformatf(
        "%0d cycles into stall %0d (%s), %0d cycles from cycle %0d",
        when - stall_start[n],
        n + 1,
        step_name(
            stall_step[n]
        ),
        stall_length[n],
        stall_start[n]
    );
  endfunction

  // FRAME FEED
  // Sample k of channel c is transferred in cycle t0 + c + round(k x 575/14),
  // with TVALID low in the cycles between, as the channelizer sends its
  // frames. The source's own slot schedule stays off and its generators
  // are advanced here.
  bit feeding = 1'b0;
  longint feed_tick = 0;
  longint frame_index = 0;
  longint frame_tick = 0;
  longint fed[NUM_CH];

  always @(negedge harness.clk) begin
    if (feeding) begin
      longint slot;
      int sample_i, sample_q;
      bit present;
      logic [31:0] word;
      slot = feed_tick - frame_tick;
      present = 1'b0;
      if (slot >= 0 && slot < NUM_CH) begin
        harness.source.generator[slot].next_sample(sample_i, sample_q, present);
        word = '0;
        word[ADC_W-1:0] = ADC_W'(sample_i);
        word[16+ADC_W-1:16] = ADC_W'(sample_q);
        harness.poke_data = word;
        harness.poke_ch = CH_W'(slot);
        if (present) fed[slot]++;
        if (slot == NUM_CH - 1) begin
          frame_index++;
          frame_tick = (frame_index * 1150 + 14) / 28;
        end
      end
      harness.poke <= present;
      feed_tick++;
    end
  end

  always @(posedge harness.clk) begin
    if (harness.rst_n && harness.poke && !harness.s_tready)
      fail($sformatf("TREADY low, sample of channel %0d lost", harness.poke_ch));
  end

  // OVERFLOW INTERRUPT
  // Only OVERFLOW is enabled, so o_irq must stay low
  longint irq_cycle = -1;

  always @(posedge harness.clk) begin
    if (harness.rst_n && harness.irq === 1'b1 && irq_cycle < 0 && pattern != "") begin
      irq_cycle = harness.cycle;
      fail($sformatf("o_irq high for OVERFLOW, %s", stall_text(irq_cycle)));
    end
  end

  // FILL PROBES
  // Read-only views of the design's FIFO counts and the symbol scheduler's
  // issue strobe
  int ingest_peak[NUM_CH];
  longint ingest_drop[NUM_CH];  // first sample that met a full ingest FIFO
  int interp_peak[NUM_CH];
  int output_peak = 0;
  longint jobs = 0;
  longint probe_cycles = 0;
  int window_jobs = 0;
  int window_phase = 0;
  real load_peak = 0.0;

  initial begin
    foreach (ingest_peak[c]) begin
      ingest_peak[c] = 0;
      ingest_drop[c] = -1;
      fed[c] = 0;
      interp_peak[c] = 0;
    end
  end

  always @(posedge harness.clk) begin
    if (harness.rst_n && measuring) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        int fill;
        fill = int'(harness.dut.u_sample_path.u_ingest.count_r[ch]);
        if (fill > ingest_peak[ch]) ingest_peak[ch] = fill;
        if (fill >= INGEST_DEPTH && harness.poke && int'(harness.poke_ch) == ch &&
            ingest_drop[ch] < 0)
          ingest_drop[ch] = harness.cycle;
        if (stall_peak.size() > 0 && fill > stall_peak[$]) begin
          stall_peak[$] = fill;
          stall_peak_channel[$] = ch;
        end
        fill = int'(harness.dut.u_sample_path.u_fifo.count_r[ch]);
        if (fill > interp_peak[ch]) interp_peak[ch] = fill;
      end
      if (int'(harness.dut.u_symbol_path.u_output.count_r) > output_peak)
        output_peak = int'(harness.dut.u_symbol_path.u_output.count_r);
      probe_cycles++;
      if (harness.dut.u_symbol_path.job_valid) begin
        jobs++;
        window_jobs++;
      end
      window_phase++;
      if (window_phase == LOAD_WINDOW) begin
        if (2.0 * real'(window_jobs) / LOAD_WINDOW > load_peak)
          load_peak = 2.0 * real'(window_jobs) / LOAD_WINDOW;
        window_jobs  = 0;
        window_phase = 0;
      end
    end
  end

  function automatic int peak_of(int values[NUM_CH]);
    int top;
    top = 0;
    foreach (values[c]) if (values[c] > top) top = values[c];
    return top;
  endfunction

  // CHANNELS OF THE STALL PATTERNS
  // Random modulations at 7 Msym/s, carrier offsets within +-300 kHz. Only
  // CFG and NCO_INC are written, so every other word keeps its reset value.
  task automatic add_frame_channels(output channel_cfg_t cfg[NUM_CH],
                                    output stream_cfg_t stream[NUM_CH]);
    tb_rng rng;
    logic [31:0] words[13];
    rng = new(64'd5000 + 64'(stimulus_seed));
    for (int ch = 0; ch < NUM_CH; ch++) begin
      cfg[ch] = recommended_cfg(mod_e'(rng.below(8)), symbol_rate);
      harness.diagnostic_overrides(cfg[ch]);
      stream[ch] = default_stream(64'd1000 * 64'(stimulus_seed) + 64'(ch));
      stream[ch].esn0_db = 35.0;
      stream[ch].offset_hz = -300.0e3 + 600.0e3 * rng.uniform();
      harness.start_stream(ch, cfg[ch], stream[ch]);
      harness.stop_stream(ch);
      $display("channel %0d: %s at %0.3f Msym/s, %0.1f kHz, Es/N0 %0.1f dB", ch,
               cfg[ch].modulation.name(), symbol_rate / 1.0e6, stream[ch].offset_hz / 1.0e3,
               stream[ch].esn0_db);
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      channel_words(cfg[ch], words);
      harness.apb.write_check(harness.cfg_addr(ch, CFG_NCO_INC), words[CFG_NCO_INC/4]);
      harness.apb.write_check(harness.cfg_addr(ch, CFG_CFG), words[CFG_CFG/4]);
      harness.apb.read_check(harness.cfg_addr(ch, CFG_NCO_INC), words[CFG_NCO_INC/4]);
      harness.apb.read_check(harness.cfg_addr(ch, CFG_CFG), words[CFG_CFG/4]);
      harness.pending_cfg[ch] = cfg[ch];
      harness.apply(ch);
    end
  endtask

  // Runs the selected pattern behind the random step and a ready tail
  task automatic run_pattern();
    longint warm_cycles;
    if (!$value$plusargs("warm=%d", warm_cycles)) warm_cycles = pattern == "single" ? 0 : 100000;
    if (!$value$plusargs("stall_cycles=%d", stall_cycles)) stall_cycles = 120000;
    case (pattern)
      "random": after_random = STEP_TAIL;
      "long":   after_random = STEP_LONG;
      "short":  after_random = STEP_SHORT;
      "single": after_random = STEP_SINGLE;
      default: begin
        fail($sformatf("unknown pattern %s", pattern));
        return;
      end
    endcase
    harness.set_watchdog(warm_cycles + step_length(after_random) + TAIL_CYCLES + 400000);
    ready_rng = new(64'd9000 + 64'(stimulus_seed));
    harness.sink.set_always_ready();
    feeding   = 1'b1;
    measuring = 1'b1;
    if (warm_cycles > 0) next_step(STEP_RANDOM, warm_cycles);
    else if (after_random == STEP_TAIL) next_step(STEP_TAIL, TAIL_CYCLES);
    else next_step(after_random, step_length(after_random));
    while (step != STEP_DONE) begin
      harness.poll_states('1);
      repeat (5000) @(posedge harness.clk);
    end
  endtask

  // TREADY low share of every step, and the stalls that ran
  function automatic void report_steps();
    real share;
    for (int n = 0; n < STEPS; n++) begin
      if (step_cycles[n] == 0) continue;
      share = real'(step_low[n]) / real'(step_cycles[n]);
      $display("%s: %0d cycles, TREADY low on %0d (%0.2f%%)", step_name(step_e'(n)),
               step_cycles[n], step_low[n], 100.0 * share);
      if (low_max[n] > 0.0 && (share < low_min[n] || share > low_max[n]))
        fail($sformatf(
             "%s: TREADY low on %0.2f%% of cycles, outside %0.1f%% to %0.1f%%",
             step_name(
                 step_e'(n)
             ),
             100.0 * share,
             100.0 * low_min[n],
             100.0 * low_max[n]
             ));
    end
    foreach (stall_start[k])
    if (stall_length[k] >= 100 || stall_step[k] == STEP_SINGLE)
      $display(
          "stall %0d (%s): %0d cycles from cycle %0d, ingest FIFO peak %0d on channel %0d",
          k + 1,
          step_name(
              stall_step[k]
          ),
          stall_length[k],
          stall_start[k],
          stall_peak[k],
          stall_peak_channel[k]
      );
  endfunction

  initial begin
    channel_cfg_t cfg[NUM_CH];
    stream_cfg_t stream[NUM_CH];
    tb_rng rng;
    bit [NUM_CH-1:0] waiting;
    logic [31:0] sticky;
    logic [31:0] summary;
    longint end_cycle;
    int gaps;

    foreach (step_cycles[n]) begin
      step_cycles[n] = 0;
      step_low[n] = 0;
      low_min[n] = 0.0;
      low_max[n] = 0.0;
    end
    // A step whose TREADY low share lands outside these bounds fails, since
    // it no longer stands for the 10% load of its pattern
    low_min[STEP_LONG]  = 0.098;
    low_max[STEP_LONG]  = 0.104;
    low_min[STEP_SHORT] = 0.092;
    low_max[STEP_SHORT] = 0.112;

    if (!$value$plusargs("pattern=%s", pattern)) pattern = "";
    if (!$value$plusargs("seed=%d", stimulus_seed)) stimulus_seed = 1;
    if (!$value$plusargs("rate=%f", symbol_rate)) symbol_rate = 7.0e6;
    if (!$value$plusargs("drift=%f", drift_ppm)) drift_ppm = 0.0;
    if (!$value$plusargs("ready_low=%f", ready_low)) ready_low = 0.1;
    if (!$value$plusargs("track=%d", track_records)) track_records = 0;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 400000;
    harness.start("tb_top_throughput", 2000000);
    if (track_records > 0)
      harness.set_watchdog(
          longint'(real'(ACQ_LIMIT + track_records + 2000) * real'(CLOCK_KHZ) *
                                    1.0e3 / symbol_rate) + 400000);
    else harness.set_watchdog(run_cycles + 400000);
    harness.sink.keep_records = 1'b0;
    harness.sink.set_random_ready(ready_low);
    $display(
        "probe widths: ingest count %0d bits, interpolant count %0d bits, output count %0d bits",
        $bits(harness.dut.u_sample_path.u_ingest.count_r[0]),
        $bits(harness.dut.u_sample_path.u_fifo.count_r[0]),
        $bits(harness.dut.u_symbol_path.u_output.count_r));

    if (pattern != "") begin
      // Every channel adds, then the frames start
      harness.write_word(REG_IRQ_EVENT_EN, 32'(1) << OVERFLOW_BIT);
      harness.write_word(REG_IRQ_CH_EN, '1);
      harness.write_word(REG_CTRL, 32'd1);
      $display("stall pattern %s, stimulus seed %0d, frames of 32 samples every 575/14 cycles",
               pattern, stimulus_seed);
      add_frame_channels(cfg, stream);
      run_pattern();
      report_steps();
    end else begin
      // Every channel at the same rate, drift alternating in sign
      rng = new(64'd4242);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        cfg[ch] = recommended_cfg(MOD_QAM256, symbol_rate);
        harness.diagnostic_overrides(cfg[ch]);
        stream[ch] = default_stream(64'd300 + 64'(ch));
        stream[ch].esn0_db = 35.0;
        stream[ch].offset_hz = -20.0e3 + 40.0e3 * rng.uniform();
        stream[ch].drift_ppm = ch % 2 == 0 ? drift_ppm : -drift_ppm;
        harness.start_stream(ch, cfg[ch], stream[ch]);
      end
      $display(
          "32 channels of 256-QAM at %0.3f Msym/s, drift +-%0.1f ppm, TREADY low %0.0f%% of cycles",
          symbol_rate / 1.0e6, drift_ppm, 100.0 * ready_low);
      repeat (500) @(posedge harness.clk);
      for (int ch = 0; ch < NUM_CH; ch++) harness.add_channel(ch, cfg[ch]);
      measuring = 1'b1;

      // Fixed length, or until every channel has its valid records
      if (track_records > 0) begin
        waiting = '1;
        while (waiting != 0) begin
          harness.poll_states(waiting);
          for (int ch = 0; ch < NUM_CH; ch++) begin
            if (!waiting[ch]) continue;
            if (harness.valid_out[ch] >= track_records || harness.symbols_since_add(
                    ch
                ) >= ACQ_LIMIT + track_records)
              waiting[ch] = 1'b0;
          end
          repeat (2000) @(posedge harness.clk);
        end
      end else begin
        end_cycle = harness.cycle + run_cycles;
        while (harness.cycle < end_cycle) begin
          harness.poll_states('1);
          repeat (5000) @(posedge harness.clk);
        end
      end
    end
    measuring = 1'b0;

    // Overflow, gaps and record counts
    gaps = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      int expected;
      harness.read_word(harness.sticky_addr(ch), sticky);
      if (sticky[OVERFLOW_BIT])
        fail($sformatf(
             "channel %0d: OVERFLOW sticky bit set%s",
             ch,
             ingest_drop[ch] < 0 ? "" : $sformatf(
                 ", first sample at a full ingest FIFO in cycle %0d, %s",
                 ingest_drop[ch],
                 stall_text(
                     ingest_drop[ch]
                 )
             )
             ));
      if (harness.gap_out[ch] != 0)
        fail($sformatf("channel %0d: %0d records with GAP", ch, harness.gap_out[ch]));
      gaps += harness.gap_out[ch];
      if (pattern != "")
        expected = int'(real'(fed[ch]) * harness.active_cfg[ch].symbol_rate / SAMPLE_RATE);
      else
        expected = int'(real'(harness.cycle - harness.add_cycle[ch]) / harness.cycles_per_symbol(
            ch
        ) * (1.0 + stream[ch].drift_ppm * 1.0e-6));
      if (harness.records_out[ch] < expected - 300 || harness.records_out[ch] > expected + 10)
        fail($sformatf(
             "channel %0d: %0d records for about %0d symbols", ch, harness.records_out[ch], expected
             ));
      if (track_records > 0 && harness.valid_out[ch] < track_records)
        fail($sformatf(
             "channel %0d: %0d valid records, %0d needed", ch, harness.valid_out[ch], track_records
             ));
    end
    if (pattern != "") begin
      harness.read_word(REG_IRQ_SUMMARY, summary);
      if (summary != 0) fail($sformatf("IRQ_SUMMARY 0x%08h", summary));
      if (harness.irq !== 1'b0) fail("o_irq high at the end of the run");
    end

    // Valid decisions in order against the sent symbols
    for (int ch = 0; ch < NUM_CH; ch++) harness.judge_decisions(ch, 1'b1);

    if (pattern != "") begin
      string text;
      text = "";
      foreach (ingest_peak[c]) text = {text, $sformatf(" %0d", ingest_peak[c])};
      $display("ingest FIFO peak by channel:%s", text);
    end
    $display(
        "high-water marks: ingest FIFO %0d of %0d, interpolant FIFO %0d of %0d, output FIFO %0d of %0d",
        peak_of(ingest_peak), INGEST_DEPTH, peak_of(interp_peak), INTERP_DEPTH, output_peak,
        OUT_FIFO_DEPTH);
    $display(
        "symbol scheduler load %0.1f%% mean, %0.1f%% peak over %0d cycles, %0d cycles measured",
        200.0 * real'(jobs) / real'(probe_cycles), 100.0 * load_peak, LOAD_WINDOW, probe_cycles);
    $display("%0d records out, %0d with GAP, TREADY low on %0d cycles", harness.sink.total, gaps,
             harness.sink.ready_low_cycles);
    harness.finish();
  end

endmodule
