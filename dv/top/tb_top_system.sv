module tb_top_system;

  import sdm_pkg::*;
  import sdm_regs_pkg::*;
  import sdm_tb_pkg::*;
  import top_harness_pkg::*;

  localparam int ACQ_LIMIT = 50000;  // symbols from the add to TRACK
  localparam int TARGET_PERCENT = 98;

  // Pending words at reset, CFG to OCC, which are the recommended settings
  localparam logic [31:0] CHANNEL_RESET[13] = '{
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h1000_0400,
      32'h9200_9C40,
      32'h0400_0000,
      32'h0800_0000,
      32'h0000_199A,
      32'h0000_0000,
      32'h0010_0000,
      32'h0000_0010
  };

  top_harness harness ();

  string test;
  int poll_cycles;

  function automatic void fail(string text);
    harness.fail(text);
  endfunction

  function automatic bit [NUM_CH-1:0] mask_below(int channels);
    return channels >= NUM_CH ? '1 : (NUM_CH'(1) << channels) - 1;
  endfunction

  function automatic det_e detector_from_plusarg();
    string name;
    if (!$value$plusargs("det=%s", name)) name = "pd";
    if (name == "pd") return DET_PD;
    if (name == "cpd") return DET_CPD;
    if (name == "dd") return DET_DD;
    fail($sformatf("+det=%s is not pd, cpd or dd", name));
    return DET_PD;
  endfunction

  // Streams first, so samples run before each add and are discarded until then
  task automatic start_channels(bit [NUM_CH-1:0] mask, channel_cfg_t cfg[NUM_CH],
                                stream_cfg_t stream[NUM_CH]);
    for (int ch = 0; ch < NUM_CH; ch++) if (mask[ch]) harness.start_stream(ch, cfg[ch], stream[ch]);
    repeat (500) @(posedge harness.clk);
    for (int ch = 0; ch < NUM_CH; ch++) if (mask[ch]) harness.add_channel(ch, cfg[ch]);
  endtask

  // ACQUISITION BATCH
  task automatic run_batch();
    channel_cfg_t cfg[NUM_CH];
    stream_cfg_t stream[NUM_CH];
    bit [NUM_CH-1:0] mask, waiting;
    int batch, channels, acquired, missed;
    det_e detector;
    tb_rng offsets;
    string results;
    int results_fd;
    channel_status_t status;

    if (!$value$plusargs("batch=%d", batch)) batch = 1;
    if (!$value$plusargs("channels=%d", channels)) channels = NUM_CH;
    detector = detector_from_plusarg();
    mask = mask_below(channels);
    offsets = new(64'(batch) * 64'd1000003 + 64'd17);
    harness.set_watchdog(longint'(real'(ACQ_LIMIT + 2000) * 115.0) + 400000);
    harness.sink.keep_records = 1'b0;
    harness.sink.set_allowed_channels(mask);

    for (int ch = 0; ch < NUM_CH; ch++) begin
      cfg[ch] = recommended_cfg(MOD_QAM256, 5.0e6, detector);
      harness.diagnostic_overrides(cfg[ch]);
      stream[ch] = default_stream(64'(batch) * 1000 + 64'(ch) + 1);
      stream[ch].esn0_db = 30.0;
      stream[ch].offset_hz = -300.0e3 + 600.0e3 * offsets.uniform();
    end
    $display("acquisition batch %0d, %0d channels, detector %s, 256-QAM at 5 Msym/s and 30 dB",
             batch, channels, detector.name());
    start_channels(mask, cfg, stream);

    // Every channel ends at its first TRACK read or at the symbol limit
    waiting = mask;
    while (waiting != 0) begin
      harness.poll_states(waiting);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!waiting[ch]) continue;
        if (harness.first_track[ch] >= 0 || harness.symbols_since_add(ch) >= ACQ_LIMIT)
          waiting[ch] = 1'b0;
      end
      repeat (poll_cycles) @(posedge harness.clk);
    end

    // Results
    if (!$value$plusargs("results=%s", results)) results = "";
    results_fd = results == "" ? 0 : $fopen(results, "w");
    if (results != "" && results_fd == 0) fail($sformatf("cannot open %s", results));
    acquired = 0;
    missed   = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      bit hit;
      if (!mask[ch]) continue;
      hit = harness.first_track[ch] >= 0 && harness.first_track[ch] <= ACQ_LIMIT;
      if (hit) begin
        acquired++;
        $display("batch %0d channel %2d seed %0d offset %9.1f Hz: TRACK at symbol %0d", batch, ch,
                 stream[ch].seed, stream[ch].offset_hz, harness.first_track[ch]);
      end else begin
        missed++;
        harness.read_status(ch, status);
        $display(
            "MISS batch %0d channel %2d seed %0d offset %9.1f Hz: no TRACK within %0d symbols, %s",
            batch, ch, stream[ch].seed, stream[ch].offset_hz, ACQ_LIMIT, harness.status_text(
            ch, status));
      end
      if (results_fd != 0)
        $fdisplay(
            results_fd,
            "%0d %0d %0d %0.1f %s %0d",
            batch,
            ch,
            stream[ch].seed,
            stream[ch].offset_hz,
            hit ? "track" : "miss",
            hit ? harness.first_track[ch] : longint'(ACQ_LIMIT)
        );
    end
    if (results_fd != 0) $fclose(results_fd);

    // Valid records so far must carry the sent symbols
    for (int ch = 0; ch < NUM_CH; ch++) if (mask[ch]) harness.judge_decisions(ch, 1'b0);

    $display("acquired %0d of %0d (%0.1f%%), %0d missed, target %0d%%", acquired, channels,
             100.0 * real'(acquired) / real'(channels), missed, TARGET_PERCENT);

    // Batches of a longer run are counted together from their result files
    if ($test$plusargs("count_only")) return;
    if (acquired * 100 < TARGET_PERCENT * channels)
      fail($sformatf(
           "%0d of %0d acquisitions is below the %0d%% target", acquired, channels, TARGET_PERCENT
           ));
  endtask

  // RESET IN MID-TRAFFIC
  task automatic run_reset();
    channel_cfg_t cfg[NUM_CH];
    stream_cfg_t stream[NUM_CH];
    bit [NUM_CH-1:0] mask;
    int traffic_cycles, records_before, records_after;
    logic [31:0] value;
    logic error;
    bit polling;
    bit in_flight;
    tb_rng rng;
    longint reset_cycle;

    if (!$value$plusargs("traffic=%d", traffic_cycles)) traffic_cycles = 150000;
    rng = new(64'd77);
    harness.set_watchdog(4 * traffic_cycles + 400000);
    harness.sink.keep_records = 1'b0;
    harness.sink.set_random_ready(0.1);

    // Every channel at 7 Msym/s, channel 31 added without samples so LOS by
    // timeout raises the interrupt before the reset
    mask = '1;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      cfg[ch] = recommended_cfg(MOD_QAM256, 7.0e6);
      stream[ch] = default_stream(64'd500 + 64'(ch));
      stream[ch].offset_hz = -20.0e3 + 40.0e3 * rng.uniform();
    end
    harness.write_word(REG_IRQ_CH_EN, '1);
    harness.write_word(REG_IRQ_EVENT_EN, 32'h7FFF);
    harness.write_word(REG_CTRL, 32'h1);
    for (int ch = 0; ch < NUM_CH - 1; ch++) harness.start_stream(ch, cfg[ch], stream[ch]);
    repeat (500) @(posedge harness.clk);
    for (int ch = 0; ch < NUM_CH; ch++) harness.add_channel(ch, cfg[ch]);

    // Traffic with a status poll running when reset comes
    repeat (traffic_cycles) @(posedge harness.clk);
    records_before = harness.sink.total;
    if (harness.irq !== 1'b1) fail("o_irq low before the reset with LOS raised on channel 31");
    polling = 1'b1;
    fork
      while (polling) begin
        harness.apb.read(harness.status_addr(int'(rng.below(NUM_CH)), STAT_STATE), value, error);
      end
      begin
        repeat (int'(rng.below(200)) + 50) @(posedge harness.clk);
        reset_cycle = harness.cycle;
        harness.reset_assert();
        in_flight = harness.apb.in_transfer;
        polling   = 1'b0;
      end
    join
    $display("reset at cycle %0d after %0d records, %0d APB transfers, one in flight %0d",
             reset_cycle, records_before, harness.apb.transfers, in_flight);
    if (!in_flight) fail("no APB transfer was in flight when reset came");
    repeat (15) @(posedge harness.clk);
    for (int ch = 0; ch < NUM_CH - 1; ch++) harness.judge_decisions(ch, 1'b0);

    // First cycle out of reset: an ID read and a transfer, then every status
    // word of every channel
    harness.reset_release(1'b1);
    records_after = harness.sink.total;
    for (int ch = 0; ch < NUM_CH; ch++)
      harness.apb.read_check(harness.status_addr(ch, STAT_STATE), '0);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int n = 1; n < STATUS_WORDS; n++)
      harness.apb.read_check(harness.status_addr(ch, 6'(4 * n)), '0);
      harness.apb.read_check(harness.sticky_addr(ch), '0);
      foreach (CHANNEL_RESET[n])
      harness.apb.read_check(harness.cfg_addr(ch, 6'(4 * n)), CHANNEL_RESET[n]);
    end

    // Global registers at their reset values
    harness.apb.read_check(REG_CTRL, '0);
    harness.apb.read_check(REG_CH_ACTIVE, '0);
    harness.apb.read_check(REG_APPLY_PENDING, '0);
    harness.apb.read_check(REG_IRQ_SUMMARY, '0);
    harness.apb.read_check(REG_IRQ_CH_EN, '0);
    harness.apb.read_check(REG_IRQ_EVENT_EN, '0);
    harness.apb.read_check(REG_PARITY_INJECT, '0);
    harness.apb.read_check(REG_STATS_WINDOW, STATS_WINDOW_RESET);
    harness.apb.read_check(REG_TIMING_LOOP, TIMING_LOOP_RESET);
    harness.apb.read_check(REG_EQ_STEP, EQ_STEP_RESET);
    harness.apb.read_check(REG_EQ_PHASE, EQ_PHASE_RESET);
    harness.apb.read_check(REG_EQ_DIVERGE, EQ_DIVERGE_RESET);
    harness.apb.read_check(REG_AGC_LOOP, AGC_LOOP_RESET);
    harness.apb.read_check(REG_HIT_DETECT, HIT_DETECT_RESET);
    for (int n = 0; n < 4; n++)
      harness.apb.read_check(REG_PROFILE0 + ADDR_W'(4 * n),
                             n == 1 ? 32'h1644_0C81 : 32'h1643_0861);
    if (harness.irq !== 1'b0) fail("o_irq high after reset");
    if (harness.sink.total != records_after)
      fail($sformatf(
           "%0d records left the design after reset with every channel disabled",
           harness.sink.total - records_after
           ));

    // The channels come back and carry records again
    for (int ch = 0; ch < NUM_CH - 1; ch++) harness.add_channel(ch, cfg[ch]);
    repeat (traffic_cycles / 2) @(posedge harness.clk);
    for (int ch = 0; ch < NUM_CH - 1; ch++) begin
      int expected;
      expected = int'(real'(traffic_cycles / 2) / harness.cycles_per_symbol(ch));
      if (harness.records_out[ch] < expected - 200 || harness.records_out[ch] > expected + 10)
        fail($sformatf(
             "channel %0d: %0d records after the re-add, expected about %0d less the hold-back",
             ch,
             harness.records_out[ch],
             expected
             ));
    end
    $display("%0d records after the re-add, %0d cycles", harness.sink.total - records_after,
             harness.cycle);
    for (int ch = 0; ch < NUM_CH - 1; ch++) harness.judge_decisions(ch, 1'b0);
  endtask

  // CHANNEL AT THE RESET VALUES
  // Writes only the words the register map leaves to software (CFG,
  // NCO_INC and LOS.POWER), reads
  // every word back against its reset value and adds the channel
  task automatic add_at_reset_values(int ch, channel_cfg_t cfg);
    logic [31:0] words[13];
    logic [31:0] want;
    bit written[13];
    channel_words(cfg, words);
    foreach (written[n]) written[n] = 1'b0;
    written[CFG_NCO_INC/4] = 1'b1;
    words[CFG_LOS/4] = {CHANNEL_RESET[CFG_LOS/4][31:16], words[CFG_LOS/4][15:0]};
    written[CFG_LOS/4] = 1'b1;
    for (int n = 1; n < 13; n++)
      if (written[n]) harness.apb.write_check(harness.cfg_addr(ch, 6'(4 * n)), words[n]);
    harness.apb.write_check(harness.cfg_addr(ch, CFG_CFG), words[CFG_CFG/4]);
    written[CFG_CFG/4] = 1'b1;
    foreach (CHANNEL_RESET[n]) begin
      want = written[n] ? words[n] : CHANNEL_RESET[n];
      harness.apb.read_check(harness.cfg_addr(ch, 6'(4 * n)), want);
    end
    harness.pending_cfg[ch] = cfg;
    harness.apply(ch);
  endtask

  // WRONG VALID RECORDS AT THE RESET VALUES
  // One 256-QAM channel with every valid record checked from the first one on
  task automatic run_corrupt();
    localparam int CH = 0;
    channel_cfg_t cfg;
    stream_cfg_t stream;
    int valid_needed;
    longint limit;
    channel_status_t status;

    if (!$value$plusargs("valid=%d", valid_needed)) valid_needed = 3000;
    limit = ACQ_LIMIT + 4 * valid_needed;
    harness.set_watchdog(longint'(real'(limit + 2000) * 115.0) + 400000);
    harness.sink.keep_records = 1'b0;
    harness.sink.set_allowed_channels(NUM_CH'(1) << CH);

    cfg = recommended_cfg(MOD_QAM256, 5.0e6);
    stream = default_stream(64'd4242);
    stream.esn0_db = 30.0;
    stream.offset_hz = -250.0e3;
    stream.drift_ppm = 20.0;
    $display("channel %0d: 256-QAM at 5 Msym/s, Es/N0 %0.1f dB, %0.1f kHz, %0.1f ppm, reset values",
             CH, stream.esn0_db, stream.offset_hz / 1.0e3, stream.drift_ppm);
    harness.start_stream(CH, cfg, stream);
    repeat (500) @(posedge harness.clk);
    add_at_reset_values(CH, cfg);

    while (harness.valid_out[CH] < valid_needed && harness.symbols_since_add(CH) < limit) begin
      harness.poll_states(NUM_CH'(1) << CH);
      repeat (poll_cycles) @(posedge harness.clk);
    end
    harness.read_status(CH, status);
    $display("%s, TRACK at symbol %0d, first valid record %0d, %0d valid records", harness.status_text(
             CH, status), harness.first_track[CH], harness.first_valid[CH], harness.valid_out[CH]);
    harness.judge_decisions(CH, 1'b0);
    if (harness.check[CH].checked < valid_needed)
      fail($sformatf("channel %0d: %0d valid records checked within %0d symbols, %0d asked for", CH,
                     harness.check[CH].checked, limit, valid_needed));
  endtask

  // RESET VALUES AT EVERY RATE
  // Channels written with CFG, NCO_INC and LOS.POWER alone, 300 kHz off either way at four
  // rates, must track on the true offset. The last two lie beyond the reset limit of
  // 350 kHz. The lock detector can take them to TRACK, but lock qualification must refuse
  // them, so they raise ALIAS and send no valid record.
  task automatic run_reset_rates();
    localparam int CHANNELS = 10;
    localparam int IN_LIMIT = 8;
    localparam real LOOP_TOLERANCE_HZ = 1.0e3;
    real rates[CHANNELS] = '{
        1.0e6,
        1.0e6,
        3.0e6,
        3.0e6,
        5.0e6,
        5.0e6,
        6.952e6,
        6.952e6,
        5.0e6,
        6.952e6
    };
    real hz[CHANNELS] = '{
        300.0e3,
        -300.0e3,
        300.0e3,
        -300.0e3,
        300.0e3,
        -300.0e3,
        300.0e3,
        -300.0e3,
        400.0e3,
        -400.0e3
    };
    channel_cfg_t cfg[CHANNELS];
    stream_cfg_t stream;
    channel_status_t status;
    bit [NUM_CH-1:0] mask, waiting;
    int valid_needed;
    longint limit;
    real loop_hz;

    if (!$value$plusargs("valid=%d", valid_needed)) valid_needed = 2000;
    limit = ACQ_LIMIT + 2 * valid_needed;
    harness.set_watchdog(longint'(real'(limit + 2000) * 575.0) + 400000);
    harness.sink.keep_records = 1'b0;
    mask = mask_below(CHANNELS);
    harness.sink.set_allowed_channels(mask);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      cfg[ch] = recommended_cfg(MOD_QAM256, rates[ch]);
      stream = default_stream(64'd3300 + 64'(ch));
      stream.esn0_db = 40.0;
      stream.offset_hz = hz[ch];
      $display("channel %0d: 256-QAM at %0.3f Msym/s, Es/N0 %0.1f dB, %0.1f kHz, reset values", ch,
               rates[ch] / 1.0e6, stream.esn0_db, stream.offset_hz / 1.0e3);
      harness.start_stream(ch, cfg[ch], stream);
    end
    repeat (500) @(posedge harness.clk);
    for (int ch = 0; ch < CHANNELS; ch++) add_at_reset_values(ch, cfg[ch]);

    // The refused channels run as long as the slowest channel that tracks
    waiting = mask_below(IN_LIMIT);
    while (waiting != 0) begin
      harness.poll_states(mask);
      for (int ch = 0; ch < IN_LIMIT; ch++) begin
        if (!waiting[ch]) continue;
        if (harness.valid_out[ch] >= valid_needed || harness.symbols_since_add(ch) >= limit)
          waiting[ch] = 1'b0;
      end
      repeat (poll_cycles) @(posedge harness.clk);
    end

    // Results
    for (int ch = 0; ch < CHANNELS; ch++) begin
      harness.read_status(ch, status);
      loop_hz = carrier_hz(status.word[STAT_LOOP_FREQ/4], rates[ch]);
      $display("%s, TRACK at symbol %0d, %0d valid records, %0d symbols", harness.status_text(
               ch, status), harness.first_track[ch], harness.valid_out[ch],
               harness.symbols_since_add(ch));
      if (ch < IN_LIMIT) begin
        if (harness.first_track[ch] < 0 || harness.first_track[ch] > ACQ_LIMIT)
          fail($sformatf("channel %0d at %0.3f Msym/s, %0.1f kHz: no TRACK within %0d symbols",
                         ch, rates[ch] / 1.0e6, hz[ch] / 1.0e3, ACQ_LIMIT));
        else if (status.word[STAT_STATE/4][2:0] != 3'(ST_TRACK) ||
                 loop_hz < hz[ch] - LOOP_TOLERANCE_HZ || loop_hz > hz[ch] + LOOP_TOLERANCE_HZ)
          fail($sformatf("channel %0d at %0.3f Msym/s, %0.1f kHz: %s with LOOP_FREQ %0.1f Hz at the end",
                         ch, rates[ch] / 1.0e6, hz[ch] / 1.0e3,
                         state_name(status.word[STAT_STATE/4][2:0]), loop_hz));
        harness.judge_decisions(ch, 1'b0);
        if (harness.check[ch].checked < valid_needed)
          fail($sformatf("channel %0d: %0d valid records checked, %0d asked for", ch,
                         harness.check[ch].checked, valid_needed));
      end else begin
        if (harness.valid_out[ch] != 0 || status.sticky[EVT_LOCK])
          fail($sformatf("channel %0d at %0.1f kHz, beyond the limit: %0d valid records, STICKY 0x%04h",
                         ch, hz[ch] / 1.0e3, harness.valid_out[ch], status.sticky[15:0]));
        if (!status.sticky[EVT_ALIAS])
          fail($sformatf("channel %0d at %0.1f kHz, beyond the limit: no ALIAS sticky bit", ch,
                         hz[ch] / 1.0e3));
      end
    end
  endtask

  // QPSK ON THE COMMON GRID
  // A QPSK channel at 6.952 Msym/s must reach TRACK, and the equalized
  // output of its last records must sit at +-512 on each axis. The RMS
  // magnitude of the last records over sqrt(2) may miss 512 by
  // GRID_TOLERANCE, a gain error whose MER floor (26 dB) lies far above the
  // channel's Es/N0. It is taken over every record, valid or not, and is
  // blind to the carrier phase, so a channel that never tracks is measured
  // too.
  task automatic run_qpsk_grid();
    localparam int CH = 3;
    localparam int TAIL = 2000;
    localparam real GRID_TOLERANCE = 0.05;
    channel_cfg_t cfg;
    stream_cfg_t stream;
    channel_status_t status;
    int valid_needed, taken;
    longint limit;
    real power, level;
    record_t record;

    if (!$value$plusargs("valid=%d", valid_needed)) valid_needed = 6000;
    limit = ACQ_LIMIT + 2 * valid_needed;
    harness.set_watchdog(longint'(real'(limit + 2000) * 83.0) + 400000);
    harness.sink.keep_records = 1'b1;
    harness.sink.set_allowed_channels(NUM_CH'(1) << CH);

    cfg = recommended_cfg(MOD_QPSK, 6.952e6);
    stream = default_stream(64'd6952);
    stream.esn0_db = 20.0;
    stream.offset_hz = 20.0e3;
    $display("channel %0d: QPSK at 6.952 Msym/s, Es/N0 %0.1f dB, %0.1f kHz, reset values", CH,
             stream.esn0_db, stream.offset_hz / 1.0e3);
    harness.start_stream(CH, cfg, stream);
    repeat (500) @(posedge harness.clk);
    add_at_reset_values(CH, cfg);

    while (harness.valid_out[CH] < valid_needed && harness.symbols_since_add(CH) < limit) begin
      harness.poll_states(NUM_CH'(1) << CH);
      repeat (poll_cycles) @(posedge harness.clk);
    end
    harness.read_status(CH, status);
    $display("%s, TRACK at symbol %0d, first valid record %0d, %0d valid records",
             harness.status_text(CH, status), harness.first_track[CH], harness.first_valid[CH],
             harness.valid_out[CH]);
    if (harness.first_track[CH] < 0 || harness.first_track[CH] > ACQ_LIMIT)
      fail($sformatf("channel %0d: no TRACK within %0d symbols", CH, ACQ_LIMIT));

    // Level of the last records
    power = 0.0;
    taken = 0;
    for (int n = harness.sink.records[CH].size() - 1; n >= 0 && taken < TAIL; n--) begin
      record = harness.sink.records[CH][n];
      power += real'(record.eq_i) ** 2 + real'(record.eq_q) ** 2;
      taken++;
    end
    if (taken < TAIL) begin
      fail($sformatf("channel %0d: %0d records to measure, %0d needed", CH, taken, TAIL));
    end else begin
      level = $sqrt(power / real'(taken) / 2.0);
      $display("channel %0d: level %0.1f over the last %0d records, grid 512", CH, level, taken);
      if (level < 512.0 * (1.0 - GRID_TOLERANCE) || level > 512.0 * (1.0 + GRID_TOLERANCE))
        fail($sformatf("channel %0d: level %0.1f is off the grid level 512", CH, level));
    end
    harness.judge_decisions(CH, 1'b0);
  endtask

  // RS/4 ALIAS
  // The offsets nearest Rs/4 +- 50 kHz within +-300 kHz, where a loop at
  // the wrong quarter would rotate every symbol by 90 degrees
  task automatic run_alias();
    channel_cfg_t cfg[NUM_CH];
    stream_cfg_t stream[NUM_CH];
    bit [NUM_CH-1:0] mask, waiting;
    real rates[10] = '{1.0e6, 1.0e6, 1.0e6, 1.0e6, 1.0e6, 1.0e6, 2.0e6, 2.0e6, 2.0e6, 2.0e6};
    real hz[10] = '{
        200.0e3,
        250.0e3,
        300.0e3,
        -200.0e3,
        -250.0e3,
        -300.0e3,
        250.0e3,
        300.0e3,
        -250.0e3,
        -300.0e3
    };
    int valid_needed;
    channel_status_t status;

    if (!$value$plusargs("valid=%d", valid_needed)) valid_needed = 5000;
    harness.set_watchdog(longint'(real'(ACQ_LIMIT + valid_needed + 2000) * 575.0) + 400000);
    harness.sink.keep_records = 1'b0;
    mask = '0;
    foreach (rates[n]) begin
      mask[n] = 1'b1;
      cfg[n]  = recommended_cfg(MOD_QAM256, rates[n]);
      harness.diagnostic_overrides(cfg[n]);
      stream[n] = default_stream(64'd900 + 64'(n));
      stream[n].offset_hz = hz[n];
      $display("channel %0d: %0.1f Msym/s, offset %0.1f kHz (%0.3f Rs)", n, rates[n] / 1.0e6,
               hz[n] / 1.0e3, hz[n] / rates[n]);
    end
    harness.sink.set_allowed_channels(mask);
    start_channels(mask, cfg, stream);

    waiting = mask;
    while (waiting != 0) begin
      harness.poll_states(waiting);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!waiting[ch]) continue;
        if (harness.valid_out[ch] >= valid_needed || harness.symbols_since_add(
                ch
            ) >= ACQ_LIMIT + valid_needed)
          waiting[ch] = 1'b0;
      end
      repeat (poll_cycles) @(posedge harness.clk);
    end

    foreach (rates[n]) begin
      harness.read_status(n, status);
      $display("%s", harness.status_text(n, status));
      if (harness.valid_out[n] == 0)
        fail($sformatf("channel %0d gave no valid record to check", n));
      harness.judge_decisions(n, 1'b0);
    end
  endtask

  // TRACKING MER
  // From the first valid record on, the next +window records of each
  // channel (20,000 unless given) are measured against the sent symbols at
  // the lock's rotation. The channels are written at the reset values.
  // The valid decisions of the window are judged against the allowance for
  // the window's own count, as well as over the whole run, so that a longer
  // run cannot dilute the errors of the window.
  // With +late, a second window of as many records starts that many records
  // after the TRACK entry that precedes the first valid record. It shows how
  // the MER settles. Its MER is printed but not judged, its valid decisions
  // are judged as above, and the run goes on until it has passed.
  task automatic run_mer();
    localparam int CASES = 4;
    channel_cfg_t cfg[NUM_CH];
    stream_cfg_t stream[NUM_CH];
    bit [NUM_CH-1:0] mask, waiting, cleared, judged, late_open;
    mod_e modulations[CASES] = '{MOD_QAM256, MOD_QAM256, MOD_QAM1024, MOD_QAM1024};
    real rates[CASES] = '{5.0e6, 6.952e6, 5.0e6, 6.952e6};
    real esn0[CASES] = '{35.0, 35.0, 38.0, 38.0};
    int window;
    int late;
    int left_track[CASES];
    int late_left_track[CASES];
    int track_exits[CASES];  // TRACK to another state, over the whole run
    longint track_record[CASES];  // records out at the last TRACK entry before the window
    logic [2:0] state_before[CASES];
    longint records_before[CASES];  // records out at the poll before
    logic [31:0] sticky_at_end[CASES];
    logic [31:0] sticky_late[CASES];
    logic [31:0] value;
    real drift;
    real mer, field_mer;
    longint allowed;
    decision_check check;

    if (!$value$plusargs("drift=%f", drift)) drift = 5.0;
    if (!$value$plusargs("window=%d", window)) window = 20000;
    if (!$value$plusargs("late=%d", late)) late = 0;
    harness.set_watchdog(longint'(real'(ACQ_LIMIT + late + window + 2000) * 115.0) + 400000);
    harness.sink.keep_records = 1'b0;
    mask = '0;
    for (int n = 0; n < CASES; n++) begin
      mask[n] = 1'b1;
      cfg[n] = recommended_cfg(modulations[n], rates[n]);
      stream[n] = default_stream(64'd700 + 64'(n));
      stream[n].esn0_db = esn0[n];
      stream[n].offset_hz = 20.0e3;
      stream[n].drift_ppm = drift;
      left_track[n] = 0;
      late_left_track[n] = 0;
      track_exits[n] = 0;
      track_record[n] = -1;
      state_before[n] = '0;
      records_before[n] = 0;
      sticky_at_end[n] = '0;
      sticky_late[n] = '0;
    end
    harness.sink.set_allowed_channels(mask);
    for (int n = 0; n < CASES; n++) harness.start_stream(n, cfg[n], stream[n]);
    repeat (500) @(posedge harness.clk);
    for (int n = 0; n < CASES; n++) add_at_reset_values(n, cfg[n]);
    for (int n = 0; n < CASES; n++) harness.check[n].window_auto = window;

    // Sticky bits are cleared once the first valid record has left, so the
    // ones read at the end were raised inside the window. They are cleared
    // again where the late window starts, or at the end of the first window
    // where the two overlap, in which case the late window also reports the
    // events of the first.
    waiting = mask;
    cleared = '0;
    judged = '0;
    late_open = '0;
    while (waiting != 0) begin
      harness.poll_states(waiting);
      for (int n = 0; n < CASES; n++) begin
        if (!waiting[n]) continue;
        check = harness.check[n];
        // A lock lost before the first valid record moves the late window.
        // The first valid record may leave between the TRACK entry and the
        // poll that sees it.
        if (harness.last_state[n] == 3'(ST_TRACK) && state_before[n] != 3'(ST_TRACK) &&
            (check.window.first < 0 || check.window.first >= records_before[n])) begin
          track_record[n] = check.records;
          if (late > 0) check.late.place(track_record[n] + late, window);
        end
        if (state_before[n] == 3'(ST_TRACK) && harness.last_state[n] != 3'(ST_TRACK))
          track_exits[n]++;
        state_before[n] = harness.last_state[n];
        records_before[n] = check.records;
        if (check.late.first >= 0 && check.records >= check.late.first && !late_open[n]) begin
          late_open[n] = 1'b1;
          if (judged[n]) begin
            harness.read_word(harness.sticky_addr(n), value);
            harness.write_word(harness.sticky_addr(n), value);
          end
        end
        if (check.window.first >= 0 && !cleared[n]) begin
          harness.read_word(harness.sticky_addr(n), value);
          harness.write_word(harness.sticky_addr(n), value);
          cleared[n] = 1'b1;
        end else if (cleared[n] && !judged[n] && harness.last_state[n] != 3'(ST_TRACK)) begin
          left_track[n]++;
        end
        if (!judged[n] && (check.window_done() || harness.symbols_since_add(n) >= ACQ_LIMIT + window))
        begin
          harness.read_word(harness.sticky_addr(n), sticky_at_end[n]);
          harness.write_word(harness.sticky_addr(n), sticky_at_end[n]);
          if (late_open[n]) sticky_late[n] = sticky_at_end[n];
          judged[n] = 1'b1;
        end
        if (check.late.holds(check.records) && harness.last_state[n] != 3'(ST_TRACK))
          late_left_track[n]++;
        if (judged[n] && (late == 0 || check.late.done(check.records) ||
                          harness.symbols_since_add(n) >= ACQ_LIMIT + late + window)) begin
          if (late > 0) begin
            harness.read_word(harness.sticky_addr(n), value);
            sticky_late[n] |= value;
          end
          waiting[n] = 1'b0;
        end
      end
      repeat (poll_cycles) @(posedge harness.clk);
    end

    // Results
    for (int n = 0; n < CASES; n++) begin
      logic [31:0] events;
      harness.judge_decisions(n, 1'b0);
      check = harness.check[n];
      if (!check.window_done()) begin
        fail($sformatf(
             "channel %0d: %s at %0.3f Msym/s gave no %0d records after its first valid one",
             n,
             modulations[n].name(),
             rates[n] / 1.0e6,
             window
             ));
        continue;
      end
      events = sticky_at_end[n] & ~(32'(1) << EVT_LOCK);
      mer = check.window_mer();
      field_mer = check.window.decision_mer(modulations[n]);
      $display(
          "MER %s at %0.3f Msym/s, %0.1f ppm, Es/N0 %0.1f dB: %0.2f dB against the sent symbols (%0.2f dB from the error fields), target %0.1f dB, records %0d to %0d, %0d invalid, %0d wrong decisions, events 0x%04h, %0d polls out of TRACK",
          modulations[n].name(), rates[n] / 1.0e6, drift, esn0[n], mer, field_mer, esn0[n] - 1.0,
          check.window.first, check.window.first + window - 1, check.window.invalid,
          check.window.wrong, events[15:0], left_track[n]);
      $display(
          "channel %0d: TRACK read at record %0d (first at symbol %0d), window from record %0d, %0d records after that TRACK entry, %0d TRACK exits in the run",
          n, track_record[n], harness.first_track[n], check.window.first,
          check.window.first - track_record[n], track_exits[n]);
      allowed = wrong_allowance(modulations[n], check.esn0_db, check.window.checked);
      $display("channel %0d: %0d wrong of %0d checked in the window, %0d allowed by the noise", n,
               check.window.wrong, check.window.checked, allowed);
      if (check.window.wrong > allowed)
        fail($sformatf("channel %0d: %0d wrong valid decisions in the window, at most %0d allowed",
                       n, check.window.wrong, allowed));
      if (late > 0) begin
        if (check.late.done(check.records)) begin
          allowed = wrong_allowance(modulations[n], check.esn0_db, check.late.checked);
          $display(
              "late window of channel %0d, records %0d to %0d (%0d after that TRACK entry): MER %0.2f dB against the sent symbols (%0.2f dB from the error fields), %0d invalid, %0d wrong decisions, events 0x%04h, %0d polls out of TRACK",
              n, check.late.first, check.late.first + window - 1, late, check.late.mer(modulations[n]),
              check.late.decision_mer(modulations[n]), check.late.invalid, check.late.wrong,
              sticky_late[n][15:0] & ~(16'(1) << EVT_LOCK), late_left_track[n]);
          if (check.late.wrong > allowed)
            fail($sformatf(
                 "channel %0d: %0d wrong valid decisions in the late window, at most %0d allowed",
                 n, check.late.wrong, allowed));
        end else
          fail($sformatf("channel %0d: the late window from record %0d was not reached", n,
                         check.late.first));
      end
      if (check.window.invalid != 0)
        fail($sformatf("channel %0d: %0d invalid records in the window", n, check.window.invalid));
      if (events != 0 || left_track[n] != 0)
        fail($sformatf("channel %0d: events 0x%04h and %0d polls out of TRACK in the window", n,
                       events[15:0], left_track[n]));
      if (mer < esn0[n] - 1.0)
        fail($sformatf(
             "channel %0d: MER %0.2f dB is more than 1 dB below Es/N0 %0.1f dB", n, mer, esn0[n]));
    end
  endtask

  // CONSTELLATION SWEEP
  // Every modulation at every rate, one per channel, each at the Es/N0 where
  // its symbol error rate from noise alone is about 1e-6. From its first
  // TRACK on, a channel must stay in TRACK with no event until its window of
  // records from the first valid one has passed, every record of it valid.
  task automatic run_sweep();
    localparam int RATES = 4;
    mod_e modulations[8] = '{
        MOD_QPSK,
        MOD_QAM16,
        MOD_QAM32,
        MOD_QAM64,
        MOD_QAM128,
        MOD_QAM256,
        MOD_QAM512,
        MOD_QAM1024
    };
    real esn0[8] = '{13.8, 20.9, 24.0, 27.2, 30.1, 33.3, 36.2, 39.3};
    real rates[RATES] = '{1.0e6, 3.0e6, 5.0e6, 6.952e6};
    channel_cfg_t cfg[NUM_CH];
    stream_cfg_t stream[NUM_CH];
    bit [NUM_CH-1:0] mask, waiting, cleared;
    int hold, stop;
    int left_track[NUM_CH];
    logic [31:0] sticky_at_track[NUM_CH];
    logic [31:0] sticky_at_end[NUM_CH];
    logic [31:0] value;
    det_e detector;
    decision_check check;
    channel_status_t status;
    string failing;
    int failures;

    if (!$value$plusargs("hold=%d", hold)) hold = 20000;
    if (!$value$plusargs("stop=%d", stop)) stop = ACQ_LIMIT + hold;
    detector = detector_from_plusarg();
    harness.set_watchdog(longint'(real'(stop + 2000) * 575.0) + 400000);
    harness.sink.keep_records = 1'b0;
    mask = '1;
    harness.sink.set_allowed_channels(mask);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      int m, r;
      m = ch / RATES;
      r = ch % RATES;
      cfg[ch] = recommended_cfg(modulations[m], rates[r], detector);
      harness.diagnostic_overrides(cfg[ch]);
      stream[ch] = default_stream(64'd1300 + 64'(ch));
      stream[ch].esn0_db = esn0[m];
      stream[ch].offset_hz = -300.0e3 + 600.0e3 * real'((13 * ch) % NUM_CH) / real'(NUM_CH - 1);
      left_track[ch] = 0;
      sticky_at_track[ch] = '0;
    end
    $display("constellation sweep, detector %s, %0d records held from the first valid one, stop at %0d symbols",
             detector.name(), hold, stop);
    start_channels(mask, cfg, stream);
    for (int ch = 0; ch < NUM_CH; ch++) harness.check[ch].window_auto = hold;

    // Sticky bits are cleared at the first TRACK, so the ones read at the
    // end were raised while the channel tracked
    waiting = mask;
    cleared = '0;
    while (waiting != 0) begin
      harness.poll_states(waiting);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!waiting[ch]) continue;
        if (harness.first_track[ch] >= 0 && !cleared[ch]) begin
          harness.read_word(harness.sticky_addr(ch), value);
          harness.write_word(harness.sticky_addr(ch), value);
          sticky_at_track[ch] = value;
          cleared[ch] = 1'b1;
        end
        if (cleared[ch] && harness.last_state[ch] != 3'(ST_TRACK)) left_track[ch]++;
        if (harness.check[ch].window_done() || harness.symbols_since_add(ch) >= stop) begin
          harness.read_word(harness.sticky_addr(ch), sticky_at_end[ch]);
          waiting[ch] = 1'b0;
        end
      end
      repeat (poll_cycles) @(posedge harness.clk);
    end

    // Results
    failures = 0;
    failing = "";
    for (int ch = 0; ch < NUM_CH; ch++) begin
      string verdict;
      logic [31:0] events;
      mod_e modulation;
      real rate, mer;
      modulation = modulations[ch/RATES];
      rate = rates[ch%RATES];
      check = harness.check[ch];
      harness.read_status(ch, status);
      events = cleared[ch] ? sticky_at_end[ch] & ~(32'(1) << EVT_LOCK) : '0;
      $display("%s", harness.status_text(ch, status));
      harness.judge_decisions(ch, 1'b0);
      mer = check.window_done() ? check.window_mer() : 0.0;
      verdict = "";
      if (harness.first_track[ch] < 0 || harness.first_track[ch] > ACQ_LIMIT)
        verdict = $sformatf("no TRACK within %0d symbols", ACQ_LIMIT);
      else if (!check.window_done())
        verdict = $sformatf("%0d records from the first valid one (%0d), %0d needed",
                            check.first_valid < 0 ? 0 : check.records - check.first_valid,
                            check.first_valid, hold);
      else if (check.window.invalid != 0 || left_track[ch] != 0 || events != 0)
        verdict = $sformatf("left TRACK at %0d polls, %0d invalid records in the window, events 0x%04h",
                            left_track[ch], check.window.invalid, events[15:0]);
      else if (check.far != 0 || check.unaligned_runs != 0 ||
               real'(check.wrong) > check.wrong_allowed())
        verdict = "wrong valid decisions";
      $display("sweep channel %2d %s at %0.3f Msym/s, Es/N0 %0.1f dB, offset %0.1f kHz: TRACK at symbol %0d, sticky at TRACK 0x%04h, MER %0.2f dB over %0d records, %0d valid, %0d wrong, %s",
               ch, modulation.name(), rate / 1.0e6, stream[ch].esn0_db, stream[ch].offset_hz / 1.0e3,
               harness.first_track[ch], sticky_at_track[ch][15:0], mer, check.window_done() ? hold : 0,
               check.valid, check.wrong, verdict == "" ? "holds" : verdict);
      if (verdict != "") begin
        failures++;
        failing = {failing, $sformatf(" %0d", ch)};
        fail($sformatf("channel %0d %s at %0.3f Msym/s: %s", ch, modulation.name(), rate / 1.0e6,
                       verdict));
      end
    end
    $display("%0d of %0d channels hold TRACK, failing:%s", NUM_CH - failures, NUM_CH,
             failures == 0 ? " none" : failing);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "";
    if (!$value$plusargs("poll=%d", poll_cycles)) poll_cycles = 1000;
    harness.start({"tb_top_system ", test}, 2000000);
    case (test)
      "batch": run_batch();
      "reset": run_reset();
      "alias": run_alias();
      "mer":   run_mer();
      "sweep": run_sweep();
      "corrupt": run_corrupt();
      "qpsk_grid": run_qpsk_grid();
      "reset_rates": run_reset_rates();
      default:
      fail($sformatf(
           "+test=%s is not batch, reset, alias, mer, sweep, corrupt, qpsk_grid or reset_rates", test
           ));
    endcase
    harness.finish();
  end

endmodule
