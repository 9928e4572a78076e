// Acquisition of one 256-QAM channel from a carrier offset, configured through the register map.
module tb_top_acq;

  import sdm_pkg::*;
  import sdm_regs_pkg::*;
  import sdm_tb_pkg::*;
  import top_harness_pkg::*;

  // CHANNEL
  localparam int CH = 9;
  localparam mod_e MODULATION = MOD_QAM256;
  localparam int OUTER_LEVEL = 15;
  localparam real SYMBOL_RATE = 5.0e6;
  localparam real CYCLES_PER_SYMBOL = real'(CLOCK_KHZ) * 1.0e3 / SYMBOL_RATE;

  // DELAY SEARCH
  localparam int DELAY_LOW = -64;
  localparam int DELAY_HIGH = 512;
  localparam int SEARCH_RECORDS = 256;

  // SETTINGS FROM PLUSARGS
  real offset_hz;
  real drift_ppm;
  real esn0_db;
  real window_hz;
  real step_hz;
  real limit_hz;
  real mer_lock_db;
  real mer_loss_db;
  int max_symbols;  // acquisition watchdog
  int valid_target;  // valid records to check once locked
  int poll_cycles;
  int settle;
  int dwell;
  int timeout;
  int occ_radius;
  int occ_needed;
  logic [31:0] profile;
  logic [31:0] eq_step;
  logic [31:0] agc_loop;
  logic [31:0] hit_detect;
  int stats_window;
  longint unsigned stream_seed;

  top_harness harness ();

  function automatic void fail(string text);
    harness.fail(text);
  endfunction

  // ADDRESSES AND CARRIER UNITS
  function automatic logic [ADDR_W-1:0] cfg_addr(logic [5:0] offset);
    return harness.cfg_addr(CH, offset);
  endfunction

  function automatic logic [ADDR_W-1:0] status_addr(logic [5:0] offset);
    return harness.status_addr(CH, offset);
  endfunction

  function automatic real channel_hz(logic [31:0] value);
    return carrier_hz(value, SYMBOL_RATE);
  endfunction

  // TRANSMITTED SYMBOLS
  // The source draws the channel's symbols in order from a generator with
  // the stream seed, so the same draws give symbol k here.
  tb_rng symbol_rng;
  int sent_i[$];
  int sent_q[$];

  function automatic void sent_symbol(longint k, output int level_i, output int level_q);
    int draw_i, draw_q;
    level_i = 0;
    level_q = 0;
    if (k < 0) return;
    while (sent_i.size() <= k) begin
      draw_symbol(symbol_rng, MODULATION, draw_i, draw_q);
      sent_i.push_back(draw_i);
      sent_q.push_back(draw_q);
    end
    level_i = sent_i[k];
    level_q = sent_q[k];
  endfunction

  // Nearest odd level, a boundary goes up, clamped to the outer level
  function automatic int slice(int coordinate);
    int level;
    level = 2 * int'($floor(real'(coordinate) / 1024.0)) + 1;
    if (level > OUTER_LEVEL) level = OUTER_LEVEL;
    if (level < -OUTER_LEVEL) level = -OUTER_LEVEL;
    return level;
  endfunction

  // RECORDS OF THE CHANNEL
  // Taken from the sink at the falling edge, numbered from the first one out
  int records = 0;
  int valid_records = 0;
  int first_valid = -1;
  int invalid_after_lock = 0;
  int valid_index[$];
  int valid_dec_i[$];
  int valid_dec_q[$];
  int valid_eq_i[$];
  int valid_eq_q[$];

  always @(negedge harness.clk) begin
    while (harness.sink.records[CH].size() > 0) begin
      record_t record;
      record = harness.sink.records[CH].pop_front();
      if (record.valid) begin
        if (first_valid < 0) first_valid = records;
        valid_records++;
        valid_index.push_back(records);
        valid_dec_i.push_back(record.dec_i);
        valid_dec_q.push_back(record.dec_q);
        valid_eq_i.push_back(record.eq_i);
        valid_eq_q.push_back(record.eq_q);
        if (record.dec_i != slice(record.eq_i) || record.dec_q != slice(record.eq_q))
          fail($sformatf(
               "record %0d: decision is not the nearest point, %s", records, record_text(record)));
      end else if (first_valid >= 0) begin
        invalid_after_lock++;
        if (invalid_after_lock <= 5)
          $display("record %0d invalid after lock: %s", records, record_text(record));
      end
      records++;
    end
  end

  // STATE PATH
  logic [2:0] path[$];
  longint add_cycle;

  function automatic longint symbols_since_add();
    return longint'(real'(harness.cycle - add_cycle) / CYCLES_PER_SYMBOL);
  endfunction

  logic [31:0] last_sticky = '0;
  bit trace;

  task automatic poll_state(output logic [31:0] state);
    logic error;
    logic [31:0] sticky;
    harness.apb.read(status_addr(STAT_STATE), state, error);
    if (error) fail("STATE read returned PSLVERR");
    harness.apb.read(REG_STICKY0 + ADDR_W'(4 * CH), sticky, error);
    if (sticky != last_sticky)
      $display(
          "symbol %6d: STICKY 0x%04h, state %s", symbols_since_add(), sticky, state_name(state[2:0])
      );
    last_sticky = sticky;
    if (trace) begin
      logic [31:0] mer, loop, coarse, det_symbols;
      read_word(status_addr(STAT_MER), mer);
      read_word(status_addr(STAT_LOOP_FREQ), loop);
      read_word(status_addr(STAT_COARSE_FREQ), coarse);
      read_word(status_addr(STAT_DET_SYMBOLS), det_symbols);
      $display(
          "symbol %6d: %s MER %0.2f dB, LOOP_FREQ %0.1f Hz, COARSE_FREQ %0.1f Hz, DET_SYMBOLS %0d",
          symbols_since_add(), state_name(state[2:0]), real'(mer[15:0]) / 256.0, channel_hz(loop),
          channel_hz(coarse), det_symbols);
    end
    if (path.size() == 0 || path[$] != state[2:0]) begin
      logic [31:0] mer;
      harness.apb.read(status_addr(STAT_MER), mer, error);
      path.push_back(state[2:0]);
      $display("symbol %6d: STATE 0x%08h %s, MER %0.2f dB", symbols_since_add(), state, state_name(
               state[2:0]), real'(mer[15:0]) / 256.0);
    end
  endtask

  task automatic read_word(input logic [ADDR_W-1:0] addr, output logic [31:0] data);
    harness.read_word(addr, data);
  endtask

  // DIAGNOSTICS
  task automatic report_status(string title);
    logic [31:0] state, mer, coarse, loop, sticky, relocks, slips, occupancy, active, symbols;
    read_word(status_addr(STAT_STATE), state);
    read_word(status_addr(STAT_MER), mer);
    read_word(status_addr(STAT_COARSE_FREQ), coarse);
    read_word(status_addr(STAT_LOOP_FREQ), loop);
    read_word(status_addr(STAT_RELOCKS), relocks);
    read_word(status_addr(STAT_SLIPS), slips);
    read_word(status_addr(STAT_OCCUPANCY), occupancy);
    read_word(status_addr(STAT_DET_SYMBOLS), symbols);
    read_word(status_addr(STAT_DET_ACTIVE), active);
    read_word(REG_STICKY0 + ADDR_W'(4 * CH), sticky);
    $display("%s at symbol %0d:", title, symbols_since_add());
    $display("  STATE 0x%08h (%s, attempts %0d), MER %0.2f dB, OCCUPANCY %0.3f", state, state_name(
             state[2:0]), state[15:8], real'(mer[15:0]) / 256.0, real'(occupancy[7:0]) / 256.0);
    $display("  LOOP_FREQ %0d (%0.1f Hz), COARSE_FREQ %0d (%0.1f Hz), true %0.1f Hz",
             $signed(loop), channel_hz(loop), $signed(coarse), channel_hz(coarse), offset_hz);
    $display("  STICKY 0x%04h, RELOCKS 0x%08h, SLIPS 0x%08h, DET_ACTIVE %0d of %0d", sticky,
             relocks, slips, active, symbols);
    $display("  %0d records out, %0d valid, first valid record %0d", records, valid_records,
             first_valid);
  endtask

  // CONFIGURATION
  channel_cfg_t cfg;

  task automatic configure();
    logic [31:0] words[13];

    // Global settings, the rest stay at reset
    harness.apb.write_check(REG_PROFILE0, profile);
    harness.apb.read_check(REG_PROFILE0, profile);
    harness.apb.write_check(REG_EQ_STEP, eq_step);
    harness.apb.read_check(REG_EQ_STEP, eq_step);
    harness.apb.write_check(REG_AGC_LOOP, agc_loop);
    harness.apb.read_check(REG_AGC_LOOP, agc_loop);
    harness.apb.write_check(REG_HIT_DETECT, hit_detect);
    harness.apb.read_check(REG_HIT_DETECT, hit_detect);
    harness.apb.write_check(REG_STATS_WINDOW, 32'(stats_window));
    harness.apb.read_check(REG_STATS_WINDOW, 32'(stats_window));

    cfg = recommended_cfg(MODULATION, SYMBOL_RATE);
    cfg.mer_lock_db = mer_lock_db;
    cfg.mer_loss_db = mer_loss_db;
    cfg.settle = settle;
    cfg.dwell = dwell;
    cfg.timeout = timeout;
    cfg.freq_step_hz = step_hz;
    cfg.freq_window_hz = window_hz;
    cfg.freq_limit_hz = limit_hz;
    cfg.occ_radius = occ_radius;
    cfg.occ_needed = occ_needed;
    channel_words(cfg, words);
    $display("NCO_INC %0d, MER_THR 0x%08h, DWELL 0x%08h, TIMEOUT 0x%08h", words[CFG_NCO_INC/4],
             words[CFG_MER_THR/4], words[CFG_DWELL/4], words[CFG_TIMEOUT/4]);
    $display(
        "FREQ_STEP %0d, FREQ_WINDOW %0d, FREQ_LIMIT %0d, OCC 0x%04h, PROFILE0 0x%08h, EQ_STEP 0x%08h, AGC_LOOP 0x%04h, HIT_DETECT 0x%05h",
        words[CFG_FREQ_STEP/4], words[CFG_FREQ_WINDOW/4], words[CFG_FREQ_LIMIT/4],
        words[CFG_OCC/4], profile, eq_step, agc_loop, hit_detect);
    harness.write_channel(CH, cfg);
  endtask

  // RECORD CHECKS
  task automatic check_records(output real tail_mer_db);
    int source_base;
    int best_delay, best_quarters, best_hits, second_hits, hits, searched;
    int level_i, level_q, want_i, want_q, wrong, far;
    real error_power, signal_power, mer_db, predicted, allowed;
    int  tail_from;
    real tail_power;
    real cross_re, cross_im;

    tail_mer_db = 0.0;
    if (valid_records == 0) begin
      fail("no valid record to check");
      return;
    end

    // Delay and rotation from the first valid records
    searched = valid_records < SEARCH_RECORDS ? valid_records : SEARCH_RECORDS;
    best_hits = -1;
    second_hits = -1;
    best_delay = 0;
    best_quarters = 0;
    for (int delay = DELAY_LOW; delay <= DELAY_HIGH; delay++) begin
      for (int quarters = 0; quarters < 4; quarters++) begin
        hits = 0;
        for (int n = 0; n < searched; n++) begin
          sent_symbol(valid_index[n] + delay, level_i, level_q);
          rotate(level_i, level_q, quarters, want_i, want_q);
          if (want_i == valid_dec_i[n] && want_q == valid_dec_q[n]) hits++;
        end
        if (hits > best_hits) begin
          second_hits = best_hits;
          best_hits = hits;
          best_delay = delay;
          best_quarters = quarters;
        end else if (hits > second_hits) begin
          second_hits = hits;
        end
      end
    end
    $display(
        "record r carries symbol r + %0d, rotated by %0d degrees (%0d of %0d match, %0d at the next best)",
        best_delay, 90 * best_quarters, best_hits, searched, second_hits);
    // Noise errors are checked below against the MER, so the search only has
    // to find one clear alignment
    if (best_hits < searched / 2 || second_hits > searched / 10)
      fail($sformatf("no single delay and rotation fit the first %0d valid records", searched));

    // Every valid record against its symbol at that delay and rotation
    wrong = 0;
    far = 0;
    error_power = 0.0;
    tail_power = 0.0;
    cross_re = 0.0;
    cross_im = 0.0;
    tail_from = valid_records > 1000 ? valid_records - 1000 : 0;
    for (int n = 0; n < valid_records; n++) begin
      sent_symbol(valid_index[n] + best_delay, level_i, level_q);
      rotate(level_i, level_q, best_quarters, want_i, want_q);
      error_power += real'(valid_eq_i[n] - want_i * LEVEL_STEP) ** 2 +
          real'(valid_eq_q[n] - want_q * LEVEL_STEP) ** 2;
      cross_re += real'(valid_eq_i[n]) * want_i + real'(valid_eq_q[n]) * want_q;
      cross_im += real'(valid_eq_q[n]) * want_i - real'(valid_eq_i[n]) * want_q;
      if (n >= tail_from)
        tail_power += real'(valid_eq_i[n] - valid_dec_i[n] * LEVEL_STEP) ** 2 +
            real'(valid_eq_q[n] - valid_dec_q[n] * LEVEL_STEP) ** 2;
      if (want_i != valid_dec_i[n] || want_q != valid_dec_q[n]) begin
        wrong++;
        $display(
            "wrong valid record: channel %0d record %0d symbol %0d expected %0d %0d seen %0d %0d",
            CH,
            valid_index[n],
            valid_index[n] + best_delay,
            want_i,
            want_q,
            valid_dec_i[n],
            valid_dec_q[n]
        );
        if (want_i - valid_dec_i[n] > 2 || valid_dec_i[n] - want_i > 2 ||
            want_q - valid_dec_q[n] > 2 || valid_dec_q[n] - want_q > 2)
          far++;
      end
    end

    // A noise error lands on a neighbour, and the count must fit the
    // programmed Es/N0
    signal_power = symbol_energy(MODULATION) * real'(LEVEL_STEP) ** 2;
    mer_db = 10.0 * $log10(signal_power * real'(valid_records) / error_power);
    tail_mer_db = 10.0 * $log10(signal_power * real'(valid_records - tail_from) / tail_power);
    predicted = expected_wrong(MODULATION, esn0_db, valid_records);
    allowed = real'(wrong_allowance(MODULATION, esn0_db, valid_records));
    $display(
        "%0d valid records: %0d decisions differ from the sent symbol (%0.2e), %0.1f expected and %0.0f allowed at Es/N0 %0.1f dB, MER %0.2f dB against the sent symbols",
        valid_records, wrong, real'(wrong) / real'(valid_records), predicted, allowed, esn0_db,
        mer_db);
    // Phase by block, to tell a rotating constellation from a fixed one
    for (int first = 0; first < valid_records; first += 100) begin
      real block_re, block_im;
      int block_hits, last;
      block_re = 0.0;
      block_im = 0.0;
      block_hits = 0;
      last = first + 100 < valid_records ? first + 100 : valid_records;
      for (int n = first; n < last; n++) begin
        sent_symbol(valid_index[n] + best_delay, level_i, level_q);
        rotate(level_i, level_q, best_quarters, want_i, want_q);
        block_re += real'(valid_eq_i[n]) * want_i + real'(valid_eq_q[n]) * want_q;
        block_im += real'(valid_eq_q[n]) * want_i - real'(valid_eq_i[n]) * want_q;
        if (want_i == valid_dec_i[n] && want_q == valid_dec_q[n]) block_hits++;
      end
      if (first < 2000 || last == valid_records)
        $display(
            "  records %0d to %0d: phase %0.2f degrees, %0d of %0d decisions match",
            valid_index[first],
            valid_index[last-1],
            $atan2(
                block_im, block_re
            ) * 180.0 / PI,
            block_hits,
            last - first
        );
    end
    $display("mean phase of the valid records against the sent symbols %0.2f degrees, gain %0.3f",
             $atan2(cross_im, cross_re) * 180.0 / PI, $sqrt(cross_re ** 2 + cross_im ** 2)
             / (signal_power / real'(LEVEL_STEP) * real'(valid_records)));
    if (far != 0) fail($sformatf("%0d valid decisions are not neighbours of the sent symbol", far));
    if (real'(wrong) > allowed)
      fail($sformatf("%0d wrong valid decisions, at most %0.0f allowed by the noise", wrong,
                     allowed));
    if (invalid_after_lock != 0)
      fail($sformatf("%0d records invalid after the first valid one", invalid_after_lock));

    // The source must agree with the symbols drawn here
    source_base = int'(harness.source.generator[CH].symbol_base);
    for (int n = 0; n < harness.source.generator[CH].symbol_i.size(); n++) begin
      sent_symbol(source_base + n, level_i, level_q);
      if (level_i != harness.source.generator[CH].symbol_i[n] || level_q != harness.source.generator[CH].symbol_q[n])
      begin
        fail($sformatf("symbol %0d differs from the source", source_base + n));
        break;
      end
    end
  endtask

  // FINAL STATUS
  task automatic check_status(real record_mer_db);
    logic [31:0] state, mer, coarse, loop, sticky, window, det_symbols, det_active;
    real true_units, loop_error, coarse_error;
    logic [2:0] expected[$] = '{3'd0, 3'd1, 3'd2, 3'd3, 3'd4};
    string text;

    text = "";
    foreach (path[n]) text = {text, n == 0 ? "" : ", ", state_name(path[n])};
    $display("STATE path: %s", text);
    if (path != expected) fail("STATE path is not INIT, SETTLE, ACQ, NARROW, TRACK");

    read_word(status_addr(STAT_STATE), state);
    read_word(status_addr(STAT_MER), mer);
    read_word(status_addr(STAT_COARSE_FREQ), coarse);
    read_word(status_addr(STAT_LOOP_FREQ), loop);
    read_word(REG_STICKY0 + ADDR_W'(4 * CH), sticky);

    if (state[7:0] != 8'h7C)
      fail($sformatf("STATE 0x%08h, expected TRACK with both locks, DD and records valid", state));
    if (sticky != 32'h1) fail($sformatf("STICKY 0x%04h, expected LOCK alone", sticky));

    $display("MER register %0.2f dB, %0.2f dB over the last valid records",
             real'(mer[15:0]) / 256.0, record_mer_db);
    if (mer[15:0] < decibels(mer_lock_db)) fail("MER below MER_LOCK in TRACK");
    if (real'(mer[15:0]) / 256.0 > record_mer_db + 2.0 || real'(mer[15:0]) / 256.0 < record_mer_db - 2.0)
      fail("MER register more than 2 dB from the MER of the records");

    // The loop runs on the drifted symbol clock
    true_units   = TURN * offset_hz / (SYMBOL_RATE * (1.0 + drift_ppm * 1.0e-6));
    loop_error   = real'($signed(loop)) - true_units;
    coarse_error = real'($signed(coarse)) - true_units;
    $display("LOOP_FREQ %0.1f Hz, COARSE_FREQ %0.1f Hz, true offset %0.1f Hz", channel_hz(loop),
             channel_hz(coarse), offset_hz);
    if (loop_error > 1.0e-4 * TURN || loop_error < -1.0e-4 * TURN)
      fail("LOOP_FREQ more than 1e-4 Rs from the offset");
    if (coarse_error > TURN / 16.0 || coarse_error < -TURN / 16.0)
      fail("COARSE_FREQ more than Rs/16 from the offset");

    // Detector statistics of the last complete window
    read_word(REG_STATS_WINDOW, window);
    read_word(status_addr(STAT_DET_SYMBOLS), det_symbols);
    read_word(status_addr(STAT_DET_ACTIVE), det_active);
    $display("DET_SYMBOLS %0d, DET_ACTIVE %0d, STATS_WINDOW %0d", det_symbols, det_active, window);
    if (det_symbols != window) fail("DET_SYMBOLS differs from STATS_WINDOW");
    if (det_active == 0 || det_active > det_symbols) fail("DET_ACTIVE out of range");
  endtask

  // RUN
  task automatic run();
    stream_cfg_t stream;
    logic [31:0] state;
    longint acquired_symbol;
    real record_mer_db;

    harness.sink.set_allowed_channels(NUM_CH'(1) << CH);
    harness.sink.set_modulation(CH, MODULATION);
    harness.sink.set_random_ready(0.2);

    configure();

    // Samples run before the add and are discarded until then
    stream = default_stream(stream_seed);
    stream.esn0_db = esn0_db;
    stream.offset_hz = offset_hz;
    stream.drift_ppm = drift_ppm;
    harness.start_stream(CH, cfg, stream);
    repeat (500) @(posedge harness.clk);
    harness.apply(CH);
    add_cycle = harness.add_cycle[CH];

    // Acquisition
    acquired_symbol = -1;
    forever begin
      poll_state(state);
      if (state[2:0] == 3'd4 && state[6] && acquired_symbol < 0)
        acquired_symbol = symbols_since_add();
      if (valid_records >= valid_target) break;
      if (symbols_since_add() >= max_symbols) begin
        fail($sformatf(
             "no TRACK with %0d valid records within %0d symbols", valid_target, max_symbols));
        break;
      end
      repeat (poll_cycles) @(posedge harness.clk);
    end

    report_status("Status");
    if (first_valid >= 0)
      $display(
          "acquisition time %0d symbols (index of the first valid record), TRACK with records valid read at symbol %0d",
          first_valid,
          acquired_symbol
      );

    check_records(record_mer_db);
    check_status(record_mer_db);

    harness.finish();
  endtask

  initial begin
    if (!$value$plusargs("offset=%f", offset_hz)) offset_hz = 20.0e3;
    if (!$value$plusargs("drift=%f", drift_ppm)) drift_ppm = 3.0;
    if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = 30.0;
    if (!$value$plusargs("window=%f", window_hz)) window_hz = SYMBOL_RATE / 32.0;
    if (!$value$plusargs("step=%f", step_hz)) step_hz = SYMBOL_RATE / 64.0;
    if (!$value$plusargs("limit=%f", limit_hz)) limit_hz = 350.0e3;
    if (!$value$plusargs("mer_lock=%f", mer_lock_db)) mer_lock_db = recommended_mer_lock(MODULATION);
    if (!$value$plusargs("mer_loss=%f", mer_loss_db)) mer_loss_db = mer_lock_db - 3.0;
    if (!$value$plusargs("max_symbols=%d", max_symbols)) max_symbols = 50000;
    if (!$value$plusargs("valid=%d", valid_target)) valid_target = 2000;
    if (!$value$plusargs("poll=%d", poll_cycles)) poll_cycles = 2000;
    if (!$value$plusargs("settle=%d", settle)) settle = 4096;
    if (!$value$plusargs("dwell=%d", dwell)) dwell = 1024;
    if (!$value$plusargs("timeout=%d", timeout)) timeout = 40000;
    if (!$value$plusargs("occ_radius=%d", occ_radius)) occ_radius = 16;
    if (!$value$plusargs("occ_needed=%d", occ_needed)) occ_needed = 0;
    if (!$value$plusargs("profile=%h", profile)) profile = 32'h1643_0861;
    if (!$value$plusargs("eq_step=%h", eq_step)) eq_step = EQ_STEP_RESET;
    if (!$value$plusargs("agc_loop=%h", agc_loop)) agc_loop = 32'h0004_CEEE;
    if (!$value$plusargs("hit_detect=%h", hit_detect)) hit_detect = HIT_DETECT_RESET;
    if (!$value$plusargs("stats_window=%d", stats_window)) stats_window = STATS_WINDOW_RESET;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("stream_seed=%d", stream_seed)) stream_seed = CH + 1;
    symbol_rng = new(stream_seed);
    $display("offset %0.1f Hz, drift %0.1f ppm, Es/N0 %0.1f dB, stream seed %0d", offset_hz,
             drift_ppm, esn0_db, stream_seed);

    harness.start("tb_top_acq", longint'(real'(max_symbols + 4000) * CYCLES_PER_SYMBOL) + 200000);
    run();
  end

endmodule
