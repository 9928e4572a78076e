module tb_top_input;

  import sdm_pkg::*;
  import sdm_regs_pkg::*;
  import sdm_tb_pkg::*;
  import top_harness_pkg::*;

  localparam int ACQ_LIMIT = 50000;  // symbols from the add to TRACK
  localparam real TOP_LEVEL = 800.0;  // top of the input range, LSB rms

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

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic bit [NUM_CH-1:0] mask_below(int channels);
    return channels >= NUM_CH ? '1 : (NUM_CH'(1) << channels) - 1;
  endfunction

  // CHANNEL AT THE RESET VALUES
  // Writes CFG, NCO_INC, LOS.POWER and the words named in extra, reads every
  // word back against what was written or its reset value, and adds the
  // channel
  task automatic add_written(int ch, channel_cfg_t cfg, bit [12:0] extra = '0);
    logic [31:0] words[13];
    logic [31:0] want;
    bit [12:0] written;
    channel_words(cfg, words);
    written = extra;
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

  // Streams first, so samples run before each add and are discarded until then
  task automatic start_channels(bit [NUM_CH-1:0] mask, channel_cfg_t cfg[NUM_CH],
                                stream_cfg_t stream[NUM_CH], bit [12:0] extra = '0);
    for (int ch = 0; ch < NUM_CH; ch++) if (mask[ch]) harness.start_stream(ch, cfg[ch], stream[ch]);
    repeat (500) @(posedge harness.clk);
    for (int ch = 0; ch < NUM_CH; ch++) if (mask[ch]) add_written(ch, cfg[ch], extra);
  endtask

  // INPUT LEVELS
  // QPSK and 16-QAM, with 256-QAM beside them, at the nominal level and at
  // the top of the input range, on-rate at 35 dB. LOS.POWER stays at the
  // value for the channelizer's nominal level. No channel may raise
  // RUNAWAY or DIVERGENCE from its add on, and each must reach TRACK and
  // send valid records that carry the sent symbols.
  task automatic run_levels();
    localparam int MODULATIONS = 3;
    localparam int LEVELS = 2;
    localparam int SEEDS = 3;
    mod_e modulations[MODULATIONS] = '{MOD_QPSK, MOD_QAM16, MOD_QAM256};
    real levels[LEVELS];
    channel_cfg_t cfg[NUM_CH];
    stream_cfg_t stream[NUM_CH];
    mod_e modulation[NUM_CH];
    real level[NUM_CH];
    bit [NUM_CH-1:0] mask, waiting;
    int channels, valid_needed;
    longint limit;
    channel_status_t status;
    string faults;

    levels[0] = NOMINAL_LEVEL;
    if (!$value$plusargs("level_top=%f", levels[1])) levels[1] = TOP_LEVEL;
    if (!$value$plusargs("valid=%d", valid_needed)) valid_needed = 2000;
    limit = ACQ_LIMIT + 2 * valid_needed;
    channels = MODULATIONS * LEVELS * SEEDS;
    mask = mask_below(channels);
    harness.set_watchdog(longint'(real'(limit + 2000) * 83.0) + 400000);
    harness.sink.keep_records = 1'b0;
    harness.sink.set_allowed_channels(mask);

    // Three seeds of each modulation and level, offsets within +-15 kHz
    for (int ch = 0; ch < channels; ch++) begin
      modulation[ch] = modulations[ch/(LEVELS*SEEDS)];
      level[ch] = levels[(ch/SEEDS)%LEVELS];
      cfg[ch] = recommended_cfg(modulation[ch], 7.0e6);
      stream[ch] = default_stream(64'd3200 + 64'(ch));
      stream[ch].esn0_db = 35.0;
      stream[ch].offset_hz = -15.0e3 + 15.0e3 * real'(ch % SEEDS);
      harness.source.set_level(ch, level[ch]);
      $display("channel %0d: %s at 7 Msym/s, %0.0f LSB rms, LOS.POWER %0d, Es/N0 %0.1f dB, %0.1f kHz, reset values",
               ch, modulation[ch].name(), level[ch], cfg[ch].los_power, stream[ch].esn0_db,
               stream[ch].offset_hz / 1.0e3);
    end
    start_channels(mask, cfg, stream);

    waiting = mask;
    while (waiting != 0) begin
      harness.poll_states(mask);
      for (int ch = 0; ch < channels; ch++) begin
        if (!waiting[ch]) continue;
        if (harness.valid_out[ch] >= valid_needed || harness.symbols_since_add(ch) >= limit)
          waiting[ch] = 1'b0;
      end
      repeat (poll_cycles) @(posedge harness.clk);
    end

    // Results
    for (int ch = 0; ch < channels; ch++) begin
      harness.read_status(ch, status);
      $display("%s, %0.0f LSB rms, TRACK at symbol %0d, %0d valid records, %0d clipped samples",
               harness.status_text(ch, status), level[ch], harness.first_track[ch],
               harness.valid_out[ch], harness.source.generator[ch].clipped);
      faults = "";
      if (status.sticky[EVT_RUNAWAY]) faults = " RUNAWAY";
      if (status.sticky[EVT_DIVERGENCE]) faults = {faults, " DIVERGENCE"};
      if (faults != "")
        fail($sformatf("channel %0d %s at %0.0f LSB rms:%s raised, %0d re-acquisitions", ch,
                       modulation[ch].name(), level[ch], faults,
                       status.word[STAT_RELOCKS/4][15:0]));
      if (harness.first_track[ch] < 0 || harness.first_track[ch] > ACQ_LIMIT)
        fail($sformatf("channel %0d %s at %0.0f LSB rms: no TRACK within %0d symbols", ch,
                       modulation[ch].name(), level[ch], ACQ_LIMIT));
      harness.judge_decisions(ch, 1'b0);
      if (harness.check[ch].checked < valid_needed)
        fail($sformatf("channel %0d %s at %0.0f LSB rms: %0d valid records checked, %0d asked for",
                       ch, modulation[ch].name(), level[ch], harness.check[ch].checked,
                       valid_needed));
    end
  endtask

  // SHORT SETTLE OVER THE SEARCH RANGE
  // QPSK at 7 Msym/s and 40 dB over +-300 kHz with SETTLE 256. In every
  // STATE read with records valid, LOOP_FREQ must lie within
  // LOOP_TOLERANCE_HZ of the offset, and at least MIN_VALID_PERCENT of the
  // WINDOW records from the first valid one must be valid. At Kp 4, 1 kHz
  // held in the integrator needs a standing phase error of 1.05 degrees,
  // 15 dB above the TRACK jitter allocation. The share leaves room for one
  // drop and re-acquisition with the equalizer kept (3,392 records at the
  // least), while a clean channel at 40 dB should lose no record at all.
  task automatic run_settle_edge();
    localparam real LOOP_TOLERANCE_HZ = 1.0e3;
    localparam int WINDOW = 20000;
    localparam int MIN_VALID_PERCENT = 80;
    localparam real RATE = 7.0e6;
    channel_cfg_t cfg[NUM_CH];
    stream_cfg_t stream[NUM_CH];
    bit [NUM_CH-1:0] mask, waiting;
    int channels, stream_seed;
    int track_reads[NUM_CH];
    real worst_hz[NUM_CH];
    real loop_hz;
    logic [31:0] state, value;
    longint limit;
    decision_check check;
    channel_status_t status;

    if (!$value$plusargs("channels=%d", channels)) channels = NUM_CH;
    if (!$value$plusargs("stream_seed=%d", stream_seed)) stream_seed = 5000;
    limit = ACQ_LIMIT + WINDOW;
    mask = mask_below(channels);
    harness.set_watchdog(longint'(real'(limit + 2000) * 83.0) + 400000);
    harness.sink.keep_records = 1'b0;
    harness.sink.set_allowed_channels(mask);
    for (int ch = 0; ch < channels; ch++) begin
      cfg[ch] = recommended_cfg(MOD_QPSK, RATE);
      cfg[ch].settle = 256;
      stream[ch] = default_stream(64'(stream_seed) + 64'(ch));
      stream[ch].esn0_db = 40.0;
      stream[ch].offset_hz = -300.0e3 + 600.0e3 * real'(ch) / real'(channels - 1);
      track_reads[ch] = 0;
      worst_hz[ch] = 0.0;
      $display("channel %0d: QPSK at 7 Msym/s, Es/N0 %0.1f dB, %0.1f kHz, DWELL 0x%08h",
               ch, stream[ch].esn0_db, stream[ch].offset_hz / 1.0e3,
               {16'(cfg[ch].settle), 16'(cfg[ch].dwell)});
    end
    start_channels(mask, cfg, stream, 13'(1) << (CFG_DWELL / 4));
    for (int ch = 0; ch < channels; ch++) harness.check[ch].window_auto = WINDOW;

    waiting = mask;
    while (waiting != 0) begin
      harness.poll_states(mask);
      for (int ch = 0; ch < channels; ch++) begin
        harness.read_state(ch, state);
        if (state[2:0] == 3'(ST_TRACK) && state[6]) begin
          harness.read_word(harness.status_addr(ch, STAT_LOOP_FREQ), value);
          loop_hz = carrier_hz(value, RATE) - stream[ch].offset_hz;
          if (magnitude(loop_hz) > magnitude(worst_hz[ch])) worst_hz[ch] = loop_hz;
          track_reads[ch]++;
        end
        if (!waiting[ch]) continue;
        if (harness.check[ch].window_done() || harness.symbols_since_add(ch) >= limit)
          waiting[ch] = 1'b0;
      end
      repeat (poll_cycles) @(posedge harness.clk);
    end

    // Results
    for (int ch = 0; ch < channels; ch++) begin
      int share;
      harness.read_status(ch, status);
      check = harness.check[ch];
      $display("%s, offset %0.1f kHz, TRACK at symbol %0d, first valid record %0d",
               harness.status_text(ch, status), stream[ch].offset_hz / 1.0e3,
               harness.first_track[ch], check.first_valid);
      harness.judge_decisions(ch, 1'b0);
      if (harness.first_track[ch] < 0 || harness.first_track[ch] > ACQ_LIMIT) begin
        fail($sformatf("channel %0d at %0.1f kHz: no TRACK within %0d symbols", ch,
                       stream[ch].offset_hz / 1.0e3, ACQ_LIMIT));
        continue;
      end
      if (!check.window_done()) begin
        fail($sformatf("channel %0d at %0.1f kHz: %0d records from the first valid one (%0d), %0d needed",
                       ch, stream[ch].offset_hz / 1.0e3,
                       check.first_valid < 0 ? 0 : check.records - check.first_valid,
                       check.first_valid, WINDOW));
        continue;
      end
      share = int'(100 * check.window.valid / WINDOW);
      $display("settle channel %2d at %7.1f kHz: %0d of %0d records valid from record %0d (%0d%%), LOOP_FREQ off by at most %0.1f Hz in %0d reads of qualified TRACK",
               ch, stream[ch].offset_hz / 1.0e3, check.window.valid, WINDOW, check.window.first,
               share, worst_hz[ch], track_reads[ch]);
      if (track_reads[ch] == 0)
        fail($sformatf("channel %0d at %0.1f kHz: no STATE read in qualified TRACK", ch,
                       stream[ch].offset_hz / 1.0e3));
      if (magnitude(worst_hz[ch]) > LOOP_TOLERANCE_HZ)
        fail($sformatf("channel %0d at %0.1f kHz: LOOP_FREQ %0.1f Hz from the offset in qualified TRACK, %0.1f Hz allowed",
                       ch, stream[ch].offset_hz / 1.0e3, worst_hz[ch], LOOP_TOLERANCE_HZ));
      if (check.window.valid * 100 < longint'(MIN_VALID_PERCENT) * WINDOW)
        fail($sformatf("channel %0d at %0.1f kHz: %0d of %0d records valid from the first valid one, %0d%% needed, SLIPS 0x%08h",
                       ch, stream[ch].offset_hz / 1.0e3, check.window.valid, WINDOW,
                       MIN_VALID_PERCENT, status.word[STAT_SLIPS/4]));
    end
  endtask

  // CARRIER BEYOND THE FREQUENCY LIMIT
  // QPSK at 3.5 Msym/s with FREQ_LIMIT 24 kHz, SETTLE and DWELL 256. The
  // channels at 30 kHz either way lie beyond the limit, so none of their
  // records may be valid, and each must raise ALIAS by the time a channel
  // inside the limit has acquired (ACQ_LIMIT). A control channel at half
  // the limit must acquire and send valid records with the sent symbols.
  // The run lasts at least min_symbols, and ends before ACQ_LIMIT once
  // every channel has shown what it must.
  task automatic run_freq_limit();
    localparam real RATE = 3.5e6;
    localparam real LIMIT_HZ = 24.0e3;
    channel_cfg_t cfg[NUM_CH];
    stream_cfg_t stream[NUM_CH];
    bit [NUM_CH-1:0] mask, aliased;
    int channels, control, min_symbols, valid_needed, stream_seed;
    logic [31:0] value;
    int valid_reads[NUM_CH];
    real lowest_hz[NUM_CH];
    real highest_hz[NUM_CH];
    real loop_hz;
    channel_status_t status;

    if (!$value$plusargs("min_symbols=%d", min_symbols)) min_symbols = 12000;
    if (!$value$plusargs("valid=%d", valid_needed)) valid_needed = 1000;
    if (!$value$plusargs("channels=%d", channels)) channels = NUM_CH;
    if (!$value$plusargs("stream_seed=%d", stream_seed)) stream_seed = 7000;
    control = channels - 1;
    mask = mask_below(channels);
    harness.set_watchdog(longint'(real'(ACQ_LIMIT + 2000) * 165.0) + 400000);
    harness.sink.keep_records = 1'b0;
    harness.sink.set_allowed_channels(mask);
    for (int ch = 0; ch < channels; ch++) begin
      cfg[ch] = recommended_cfg(MOD_QPSK, RATE);
      cfg[ch].settle = 256;
      cfg[ch].dwell = 256;
      cfg[ch].freq_limit_hz = LIMIT_HZ;
      stream[ch] = default_stream(64'(stream_seed) + 64'(ch));
      stream[ch].esn0_db = 40.0;
      stream[ch].offset_hz = ch == control ? LIMIT_HZ / 2.0 : (ch % 2 == 0 ? 30.0e3 : -30.0e3);
      valid_reads[ch] = 0;
      lowest_hz[ch] = 0.0;
      highest_hz[ch] = 0.0;
      $display("channel %0d: QPSK at 3.5 Msym/s (rate plan %0d), Es/N0 %0.1f dB, %0.1f kHz, FREQ_LIMIT %0d (%0.1f kHz), DWELL 0x%08h",
               ch, rate_plan(RATE), stream[ch].esn0_db, stream[ch].offset_hz / 1.0e3,
               input_units(LIMIT_HZ), LIMIT_HZ / 1.0e3, {16'(cfg[ch].settle), 16'(cfg[ch].dwell)});
    end
    start_channels(mask, cfg, stream, (13'(1) << (CFG_DWELL / 4)) | (13'(1) << (CFG_FREQ_LIMIT / 4)));

    // LOOP_FREQ is read wherever a channel beyond the limit shows valid
    // records, to report where its loop sat
    aliased = '0;
    while (harness.symbols_since_add(0) < ACQ_LIMIT) begin
      harness.poll_states(mask);
      for (int ch = 0; ch < control; ch++) begin
        harness.read_state(ch, value);
        if (value[6]) begin
          harness.read_word(harness.status_addr(ch, STAT_LOOP_FREQ), value);
          loop_hz = carrier_hz(value, RATE);
          if (valid_reads[ch] == 0 || loop_hz < lowest_hz[ch]) lowest_hz[ch] = loop_hz;
          if (valid_reads[ch] == 0 || loop_hz > highest_hz[ch]) highest_hz[ch] = loop_hz;
          valid_reads[ch]++;
        end
        if (aliased[ch]) continue;
        harness.read_word(harness.sticky_addr(ch), value);
        aliased[ch] = value[EVT_ALIAS];
      end
      if (harness.symbols_since_add(0) >= min_symbols && aliased == mask_below(control) &&
          harness.valid_out[control] >= valid_needed)
        break;
      repeat (poll_cycles) @(posedge harness.clk);
    end

    // Results
    for (int ch = 0; ch < channels; ch++) begin
      harness.read_status(ch, status);
      $display("%s, offset %0.1f kHz, TRACK at symbol %0d, %0d valid records, %0d symbols",
               harness.status_text(ch, status), stream[ch].offset_hz / 1.0e3,
               harness.first_track[ch], harness.valid_out[ch], harness.symbols_since_add(ch));
      if (ch == control) begin
        harness.judge_decisions(ch, 1'b0);
        if (harness.check[ch].checked < valid_needed)
          fail($sformatf("control channel %0d at %0.1f kHz, inside the limit: %0d valid records checked, %0d asked for",
                         ch, stream[ch].offset_hz / 1.0e3, harness.check[ch].checked,
                         valid_needed));
      end else begin
        if (harness.valid_out[ch] != 0 || status.sticky[EVT_LOCK])
          fail($sformatf("channel %0d at %0.1f kHz, beyond the %0.1f kHz limit: %0d valid records, LOOP_FREQ %0.1f to %0.1f Hz in %0d reads with records valid, STICKY 0x%04h",
                         ch, stream[ch].offset_hz / 1.0e3, LIMIT_HZ / 1.0e3,
                         harness.valid_out[ch], lowest_hz[ch], highest_hz[ch], valid_reads[ch],
                         status.sticky[15:0]));
        if (!status.sticky[EVT_ALIAS])
          fail($sformatf("channel %0d at %0.1f kHz, beyond the %0.1f kHz limit: no ALIAS sticky bit within %0d symbols",
                         ch, stream[ch].offset_hz / 1.0e3, LIMIT_HZ / 1.0e3,
                         harness.symbols_since_add(ch)));
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "";
    if (!$value$plusargs("poll=%d", poll_cycles)) poll_cycles = 1000;
    harness.start({"tb_top_input ", test}, 2000000);
    case (test)
      "levels": run_levels();
      "settle_edge": run_settle_edge();
      "freq_limit": run_freq_limit();
      default: fail($sformatf("+test=%s is not levels, settle_edge or freq_limit", test));
    endcase
    harness.finish();
  end

endmodule
