// Recovery, error and channel-management scenarios at the top level.
module tb_toprec;

  import sdm_pkg::*;
  import sdm_regs_pkg::*;
  import sdm_tb_pkg::*;
  import top_harness_pkg::*;

  localparam int NUM_WORDS = 13;  // pending words per channel, CFG to OCC
  localparam int MIN_SEGMENT = 32;
  localparam int SEARCH_RECORDS = 256;
  localparam int QUICK_RECORDS = 16;
  localparam int BLOCK = 16;
  localparam int DROPOUT_SYMBOLS = 200;
  localparam int HOLD_OFF = 64;  // symbols from the decision to apply a fault to its first symbol
  localparam logic [31:0] ALL_STICKY = (32'(1) << NUM_EVT) - 1;
  localparam logic [31:0] DETECTED = (32'(1) << EVT_LOSS_OF_LOCK) | (32'(1) << EVT_FALSE_LOCK) |
      (32'(1) << EVT_PHASE_HIT);

  typedef enum int {
    FAULT_HIT,
    FAULT_DROP_ZERO,
    FAULT_DROP_STOP,
    FAULT_DIVERGE,
    FAULT_PARITY,
    FAULT_FALSE_LOCK,
    FAULT_OVERFLOW
  } fault_e;

  // SETTINGS FROM PLUSARGS
  string scenario;
  int channels;  // added at the start, numbered from 0
  int fault_channels;  // the first of them, which take the scenario's faults
  int compare_channels;  // untouched channels run again alone and compared
  real symbol_rate;
  real esn0_db;
  real drift_ppm;
  real offset_span_hz;
  real echo_gain;
  real echo_delay;
  real diverge_gain;
  int diverge_variant;  // -1 takes the channel number modulo 8
  int diverge_hold;  // cycles with the low TAP_BOUND
  int echo_track;  // valid records in a row before the first fault on the echo channel
  int track_records;  // valid records in a row before the first fault
  int retrack_records;  // the same before each later fault
  int tail_records;  // valid records in a row after the last fault
  int recovery_limit;
  int lock_limit;
  int run_symbols;
  int poll_cycles;
  int stall_cycles;
  int stall_delay;
  int false_lock_hold;
  int rounds;
  real ready_low;
  string parity_plan;
  longint unsigned base_seed;

  int starve_tau;
  int spacing_first;  // hit offset from the TRACK entry of the first spacing channel
  int spacing_step;

  top_harness harness ();

  // Cycles from the last reset release, so that a run alone can repeat the
  // add cycles exactly
  longint cycle = 0;
  int misses = 0;

  always @(posedge harness.clk) cycle <= harness.rst_n ? cycle + 1 : 0;

  // RECOVERY CONTROLLER EVENTS
  // Every job of a channel gives one record, both counted from reset, so
  // job n decides record n. The outputs are read between edges.
  longint jobs[NUM_CH];
  longint event_job[NUM_CH][$];
  logic [NUM_EVT-1:0] event_bits[NUM_CH][$];

  always @(negedge harness.clk) begin
    if (!harness.rst_n) begin
      foreach (jobs[c]) begin
        jobs[c] = 0;
        event_job[c].delete();
        event_bits[c].delete();
      end
    end else if (harness.dut.u_symbol_path.u_recovery.o_out_valid) begin
      int ch;
      logic [NUM_EVT-1:0] events;
      ch = int'(harness.dut.u_symbol_path.u_recovery.o_out_ch);
      events = harness.dut.u_symbol_path.u_recovery.o_events & ~(NUM_EVT'(1) << EVT_LOCK);
      if (events != 0) begin
        event_job[ch].push_back(jobs[ch]);
        event_bits[ch].push_back(events);
      end
      jobs[ch]++;
    end
  end

  function automatic void fail(string text);
    harness.fail(text);
  endfunction

  function automatic void miss(string text);
    misses++;
    $display("MISS: %s", text);
  endfunction

  // CHANNEL STATE
  bit running[NUM_CH];
  string role[NUM_CH];
  bit checked[NUM_CH];  // valid decisions checked against the sent symbols
  bit untouched[NUM_CH];
  real offset_hz[NUM_CH];
  longint unsigned stream_seed[NUM_CH];
  logic [31:0] words[NUM_CH][NUM_WORDS];
  longint enable_cycle[NUM_CH];
  longint apply_cycle[NUM_CH];

  // Faults planned, then applied
  fault_e plan_kind[NUM_CH][$];
  int plan_ram[NUM_CH][$];
  int plan_ram2[NUM_CH][$];  // a second RAM hit while the first restart is pending, or -1
  int next_stage[NUM_CH];
  fault_e fault_kind[NUM_CH][$];
  longint fault_start[NUM_CH][$];  // first affected symbol
  longint fault_from[NUM_CH][$];  // recovery time counts from here
  bit fault_counted[NUM_CH][$];
  logic [31:0] fault_sticky[NUM_CH][$];  // sticky bits raised after the fault
  longint fault_detect[NUM_CH][$];  // symbol at which a poll first saw them

  // Online view of the records
  int scanned[NUM_CH];
  int streak[NUM_CH];
  bit await_invalid[NUM_CH];
  bit finished[NUM_CH];
  bit busy[NUM_CH];  // a fault is being applied
  bit ready[NUM_CH];  // has tracked long enough for its first fault
  int max_attempts[NUM_CH];
  bit irq_seen = 1'b0;
  logic [31:0] irq_summary_seen = '0;

  // NAMES
  function automatic string fault_name(fault_e kind);
    case (kind)
      FAULT_HIT: return "45 degree phase hit";
      FAULT_DROP_ZERO: return "200-symbol dropout, zero samples";
      FAULT_DROP_STOP: return "200-symbol dropout, samples stopped";
      FAULT_DIVERGE: return scenario == "diverge" ? "forced divergence" : "channel change";
      FAULT_PARITY: return "parity injection";
      FAULT_FALSE_LOCK: return "45 degree false lock";
      default: return "overflow";
    endcase
  endfunction

  function automatic string sticky_text(logic [31:0] bits);
    string names[NUM_EVT] = '{
        "LOCK",
        "LOSS_OF_LOCK",
        "FALSE_LOCK",
        "PHASE_HIT",
        "LOS",
        "OVERFLOW",
        "ALIAS",
        "STARVATION",
        "DIVERGENCE",
        "RUNAWAY",
        "SAMPLE_PARITY",
        "SYMBOL_PARITY",
        "RESTART",
        "CYCLE_SLIP",
        "QUAD_JUMP",
        "LEVEL_STEP"
    };
    string text = "";
    for (int b = 0; b < NUM_EVT; b++)
      if (bits[b]) text = {text, text == "" ? "" : " ", names[b]};
    return text == "" ? "none" : text;
  endfunction

  // Recovery from a hit, a dropout, a divergence or an overflow is held to
  // the recovery target. A parity restart and the release of a false lock
  // start a new acquisition, which is held to the acquisition bound.
  function automatic int fault_limit(fault_e kind);
    return kind == FAULT_PARITY || kind == FAULT_FALSE_LOCK ? lock_limit : recovery_limit;
  endfunction

  // Transmitter time of the channel in symbols, from its sample count
  function automatic longint transmit_symbol(int ch);
    return longint'($floor(real'(harness.source.generator[ch].sample_index) *
                           harness.source.generator[ch].symbol_rate *
                           (1.0 + harness.source.generator[ch].drift_ppm * 1.0e-6) / SAMPLE_RATE));
  endfunction

  // REGISTER ACCESS
  // The faults of several channels run as parallel processes, so the bus is
  // taken in turn.
  bit bus_taken = 1'b0;

  task automatic take_bus();
    while (bus_taken) @(posedge harness.clk);
    bus_taken = 1'b1;
  endtask

  task automatic reg_write(logic [ADDR_W-1:0] addr, logic [31:0] data);
    take_bus();
    harness.apb.write_check(addr, data);
    bus_taken = 1'b0;
  endtask

  task automatic reg_read(logic [ADDR_W-1:0] addr, output logic [31:0] data);
    logic error;
    take_bus();
    harness.apb.read(addr, data, error);
    bus_taken = 1'b0;
    if (error) fail($sformatf("read of 0x%03h returned PSLVERR", addr));
  endtask

  // SENT SYMBOLS
  tb_rng symbol_rng[NUM_CH];
  int sent_i[NUM_CH][$];
  int sent_q[NUM_CH][$];

  function automatic void sent_symbol(int ch, longint k, output int level_i, output int level_q);
    int draw_i, draw_q;
    level_i = 0;
    level_q = 0;
    if (k < 0) return;
    while (sent_i[ch].size() <= k) begin
      draw_symbol(symbol_rng[ch], MOD_QAM256, draw_i, draw_q);
      sent_i[ch].push_back(draw_i);
      sent_q[ch].push_back(draw_q);
    end
    level_i = sent_i[ch][k];
    level_q = sent_q[ch][k];
  endfunction

  // CHANNEL AS SENT
  // Every change of a channel's paths starts a setting from the first symbol
  // at or after the transmitter time of the next sample, and each checked
  // record takes the ideal receiver's Es/N0 of the setting its symbol was
  // sent under
  longint setting_symbol[NUM_CH][$];
  real setting_ideal_db[NUM_CH][$];
  real setting_rate[NUM_CH][$];  // symbol error rate less the tracking loss, -1 until needed
  longint setting_checked[NUM_CH][$];

  function automatic void note_paths(int ch, longint first_symbol);
    while (setting_symbol[ch].size() > 0 && setting_symbol[ch][$] >= first_symbol) begin
      void'(setting_symbol[ch].pop_back());
      void'(setting_ideal_db[ch].pop_back());
      void'(setting_rate[ch].pop_back());
      void'(setting_checked[ch].pop_back());
    end
    setting_symbol[ch].push_back(first_symbol);
    setting_ideal_db[ch].push_back(ideal_esn0_db(
                                   harness.programmed_esn0_db(ch),
                                   harness.source.generator[ch].rolloff,
                                   harness.source.generator[ch].path_delay,
                                   harness.source.generator[ch].path_re,
                                   harness.source.generator[ch].path_im
                                   ));
    setting_rate[ch].push_back(-1.0);
    setting_checked[ch].push_back(0);
  endfunction

  function automatic int setting_of(int ch, longint symbol);
    int found;
    found = 0;
    foreach (setting_symbol[ch][n]) if (setting_symbol[ch][n] <= symbol) found = n;
    return found;
  endfunction

  // Ideal-receiver Es/N0 of the checked records, or its span over settings
  function automatic string ideal_text(int ch);
    real low, high;
    bit seen;
    seen = 1'b0;
    low  = 0.0;
    high = 0.0;
    foreach (setting_checked[ch][n]) begin
      if (setting_checked[ch][n] == 0) continue;
      if (!seen || setting_ideal_db[ch][n] < low) low = setting_ideal_db[ch][n];
      if (!seen || setting_ideal_db[ch][n] > high) high = setting_ideal_db[ch][n];
      seen = 1'b1;
    end
    if (!seen) return $sformatf("%0.2f", setting_ideal_db[ch][$]);
    if (high - low < 0.005) return $sformatf("%0.2f", low);
    return $sformatf("%0.2f to %0.2f", low, high);
  endfunction

  function automatic bit fits_symbol(int ch, int index, longint delay, int quarters);
    int level_i, level_q, want_i, want_q;
    record_t record;
    record = harness.sink.records[ch][index];
    sent_symbol(ch, index + delay, level_i, level_q);
    rotate(level_i, level_q, quarters, want_i, want_q);
    return want_i == record.dec_i && want_q == record.dec_q;
  endfunction

  // CONFIGURATION
  task automatic configure_globals();
    reg_write(REG_CTRL, 32'h1);
    reg_write(REG_IRQ_CH_EN, '1);
    reg_write(REG_IRQ_EVENT_EN, 32'(1) << EVT_STARVATION);
  endtask

  function automatic void build_words(int ch, real rate, mod_e modulation);
    channel_cfg_t cfg;
    logic [31:0] channel[NUM_WORDS];
    cfg = recommended_cfg(modulation, rate);
    harness.diagnostic_overrides(cfg);
    if (role[ch] == "starve") begin
      cfg.tau_acq = starve_tau;
      cfg.tau_narrow = starve_tau;
    end
    channel_words(cfg, channel);
    foreach (channel[w]) words[ch][w] = channel[w];
  endfunction

  task automatic write_words(int ch);
    for (int w = 1; w < NUM_WORDS; w++) reg_write(harness.cfg_addr(ch, 6'(4 * w)), words[ch][w]);
    reg_write(harness.cfg_addr(ch, CFG_CFG), words[ch][0]);
  endtask

  task automatic apply(int ch, bit restart);
    reg_write(REG_APPLY, 32'(ch) | (32'(restart) << APPLY_RESTART_BIT));
    take_bus();
    harness.apb.poll(REG_APPLY_PENDING, 32'(1) << ch, '0);
    bus_taken = 1'b0;
  endtask

  task automatic set_source(int ch);
    harness.source.set_seed(ch, stream_seed[ch]);
    harness.source.set_modulation(ch, MOD_QAM256);
    harness.source.set_symbol_rate(ch, symbol_rate);
    harness.source.set_rolloff(ch, 0.15);
    harness.source.set_noise(ch, esn0_db);
    harness.source.set_carrier(ch, offset_hz[ch]);
    harness.source.set_drift(ch, drift_ppm);
    if (role[ch] == "echo") begin
      harness.source.clear_paths(ch);
      harness.source.add_path(ch, 0.0, 1.0, 0.0);
      harness.source.add_path(ch, echo_delay, echo_gain, 0.0);
    end
    harness.sink.set_modulation(ch, MOD_QAM256);
    note_paths(ch, -longint'(1) << 62);
  endtask

  // Source enable and add at fixed cycles, so that a channel run alone sees
  // exactly the same samples
  task automatic wait_cycle(longint target);
    if (cycle > target) fail($sformatf("cycle %0d already passed", target));
    while (cycle < target) @(posedge harness.clk);
  endtask

  task automatic start_channels(bit only[NUM_CH]);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!only[ch]) continue;
      wait_cycle(enable_cycle[ch]);
      harness.source.set_enable(ch, 1'b1);
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!only[ch]) continue;
      wait_cycle(apply_cycle[ch]);
      reg_write(REG_APPLY, 32'(ch));
    end
  endtask

  // RECORD SCAN
  always @(negedge harness.clk) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      while (scanned[ch] < harness.sink.records[ch].size()) begin
        if (harness.sink.records[ch][scanned[ch]].valid) begin
          if (!await_invalid[ch]) streak[ch]++;
        end else begin
          streak[ch] = 0;
          await_invalid[ch] = 1'b0;
        end
        scanned[ch]++;
      end
    end
  end

  // STICKY POLL
  task automatic poll_channel(int ch);
    logic [31:0] sticky, state;
    int last;
    reg_read(harness.sticky_addr(ch), sticky);
    reg_read(harness.status_addr(ch, STAT_STATE), state);
    if (int'(state[15:8]) > max_attempts[ch]) max_attempts[ch] = int'(state[15:8]);
    last = fault_sticky[ch].size() - 1;
    if (last < 0) return;
    if ((sticky & ~fault_sticky[ch][last]) != 0 && fault_detect[ch][last] < 0 &&
        (sticky & ~(32'(1) << EVT_LOCK)) != 0)
      fault_detect[ch][last] = transmit_symbol(ch);
    fault_sticky[ch][last] |= sticky;
  endtask

  task automatic poll_irq();
    logic [31:0] summary;
    if (harness.irq) irq_seen = 1'b1;
    reg_read(REG_IRQ_SUMMARY, summary);
    irq_summary_seen |= summary;
  endtask

  // FAULTS
  function automatic void open_fault(int ch, fault_e kind, longint start, longint from, bit counted);
    fault_kind[ch].push_back(kind);
    fault_start[ch].push_back(start);
    fault_from[ch].push_back(from);
    fault_counted[ch].push_back(counted);
    fault_sticky[ch].push_back('0);
    fault_detect[ch].push_back(-1);
  endfunction

  task automatic inject(int ch, int ram);
    logic [31:0] value;
    int waited;
    reg_write(REG_PARITY_INJECT, (32'(1) << INJECT_ARM_BIT) | (32'(ram) << INJECT_RAM_LSB) |
                                 32'(ch));
    waited = 0;
    do begin
      reg_read(REG_PARITY_INJECT, value);
      waited++;
    end while (value[INJECT_ARM_BIT] && waited < 2000);
    if (value[INJECT_ARM_BIT]) fail($sformatf("channel %0d: ARM of RAM %0d never cleared", ch, ram));
  endtask

  // Channel changes switched in at once, for the equalizer to fail on
  task automatic change_channel(int ch, int variant);
    string text;
    harness.source.clear_paths(ch);
    harness.source.add_path(ch, 0.0, 1.0, 0.0);
    case (variant)
      0: begin
        harness.source.add_path(ch, 1.0, 0.0, diverge_gain);
        text = $sformatf("echo %0.2fj at T", diverge_gain);
      end
      1: begin
        harness.source.add_path(ch, 1.0, 0.5, 0.0);
        text = "echo 0.5 at T";
      end
      2: begin
        harness.source.set_level(ch, 200.0);
        text = "level halved";
      end
      3: begin
        harness.source.set_level(ch, 100.0);
        text = "level quartered";
      end
      4: begin
        harness.source.set_level(ch, 800.0);
        text = "level doubled";
      end
      5: begin
        harness.source.add_path(ch, 0.5, 0.0, 0.5);
        text = "echo 0.5j at T/2";
      end
      6: begin
        harness.source.add_path(ch, 1.0, 0.3, 0.0);
        harness.source.set_level(ch, 200.0);
        text = "echo 0.3 at T, level halved";
      end
      default: begin
        harness.source.add_path(ch, 3.0, 0.9, 0.0);
        text = "echo 0.9 at 3T";
      end
    endcase
    note_paths(ch, harness.next_symbol_sent(ch));
    $display("channel %2d: channel change, %s", ch, text);
  endtask

  // One parity injection at a time, because PARITY_INJECT is global
  bit inject_taken = 1'b0;

  task automatic apply_fault(int ch);
    fault_e kind;
    longint now, start;
    int stage;
    logic [31:0] sticky;
    stage = next_stage[ch];
    kind = plan_kind[ch][stage];
    busy[ch] = 1'b1;
    reg_write(harness.sticky_addr(ch), ALL_STICKY);
    now = transmit_symbol(ch);
    start = now + HOLD_OFF;
    case (kind)
      FAULT_HIT: begin
        harness.source.add_phase_hit(ch, int'(start), 45.0);
        open_fault(ch, kind, start, start, 1'b1);
      end
      FAULT_DROP_ZERO, FAULT_DROP_STOP: begin
        harness.source.add_dropout(ch, int'(start), DROPOUT_SYMBOLS, kind == FAULT_DROP_ZERO);
        open_fault(ch, kind, start, start + DROPOUT_SYMBOLS, 1'b1);
      end
      FAULT_DIVERGE: begin
        change_channel(ch, diverge_variant >= 0 ? diverge_variant : ch % 8);
        open_fault(ch, kind, now, now, 1'b1);
      end
      FAULT_PARITY: begin
        while (inject_taken) @(posedge harness.clk);
        inject_taken = 1'b1;
        start = transmit_symbol(ch);
        open_fault(ch, kind, start, start, 1'b1);
        inject(ch, plan_ram[ch][stage]);
        if (plan_ram2[ch][stage] >= 0) inject(ch, plan_ram2[ch][stage]);
        inject_taken = 1'b0;
        $display("channel %2d: parity injected in RAM %0d%s at symbol %0d", ch,
                 plan_ram[ch][stage], plan_ram2[ch][stage] >= 0 ? $sformatf(
                 " and RAM %0d with its restart pending", plan_ram2[ch][stage]) : "", start);
      end
      FAULT_FALSE_LOCK: begin
        longint release_symbol;
        int waited;
        // The rotator is held at 45 degrees through the S-curve settings
        reg_write(harness.cfg_addr(ch, CFG_SCURVE_PHASE), 32'h2000);
        reg_write(harness.cfg_addr(ch, CFG_CFG), words[ch][0] | (32'(1) << CFG_SCURVE_BIT));
        apply(ch, 1'b0);
        start = transmit_symbol(ch);
        open_fault(ch, kind, start, start, 1'b1);
        waited = 0;
        do begin
          repeat (poll_cycles) @(posedge harness.clk);
          poll_channel(ch);
          waited += poll_cycles;
        end while (!fault_sticky[ch][$][EVT_FALSE_LOCK] &&
                   transmit_symbol(ch) < start + recovery_limit);
        if (!fault_sticky[ch][$][EVT_FALSE_LOCK])
          fail($sformatf("channel %0d: no FALSE_LOCK within %0d symbols of the 45 degree hold", ch,
                         recovery_limit));
        repeat (int'(real'(false_lock_hold) * real'(CLOCK_KHZ) * 1.0e3 / symbol_rate))
          @(posedge harness.clk);
        reg_write(harness.cfg_addr(ch, CFG_CFG), words[ch][0]);
        apply(ch, 1'b0);
        release_symbol = transmit_symbol(ch);
        fault_from[ch][$] = release_symbol;
        $display("channel %2d: S-curve hold at 45 degrees from symbol %0d to %0d, %s", ch, start,
                 release_symbol, sticky_text(fault_sticky[ch][$]));
      end
      default: ;
    endcase
    if (kind != FAULT_PARITY && kind != FAULT_FALSE_LOCK)
      $display("channel %2d: %s at symbol %0d", ch, fault_name(kind), fault_start[ch][$]);
    await_invalid[ch] = 1'b1;
    streak[ch] = 0;
    next_stage[ch]++;
    busy[ch] = 1'b0;
  endtask

  // Faults follow each channel's own tracking, or in the synchronous runs
  // start once every channel has tracked long enough at least once. A channel is finished when
  // its last fault is followed by tail_records valid records in a row, or
  // when its time is up.
  task automatic run_faults(bit synchronous);
    bit all_done;
    longint now;
    int needed;
    forever begin
      repeat (poll_cycles) @(posedge harness.clk);
      all_done = 1'b1;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!running[ch] || finished[ch]) continue;
        if (plan_kind[ch].size() == 0 && role[ch] != "starve") continue;
        all_done = 1'b0;
        if (busy[ch]) continue;
        poll_channel(ch);
        now = transmit_symbol(ch);
        if (role[ch] == "starve") begin
          if (streak[ch] >= tail_records || now > lock_limit) finished[ch] = 1'b1;
          continue;
        end
        needed = next_stage[ch] > 0 ? retrack_records : role[ch] == "echo" ? echo_track :
            track_records;
        if (next_stage[ch] == 0 && streak[ch] >= needed) ready[ch] = 1'b1;
        if (next_stage[ch] < plan_kind[ch].size()) begin
          if (next_stage[ch] == 0 && now > lock_limit && !ready[ch]) begin
            miss($sformatf("channel %2d: no %0d valid records in a row within %0d symbols", ch,
                           needed, lock_limit));
            finished[ch] = 1'b1;
          end else if (next_stage[ch] > 0 &&
                       now > fault_from[ch][$] + fault_limit(fault_kind[ch][$]) + 4000) begin
            finished[ch] = 1'b1;
          end else if (streak[ch] >= needed && !synchronous) begin
            fork
              automatic int fault_ch = ch;
              apply_fault(fault_ch);
            join_none
            busy[ch] = 1'b1;
          end
        end else if (streak[ch] >= tail_records ||
                     now > fault_from[ch][$] + fault_limit(fault_kind[ch][$]) + 4000) begin
          finished[ch] = 1'b1;
        end
      end
      poll_irq();
      if (all_done) break;
      if (synchronous && ready_for_sync()) break;
    end
  endtask

  function automatic bit ready_for_sync();
    for (int ch = 0; ch < NUM_CH; ch++)
      if (running[ch] && plan_kind[ch].size() > 0 && !finished[ch] && !ready[ch])
        return 1'b0;
    return 1'b1;
  endfunction

  // FULL BACKPRESSURE DURING RECOVERY
  // Every channel takes a phase hit, and the FEC holds TREADY low while the
  // channels re-acquire, long enough for every ingest FIFO to overflow.
  task automatic run_backpressure();
    longint release_symbol[NUM_CH];
    longint stall_symbol[NUM_CH];
    run_faults(1'b1);
    for (int ch = 0; ch < NUM_CH; ch++)
      if (running[ch] && !finished[ch]) begin
        fork
          automatic int fault_ch = ch;
          apply_fault(fault_ch);
        join_none
        #0;
      end
    repeat (stall_delay) @(posedge harness.clk);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      stall_symbol[ch] = transmit_symbol(ch);
      if (running[ch] && !finished[ch]) poll_channel(ch);
    end
    $display("TREADY held low for %0d cycles from cycle %0d", stall_cycles, cycle);
    harness.sink.set_stalls(stall_cycles, 1 << 30);
    repeat (stall_cycles) @(posedge harness.clk);
    harness.sink.set_random_ready(ready_low);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!running[ch] || finished[ch]) continue;
      release_symbol[ch] = transmit_symbol(ch);
      fault_counted[ch][$] = 1'b0;
      reg_write(harness.sticky_addr(ch), ALL_STICKY);
      open_fault(ch, FAULT_OVERFLOW, stall_symbol[ch], release_symbol[ch], 1'b1);
      await_invalid[ch] = 1'b1;
      streak[ch] = 0;
    end
    run_faults(1'b0);
  endtask

  // FORCED EQUALIZER DIVERGENCE
  // None of the channel changes tried here (echoes of 0.3 to 0.9, level
  // steps) raised DIVERGENCE at the reset EQ_DIVERGE, so the divergence is
  // forced through TAP_BOUND, which is global. A bound below the reference
  // tap makes every channel diverge on its next update.
  task automatic run_diverge();
    logic [31:0] forced;
    run_faults(1'b1);
    forced = {16'h2000, EQ_STEP_RESET[15:0]};
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!running[ch] || finished[ch] || plan_kind[ch].size() == 0) continue;
      reg_write(harness.sticky_addr(ch), ALL_STICKY);
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!running[ch] || finished[ch] || plan_kind[ch].size() == 0) continue;
      open_fault(ch, FAULT_DIVERGE, transmit_symbol(ch), 0, 1'b1);
    end
    reg_write(REG_EQ_STEP, forced);
    $display("TAP_BOUND 0.5 from symbol %0d of channel 0", transmit_symbol(0));
    repeat (diverge_hold) @(posedge harness.clk);
    reg_write(REG_EQ_STEP, EQ_STEP_RESET);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!running[ch] || finished[ch] || plan_kind[ch].size() == 0) continue;
      fault_from[ch][$] = transmit_symbol(ch);
      await_invalid[ch] = 1'b1;
      streak[ch] = 0;
      next_stage[ch] = 1;
    end
    $display("TAP_BOUND back to its reset value at symbol %0d of channel 0", transmit_symbol(0));
    run_faults(1'b0);
  endtask

  // RECORD ANALYSIS
  int seg_first[$];
  int seg_last[$];
  longint seg_delay[$];
  int seg_quarters[$];
  bit seg_aligned[$];

  // Delay and rotation that fit the start of a run of valid records
  function automatic bit align(int ch, int first, int last, longint low, longint high,
                               output longint delay, output int quarters);
    int count, quick, best, second, hits;
    count = last - first + 1;
    if (count > SEARCH_RECORDS) count = SEARCH_RECORDS;
    quick = count < QUICK_RECORDS ? count : QUICK_RECORDS;
    best = -1;
    second = 0;
    delay = 0;
    quarters = 0;
    for (longint d = low; d <= high; d++) begin
      for (int q = 0; q < 4; q++) begin
        hits = 0;
        for (int n = 0; n < quick; n++) if (fits_symbol(ch, first + n, d, q)) hits++;
        if (hits * 4 < quick * 3) continue;
        for (int n = quick; n < count; n++) if (fits_symbol(ch, first + n, d, q)) hits++;
        if (hits > best) begin
          second = best < 0 ? 0 : best;
          best = hits;
          delay = d;
          quarters = q;
        end else if (hits > second) second = hits;
      end
    end
    return best * 2 >= count && second * 10 <= count;
  endfunction

  function automatic void find_segments(int ch);
    int first;
    seg_first.delete();
    seg_last.delete();
    first = -1;
    for (int n = 0; n <= harness.sink.records[ch].size(); n++) begin
      if (n < harness.sink.records[ch].size() && harness.sink.records[ch][n].valid) begin
        if (first < 0) first = n;
      end else if (first >= 0) begin
        seg_first.push_back(first);
        seg_last.push_back(n - 1);
        first = -1;
      end
    end
  endfunction

  function automatic void show_records(int ch, int first, int count);
    int level_i, level_q, want_i, want_q;
    for (int n = first; n < first + count && n < harness.sink.records[ch].size(); n++) begin
      sent_symbol(ch, n + seg_delay[$], level_i, level_q);
      rotate(level_i, level_q, seg_quarters[$], want_i, want_q);
      $display("  record %0d, sent %0d %0d: %s", n, want_i, want_q,
               record_text(harness.sink.records[ch][n]));
    end
  endfunction

  // Every valid record against its sent symbol, run by run, and the wrong
  // ones of the channel against the noise behind the ideal receiver
  task automatic check_decisions(int ch);
    longint low, high, delay, channel_checked, channel_wrong, allowed, programmed_allowed;
    int quarters, level_i, level_q, want_i, want_q, wrong, far, block_wrong, count, setting;
    real error_power, mer_db, expected;
    record_t record;
    bit ok;
    seg_delay.delete();
    seg_quarters.delete();
    seg_aligned.delete();
    low = -64;
    high = 640;
    channel_checked = 0;
    channel_wrong = 0;
    foreach (setting_checked[ch][n]) setting_checked[ch][n] = 0;
    foreach (seg_first[s]) begin
      count = seg_last[s] - seg_first[s] + 1;
      ok = 1'b0;
      if (s > 0) begin
        // A short run, or one after a flag inside a lock, keeps the alignment
        int hits = 0;
        for (int n = seg_first[s]; n <= seg_last[s] && n < seg_first[s] + SEARCH_RECORDS; n++)
          if (fits_symbol(ch, n, seg_delay[s-1], seg_quarters[s-1])) hits++;
        if (hits * 2 >= (count < SEARCH_RECORDS ? count : SEARCH_RECORDS)) begin
          ok = 1'b1;
          delay = seg_delay[s-1];
          quarters = seg_quarters[s-1];
        end
      end
      if (!ok) ok = align(ch, seg_first[s], seg_last[s], low, high, delay, quarters);
      seg_delay.push_back(delay);
      seg_quarters.push_back(quarters);
      seg_aligned.push_back(ok);
      if (!ok) begin
        fail($sformatf("channel %0d: valid records %0d to %0d fit no single delay and rotation", ch,
                       seg_first[s], seg_last[s]));
        show_records(ch, seg_first[s], 8);
        continue;
      end
      low  = delay - 64;
      high = delay + 640;

      wrong = 0;
      far = 0;
      block_wrong = 0;
      error_power = 0.0;
      for (int n = seg_first[s]; n <= seg_last[s]; n++) begin
        record = harness.sink.records[ch][n];
        setting = setting_of(ch, n + delay);
        setting_checked[ch][setting]++;
        sent_symbol(ch, n + delay, level_i, level_q);
        rotate(level_i, level_q, quarters, want_i, want_q);
        error_power += real'(record.eq_i - want_i * LEVEL_STEP) ** 2 +
            real'(record.eq_q - want_q * LEVEL_STEP) ** 2;
        if (want_i != record.dec_i || want_q != record.dec_q) begin
          wrong++;
          block_wrong++;
          $display(
              "wrong valid record: channel %0d record %0d symbol %0d expected %0d %0d seen %0d %0d",
              ch, n, n + delay, want_i, want_q, record.dec_i, record.dec_q);
          if (want_i - record.dec_i > 2 || record.dec_i - want_i > 2 ||
              want_q - record.dec_q > 2 || record.dec_q - want_q > 2)
            far++;
        end
        if ((n - seg_first[s]) % BLOCK == BLOCK - 1 || n == seg_last[s]) begin
          if (block_wrong * 2 > BLOCK) begin
            fail($sformatf("channel %0d: %0d of the valid records up to %0d are wrong", ch,
                           block_wrong, n));
            show_records(ch, n - BLOCK + 1, BLOCK);
          end
          block_wrong = 0;
        end
      end

      mer_db = 10.0 * $log10(symbol_energy(MOD_QAM256) * real'(LEVEL_STEP) ** 2 * real'(count) /
                             error_power);
      $display("channel %2d: valid records %0d to %0d carry symbol r + %0d at %0d degrees, %0d wrong, MER %0.2f dB against the sent symbols",
               ch, seg_first[s], seg_last[s], delay, 90 * quarters, wrong, mer_db);
      if (far != 0) fail($sformatf("channel %0d: %0d valid decisions are not neighbours", ch, far));
      channel_checked += count;
      channel_wrong += wrong;
    end

    // Noise errors behind the ideal receiver, each record at the setting of
    // its symbol, and at the programmed Es/N0 for comparison only
    expected = 0.0;
    foreach (setting_checked[ch][n]) begin
      if (setting_checked[ch][n] == 0) continue;
      if (setting_rate[ch][n] < 0.0)
        setting_rate[ch][n] = symbol_error_rate(MOD_QAM256,
                                                setting_ideal_db[ch][n] - IMPLEMENTATION_LOSS_DB);
      expected += real'(setting_checked[ch][n]) * setting_rate[ch][n];
    end
    allowed = poisson_quantile(expected, ALLOWANCE_TAIL);
    programmed_allowed = wrong_allowance(MOD_QAM256, harness.programmed_esn0_db(ch),
                                         channel_checked);
    $display("channel %2d: %0d valid records checked, %0d wrong, %0.1f expected and %0d allowed at the ideal receiver's Es/N0 %s dB (%0d allowed at the programmed %0.1f dB)",
             ch, channel_checked, channel_wrong, expected, allowed, ideal_text(ch),
             programmed_allowed, harness.programmed_esn0_db(ch));
    if (channel_wrong > allowed)
      fail($sformatf("channel %0d: %0d wrong valid decisions, at most %0d allowed by the noise", ch,
                     channel_wrong, allowed));
  endtask

  // Recovery of every fault, from the runs of valid records
  longint recovery_times[$];

  task automatic check_recovery(int ch);
    longint first_symbol, last_symbol, recovered;
    int late;
    bit tracking;
    foreach (fault_kind[ch][f]) begin
      recovered = -1;
      tracking = 1'b0;
      // A run that fits no alignment has already failed, and its symbols
      // are unknown
      foreach (seg_first[s]) begin
        if (!seg_aligned[s]) continue;
        first_symbol = seg_first[s] + seg_delay[s];
        last_symbol  = seg_last[s] + seg_delay[s];
        if (first_symbol < fault_start[ch][f] && last_symbol >= fault_start[ch][f]) begin
          late = int'(last_symbol - fault_start[ch][f] + 1);
          fail($sformatf("channel %0d: %0d valid records carry symbols at or after the %s at symbol %0d",
                         ch, late, fault_name(fault_kind[ch][f]), fault_start[ch][f]));
        end
        if (recovered < 0 && first_symbol >= fault_start[ch][f]) recovered = first_symbol;
        if (first_symbol < fault_start[ch][f] && last_symbol >= fault_start[ch][f] - 2 * HOLD_DEPTH)
          tracking = 1'b1;
      end
      $display("channel %2d: %s at symbol %0d, detected by symbol %0d, sticky %s", ch,
               fault_name(fault_kind[ch][f]), fault_start[ch][f], fault_detect[ch][f],
               sticky_text(fault_sticky[ch][f]));
      check_sticky(ch, f, tracking);
      print_latency(ch, f);
      if (!fault_counted[ch][f]) continue;
      if (recovered < 0) begin
        miss($sformatf("channel %2d: %s at symbol %0d, not tracking again by the end", ch,
                       fault_name(fault_kind[ch][f]), fault_start[ch][f]));
      end else begin
        recovery_times.push_back(recovered - fault_from[ch][f]);
        $display("channel %2d: recovery time %0d symbols (first valid record carries symbol %0d)",
                 ch, recovered - fault_from[ch][f], recovered);
        if (recovered - fault_from[ch][f] > fault_limit(fault_kind[ch][f]))
          miss($sformatf("channel %2d: %s, recovery took %0d symbols", ch,
                         fault_name(fault_kind[ch][f]), recovered - fault_from[ch][f]));
      end
    end
  endtask

  // Detection latency of a fault in records, from the record that carries
  // its first symbol in the lock before it to the first job with an event
  // other than LOCK. It is printed against the hold-back and checks nothing.
  function automatic void print_latency(int ch, int f);
    longint first, detected;
    int found;
    first = -1;
    foreach (seg_first[s])
      if (seg_aligned[s] && seg_first[s] + seg_delay[s] < fault_start[ch][f])
        first = fault_start[ch][f] - seg_delay[s];
    if (first < 0) begin
      $display("channel %2d: %s at symbol %0d, no lock before it to count the latency from", ch,
               fault_name(fault_kind[ch][f]), fault_start[ch][f]);
      return;
    end
    found = -1;
    foreach (event_job[ch][n]) begin
      if (event_job[ch][n] >= first - 8) begin
        found = n;
        break;
      end
    end
    if (found < 0) begin
      $display("channel %2d: %s from record %0d, no event after it", ch,
               fault_name(fault_kind[ch][f]), first);
      return;
    end
    detected = event_job[ch][found];
    // A parity injection or a stop of the samples acts on the jobs in flight,
    // a few records ahead of the transmitter's time, so the event may come
    // first. Its latency is then 0.
    if (detected < first)
      $display("channel %2d: %s from record %0d, detected on record %0d (%s), %0d records before the one estimated from the transmitter's time, latency 0 records",
               ch, fault_name(fault_kind[ch][f]), first, detected,
               sticky_text(32'(event_bits[ch][found])), first - detected);
    else
      $display("channel %2d: %s from record %0d, detected on record %0d (%s), latency %0d records, %s the %0d-record hold-back",
               ch, fault_name(fault_kind[ch][f]), first, detected,
               sticky_text(32'(event_bits[ch][found])), detected - first,
               detected - first < HOLD_DEPTH ? "within" : "beyond", HOLD_DEPTH);
  endfunction

  // A hit can only be detected on a channel that was tracking when it came
  task automatic check_sticky(int ch, int f, bit tracking);
    logic [31:0] bits;
    bits = fault_sticky[ch][f];
    case (fault_kind[ch][f])
      FAULT_HIT:
      if ((bits & DETECTED) == 0 && tracking)
        fail($sformatf("channel %0d: phase hit raised no detection", ch));
      FAULT_DROP_ZERO, FAULT_DROP_STOP:
      if (!bits[EVT_LOS]) fail($sformatf("channel %0d: dropout raised no LOS", ch));
      FAULT_DIVERGE:
      if (!bits[EVT_DIVERGENCE] && role[ch] == "diverge")
        fail($sformatf("channel %0d: the low TAP_BOUND raised no DIVERGENCE", ch));
      FAULT_FALSE_LOCK:
      if (!bits[EVT_FALSE_LOCK]) fail($sformatf("channel %0d: no FALSE_LOCK", ch));
      FAULT_OVERFLOW: begin
        int gaps = 0;
        if (!bits[EVT_OVERFLOW]) fail($sformatf("channel %0d: stall raised no OVERFLOW", ch));
        foreach (harness.sink.records[ch][n]) if (harness.sink.records[ch][n].gap) gaps++;
        $display("channel %2d: %0d records carry GAP", ch, gaps);
        if (gaps == 0) fail($sformatf("channel %0d: no record carries GAP after the overflow", ch));
      end
      FAULT_PARITY: begin
        int ram = plan_ram[ch][f];
        if (ram <= 3 && !bits[EVT_SAMPLE_PARITY])
          fail($sformatf("channel %0d: RAM %0d injection raised no SAMPLE_PARITY", ch, ram));
        if (ram >= 4 && !bits[EVT_SYMBOL_PARITY])
          fail($sformatf("channel %0d: RAM %0d injection raised no SYMBOL_PARITY", ch, ram));
        if (plan_ram2[ch][f] >= 4 && !bits[EVT_SYMBOL_PARITY])
          fail($sformatf("channel %0d: second injection raised no SYMBOL_PARITY", ch));
      end
      default: ;
    endcase
  endtask

  // STARVING TAU
  // The channel is added with a tau above every point of 256-QAM. The first
  // attempt must starve, and the next runs on the default tau and locks.
  task automatic check_starvation(int ch);
    logic [31:0] sticky, active, state;
    longint first_valid;
    reg_read(harness.sticky_addr(ch), sticky);
    reg_read(harness.status_addr(ch, STAT_DET_ACTIVE), active);
    reg_read(harness.status_addr(ch, STAT_STATE), state);
    first_valid = -1;
    foreach (harness.sink.records[ch][n])
      if (harness.sink.records[ch][n].valid) begin
        first_valid = n;
        break;
      end
    $display("channel %2d: sticky %s, most failed attempts %0d, DET_ACTIVE %0d, first valid record %0d",
             ch, sticky_text(sticky), max_attempts[ch], active, first_valid);
    if (!sticky[EVT_STARVATION]) fail("STARVATION sticky bit not set");
    if (!irq_seen) fail("o_irq never seen high with STARVATION enabled");
    if (!irq_summary_seen[ch]) fail("IRQ_SUMMARY never showed the channel");
    if (max_attempts[ch] < 1) fail("no failed attempt counted");
    if (!sticky[EVT_LOCK]) fail("no LOCK after the starved attempt");
    if (active == 0) fail("DET_ACTIVE is zero at the end");
    if (first_valid < 0) miss($sformatf("channel %2d: never locked after starvation", ch));
  endtask

  // CHANNEL RUN ALONE
  // Reset, the same channel on its own with the same add cycle, and every
  // record compared with the run among the others.
  logic [OUT_TDATA_W-1:0] among[NUM_CH][$];

  task automatic compare_alone(int ch, longint end_cycle);
    bit only[NUM_CH];
    int count;
    harness.reset_assert();
    for (int c = 0; c < NUM_CH; c++) begin
      harness.source.set_enable(c, 1'b0);
      harness.sink.records[c].delete();
      scanned[c] = 0;
      only[c] = c == ch;
    end
    harness.source.restart_channel(ch);
    repeat (7) @(posedge harness.clk);
    harness.reset_release();
    configure_globals();
    write_words(ch);
    start_channels(only);
    wait_cycle(end_cycle);
    count = harness.sink.records[ch].size();
    if (among[ch].size() < count) count = among[ch].size();
    for (int n = 0; n < count; n++) begin
      if (encode_record(harness.sink.records[ch][n]) != among[ch][n]) begin
        $display("channel %0d alone: record %0d is the first to differ", ch, n);
        fail($sformatf("channel %0d record %0d differs alone: %s, among the others: %s", ch, n,
                       record_text(harness.sink.records[ch][n]),
                       record_text(decode_record(among[ch][n]))));
        return;
      end
    end
    $display("channel %2d alone: %0d records, %0d among the others, the first %0d identical", ch,
             harness.sink.records[ch].size(), among[ch].size(), count);
    if (count == 0 || harness.sink.records[ch].size() + HOLD_DEPTH < among[ch].size() ||
        among[ch].size() + HOLD_DEPTH < harness.sink.records[ch].size())
      fail($sformatf("channel %0d: record counts differ by more than the hold-back", ch));
  endtask

  // MID-STREAM RECONFIGURATION, ADD AND REMOVE
  task automatic wait_symbol(int ch, longint symbol);
    while (transmit_symbol(ch) < symbol) @(posedge harness.clk);
  endtask

  task automatic run_reconfigure(int changed, int removed);
    longint removal_record;
    int late_valid;
    $display("channel %0d reconfigured, channel %0d removed and added again", changed, removed);

    wait_symbol(0, run_symbols / 6);
    words[changed][0][CFG_MOD_LSB+:3] = 3'(MOD_QAM64);
    reg_write(harness.cfg_addr(changed, CFG_CFG), words[changed][0]);
    harness.sink.clear_modulation(changed);
    harness.source.set_modulation(changed, MOD_QAM64);
    apply(changed, 1'b0);
    $display("symbol %0d: channel %0d to 64-QAM in place", transmit_symbol(0), changed);

    wait_symbol(0, run_symbols / 3);
    reg_write(harness.cfg_addr(removed, CFG_CFG), words[removed][0] & ~32'(1));
    apply(removed, 1'b0);
    removal_record = harness.sink.records[removed].size();
    $display("symbol %0d: channel %0d removed", transmit_symbol(0), removed);

    wait_symbol(0, run_symbols / 2);
    build_words(changed, 3.0e6, MOD_QAM64);
    harness.source.set_symbol_rate(changed, 3.0e6);
    write_words(changed);
    apply(changed, 1'b1);
    $display("symbol %0d: channel %0d to 3 Msym/s with a restart", transmit_symbol(0), changed);

    wait_symbol(0, 2 * run_symbols / 3);
    reg_write(harness.cfg_addr(removed, CFG_CFG), words[removed][0]);
    apply(removed, 1'b0);
    $display("symbol %0d: channel %0d added again", transmit_symbol(0), removed);

    wait_symbol(0, 5 * run_symbols / 6);
    words[changed][0][CFG_ACQ_DET_LSB+:2] = 2'(DET_DD);
    reg_write(harness.cfg_addr(changed, CFG_CFG), words[changed][0]);
    apply(changed, 1'b0);
    $display("symbol %0d: channel %0d acquires with the DD detector", transmit_symbol(0), changed);

    wait_symbol(0, run_symbols);
    late_valid = 0;
    for (int n = int'(removal_record); n < harness.sink.records[removed].size(); n++)
      if (harness.sink.records[removed][n].valid) late_valid++;
    $display("channel %0d: %0d records after its removal, %0d of them valid", removed,
             harness.sink.records[removed].size() - removal_record, late_valid);
    if (harness.sink.records[removed].size() <= removal_record)
      fail("no record of the re-added channel after its removal");
    untouched[changed] = 1'b0;
    untouched[removed] = 1'b0;
    checked[changed]   = 1'b0;
  endtask

  // COMMANDS CLOSE TOGETHER
  // A phase hit just after TRACK entry makes the recovery controller send
  // its tracking command and then a loss of lock command a few pairs later.
  // A first run among the others finds each spacing channel's TRACK entry
  // from its first valid record, and a second run, identical up to the
  // hits, puts a 45 degree hit on each at its own offset from that entry,
  // so the spacing of the two commands sweeps over the detector latency.
  // Each spacing channel is then run alone with its hit and compared record
  // for record.
  task automatic run_spacing();
    longint entry[NUM_CH];
    longint delay, last_entry;
    int quarters, offset;
    bit waiting;

    // First run, hits off
    forever begin
      repeat (poll_cycles) @(posedge harness.clk);
      waiting = 1'b0;
      for (int ch = 0; ch < fault_channels; ch++)
        if (streak[ch] < SEARCH_RECORDS && transmit_symbol(ch) <= lock_limit) waiting = 1'b1;
      if (!waiting) break;
    end
    last_entry = 0;
    for (int ch = 0; ch < fault_channels; ch++) begin
      entry[ch] = -1;
      find_segments(ch);
      if (seg_first.size() == 0) begin
        fail($sformatf("channel %0d: no valid record within %0d symbols", ch, lock_limit));
        continue;
      end
      if (!align(ch, seg_first[0], seg_last[0], -64, 640, delay, quarters)) begin
        fail($sformatf("channel %0d: its first valid records fit no delay and rotation", ch));
        continue;
      end
      entry[ch] = seg_first[0] + delay;
      if (entry[ch] > last_entry) last_entry = entry[ch];
    end

    // Second run, the same up to the hits
    harness.reset_assert();
    for (int c = 0; c < NUM_CH; c++) begin
      harness.source.set_enable(c, 1'b0);
      harness.sink.records[c].delete();
      scanned[c] = 0;
      streak[c] = 0;
      if (running[c]) harness.source.restart_channel(c);
    end
    for (int ch = 0; ch < fault_channels; ch++) begin
      if (entry[ch] < 0) continue;
      offset = spacing_first + spacing_step * ch;
      harness.source.add_phase_hit(ch, int'(entry[ch] + offset), 45.0);
      $display("channel %2d: first valid record carries symbol %0d, hit at %0d", ch, entry[ch],
               entry[ch] + offset);
    end
    repeat (7) @(posedge harness.clk);
    harness.reset_release();
    configure_globals();
    for (int ch = 0; ch < NUM_CH; ch++) if (running[ch]) write_words(ch);
    start_channels(running);
    wait_symbol(0, last_entry + run_symbols);
    for (int ch = 0; ch < NUM_CH; ch++) untouched[ch] = running[ch] && ch < fault_channels;
  endtask

  // ACQUISITION DETECTOR SWITCH
  // With the default ring weights of 256-QAM (8 and 2) every active CPD
  // output is +-8U or +-2U, U being the weight unit, so a CPD window holds
  // DET_SUMSQ = 4U^2 (DET_ACTIVE + 15 n) with n outputs of 8U, and DET_SUM
  // is a multiple of 2U. The PD's and the DD's finer outputs fit no such U.
  // A window counts only when every STATE read since the window before it
  // was INIT, SETTLE, ACQ or NARROW, where the acquisition detector is
  // selected.
  function automatic bit cpd_window(longint active, longint squares, longint sum);
    longint divisor, quotient, unit;
    for (longint heavy = 0; heavy <= active; heavy++) begin
      divisor = 4 * (active + 15 * heavy);
      if (squares % divisor != 0) continue;
      quotient = squares / divisor;
      unit = longint'($sqrt(real'(quotient)));
      if (unit > 0 && unit * unit == quotient && sum % (2 * unit) == 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  logic [31:0] window_words[5];
  bit window_seen;
  bit window_pure;

  // DET_SYMBOLS to DET_SUMSQ_HI
  function automatic logic [ADDR_W-1:0] det_addr(int ch, int word);
    return harness.status_addr(ch, STAT_DET_SYMBOLS + 6'(4 * word));
  endfunction

  function automatic bit acquiring(logic [31:0] state);
    return state[2:0] == 3'(ST_INIT) || state[2:0] == 3'(ST_SETTLE) ||
        state[2:0] == 3'(ST_ACQ) || state[2:0] == 3'(ST_NARROW);
  endfunction

  // Returns 0 when no new window was read, 1 for a PD-like window, 2 for a
  // CPD-like one and 3 for a window that shows neither
  task automatic sample_detector(int ch, output int kind);
    logic [31:0] state_first, state_last, first[5], second[5];
    bit same;
    kind = 0;
    reg_read(harness.status_addr(ch, STAT_STATE), state_first);
    for (int w = 0; w < 5; w++) reg_read(det_addr(ch, w), first[w]);
    for (int w = 0; w < 5; w++) reg_read(det_addr(ch, w), second[w]);
    reg_read(harness.status_addr(ch, STAT_STATE), state_last);
    same = 1'b1;
    for (int w = 0; w < 5; w++) if (first[w] != second[w]) same = 1'b0;
    if (!acquiring(state_first) || !acquiring(state_last)) window_pure = 1'b0;
    if (!same) return;
    for (int w = 0; w < 5; w++) if (first[w] != window_words[w]) kind = 3;
    if (kind == 0) return;
    if (window_seen && window_pure && first[1] != 0 && (first[3] | first[4]) != 0) begin
      kind = cpd_window(longint'(first[1]), longint'({first[4], first[3]}),
                        longint'($signed(first[2]))) ? 2 : 1;
      $display("channel %2d symbol %0d: %s window of %0d symbols, %0d active, sum %0d, squares 0x%08h%08h",
               ch, transmit_symbol(ch), kind == 2 ? "CPD-like" : "PD-like", first[0], first[1],
               $signed(first[2]), first[4], first[3]);
    end else begin
      kind = 3;
    end
    foreach (first[w]) window_words[w] = first[w];
    window_seen = 1'b1;
    window_pure = acquiring(state_last);
  endtask

  // The next window read starts a clean count
  task automatic restart_windows(int ch);
    for (int w = 0; w < 5; w++) reg_read(det_addr(ch, w), window_words[w]);
    window_seen = 1'b1;
    window_pure = 1'b1;
  endtask

  // Polls the channel's detector windows until it has tracked for
  // track_records valid records or limit symbols have passed
  task automatic watch_acquisition(int ch, longint limit, output int pd_windows,
                                   output int cpd_windows, output bit tracked);
    int kind;
    longint start;
    start = transmit_symbol(ch);
    pd_windows = 0;
    cpd_windows = 0;
    tracked = 1'b0;
    while (transmit_symbol(ch) - start < limit) begin
      sample_detector(ch, kind);
      if (kind == 1) pd_windows++;
      if (kind == 2) cpd_windows++;
      if (streak[ch] >= track_records) begin
        tracked = 1'b1;
        break;
      end
      repeat (poll_cycles) @(posedge harness.clk);
    end
  endtask

  task automatic run_detector(int ch);
    int pd_windows, cpd_windows;
    bit tracked;
    logic [31:0] value;
    longint switch_symbol;
    $display("channel %0d acquires with the PD, then switches to the CPD by an apply with restart", ch);

    restart_windows(ch);
    watch_acquisition(ch, lock_limit, pd_windows, cpd_windows, tracked);
    $display("channel %0d with the PD: %0d PD-like and %0d CPD-like windows in acquisition, %s",
             ch, pd_windows, cpd_windows, tracked ? "tracking" : "not tracking");
    if (!tracked) fail($sformatf("channel %0d did not track with the PD", ch));
    if (pd_windows == 0 || cpd_windows != 0)
      fail($sformatf("channel %0d: the PD acquisition shows %0d PD-like and %0d CPD-like windows",
                     ch, pd_windows, cpd_windows));

    // Pending CFG with the CPD and its profile, then the copy with restart
    words[ch][0][CFG_ACQ_DET_LSB+:2] = 2'(DET_CPD);
    words[ch][0][CFG_PROFILE_LSB+:2] = 2'd1;
    reg_write(harness.cfg_addr(ch, CFG_CFG), words[ch][0]);
    reg_read(harness.cfg_addr(ch, CFG_CFG), value);
    if (value != words[ch][0])
      fail($sformatf("channel %0d: CFG reads 0x%08h, 0x%08h written", ch, value, words[ch][0]));
    apply(ch, 1'b1);
    switch_symbol = transmit_symbol(ch);
    await_invalid[ch] = 1'b1;
    streak[ch] = 0;
    $display("symbol %0d: channel %0d restarted with the CPD, CFG 0x%08h", switch_symbol, ch,
             words[ch][0]);

    // The mirror may show TRACK for a few symbols after the copy
    do begin
      repeat (200) @(posedge harness.clk);
      reg_read(harness.status_addr(ch, STAT_STATE), value);
    end while (!acquiring(value));
    restart_windows(ch);
    watch_acquisition(ch, lock_limit, pd_windows, cpd_windows, tracked);
    $display("channel %0d with the CPD: %0d PD-like and %0d CPD-like windows in acquisition, %s by symbol %0d",
             ch, pd_windows, cpd_windows, tracked ? "tracking" : "not tracking",
             transmit_symbol(ch));
    if (cpd_windows == 0 || pd_windows != 0)
      fail($sformatf("channel %0d: the acquisition after the switch shows %0d PD-like and %0d CPD-like windows",
                     ch, pd_windows, cpd_windows));
    if (!tracked)
      fail($sformatf("channel %0d: no %0d valid records in a row within %0d symbols of the switch",
                     ch, track_records, lock_limit));
    untouched[ch] = 1'b0;
  endtask

  // PLAN
  // Every channel has a role, the scenario's own or, in the mixed run, one
  // of each.
  function automatic void assign_roles();
    string mixed[10] = '{
        "hit",
        "dropout_zero",
        "dropout_stop",
        "hit",
        "false_lock",
        "parity",
        "parity",
        "parity",
        "starve",
        "echo"
    };
    for (int ch = 0; ch < NUM_CH; ch++) begin
      role[ch] = "none";
      if (!running[ch]) continue;
      if (scenario == "mix") role[ch] = ch < 10 ? mixed[ch] : "none";
      else if (ch < fault_channels && scenario != "reconfigure" && scenario != "detector")
        role[ch] = scenario;
    end
    if (parity_plan == "")
      parity_plan = scenario == "mix" ? "2,7,1:3" : "0,1,2,3,4,5,6,7,8,9,0,1,2,3,1:3,2:7";
  endfunction

  // RAMs 0 to 3 are on the sample side and 4 to 9 on the symbol side. A
  // list such as "1,7,2:3" gives the parity channels their RAMs in turn, and
  // a second RAM after a colon is injected while the first restart is
  // pending.
  function automatic void parity_rams(int index, output int first, output int second);
    int firsts[$], seconds[$];
    int value = 0;
    int leading = -1;
    for (int n = 0; n <= parity_plan.len(); n++) begin
      byte letter = n < parity_plan.len() ? parity_plan[n] : 8'(",");
      if (letter >= "0" && letter <= "9") begin
        value = 10 * value + int'(letter - "0");
      end else if (letter == ":") begin
        leading = value;
        value   = 0;
      end else begin
        firsts.push_back(leading >= 0 ? leading : value);
        seconds.push_back(leading >= 0 ? value : -1);
        value   = 0;
        leading = -1;
      end
    end
    first  = firsts[index%firsts.size()];
    second = seconds[index%seconds.size()];
  endfunction

  function automatic void plan_faults();
    int parity_index = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      int first, second;
      for (int r = 0; r < rounds; r++) begin
        case (role[ch])
          "hit", "backpressure": plan_kind[ch].push_back(FAULT_HIT);
          "dropout_zero": plan_kind[ch].push_back(FAULT_DROP_ZERO);
          "dropout_stop": plan_kind[ch].push_back(FAULT_DROP_STOP);
          "diverge", "channel_change": plan_kind[ch].push_back(FAULT_DIVERGE);
          "false_lock": plan_kind[ch].push_back(FAULT_FALSE_LOCK);
          "echo": begin
            plan_kind[ch].push_back(FAULT_HIT);
            plan_kind[ch].push_back(FAULT_DROP_ZERO);
          end
          "parity": begin
            parity_rams(parity_index, first, second);
            parity_index++;
            plan_kind[ch].push_back(FAULT_PARITY);
          end
          default: ;
        endcase
      end
      while (plan_ram[ch].size() < plan_kind[ch].size()) begin
        plan_ram[ch].push_back(role[ch] == "parity" ? first : 0);
        plan_ram2[ch].push_back(role[ch] == "parity" ? second : -1);
      end
      if (role[ch] != "none") untouched[ch] = 1'b0;
    end
  endfunction

  // RUN
  task automatic run();
    longint end_cycle;
    int compared;
    tb_rng offsets;

    offsets = new(base_seed ^ 64'h0FF5E7);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      running[ch] = ch < channels;
      checked[ch] = running[ch];
      untouched[ch] = running[ch];
      stream_seed[ch] = base_seed * 64 + longint'(ch) + 1;
      symbol_rng[ch] = new(stream_seed[ch]);
      offset_hz[ch] = offset_span_hz * (2.0 * offsets.uniform() - 1.0);

      enable_cycle[ch] = 20000 + 64 * ch;
      apply_cycle[ch] = 22500 + 64 * ch;
      next_stage[ch] = 0;
      scanned[ch] = 0;
      streak[ch] = 0;
      await_invalid[ch] = 1'b0;
      finished[ch] = 1'b0;
      busy[ch] = 1'b0;
      ready[ch] = 1'b0;
      max_attempts[ch] = 0;
    end
    assign_roles();
    for (int ch = 0; ch < NUM_CH; ch++) if (role[ch] == "false_lock") offset_hz[ch] = 0.0;
    plan_faults();

    harness.sink.set_seed(base_seed);
    harness.sink.set_random_ready(ready_low);
    harness.sink.set_allowed_channels('1);
    configure_globals();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!running[ch]) continue;
      build_words(ch, symbol_rate, MOD_QAM256);
      if (role[ch] == "starve") words[ch][CFG_TAU/4] = {16'(starve_tau), 16'(starve_tau)};
      set_source(ch);
      write_words(ch);
      $display("channel %2d: %s, offset %0.1f Hz, stream seed %0d", ch, role[ch], offset_hz[ch],
               stream_seed[ch]);
    end
    $display("MER_THR 0x%08h, DWELL 0x%08h, TIMEOUT 0x%08h, FREQ_LIMIT 0x%08h, LOS 0x%08h, OCC 0x%04h",
             words[0][CFG_MER_THR/4], words[0][CFG_DWELL/4], words[0][CFG_TIMEOUT/4],
             words[0][CFG_FREQ_LIMIT/4], words[0][CFG_LOS/4], words[0][CFG_OCC/4]);
    start_channels(running);

    case (scenario)
      "reconfigure": run_reconfigure(channels > 5 ? 5 : 1, channels > 20 ? 20 : 2);
      "detector": run_detector(channels > 3 ? 3 : 0);
      "backpressure": run_backpressure();
      "diverge": run_diverge();
      "spacing": run_spacing();
      default: run_faults(1'b0);
    endcase
    end_cycle = cycle;
    $display("first run ends at cycle %0d, symbol %0d of channel 0", end_cycle, transmit_symbol(0));

    // Checks of the run among the others
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!running[ch]) continue;
      $display("channel %2d: %0d records", ch, harness.sink.records[ch].size());
      if (role[ch] == "starve") check_starvation(ch);
      if (!checked[ch]) continue;
      find_segments(ch);
      check_decisions(ch);
      check_recovery(ch);
    end
    if (recovery_times.size() > 0) begin
      longint worst = 0, total = 0;
      foreach (recovery_times[n]) begin
        total += recovery_times[n];
        if (recovery_times[n] > worst) worst = recovery_times[n];
      end
      $display("%0d recoveries measured, mean %0d symbols, worst %0d, limit %0d, %0d misses",
               recovery_times.size(), total / recovery_times.size(), worst, recovery_limit, misses);
    end

    // Untouched channels alone
    for (int ch = 0; ch < NUM_CH; ch++)
      foreach (harness.sink.records[ch][n])
        among[ch].push_back(encode_record(harness.sink.records[ch][n]));
    compared = 0;
    for (int ch = 0; ch < NUM_CH && compared < compare_channels; ch++) begin
      if (!running[ch] || !untouched[ch]) continue;
      compare_alone(ch, end_cycle);
      compared++;
    end
    if (compared < compare_channels)
      fail($sformatf("%0d runs alone asked for, %0d untouched channels to compare", compare_channels,
                     compared));

    if (misses != 0) fail($sformatf("%0d targets missed", misses));
    harness.finish();
  endtask

  initial begin
    int watchdog_symbols;
    longint watchdog_cycles;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "hit";
    if (!$value$plusargs("channels=%d", channels)) channels = 1;
    if (!$value$plusargs("fault_channels=%d", fault_channels)) fault_channels = channels;
    if (!$value$plusargs("compare=%d", compare_channels)) compare_channels = 0;
    if (!$value$plusargs("rate=%f", symbol_rate)) symbol_rate = 5.0e6;
    if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = 30.0;
    if (!$value$plusargs("drift=%f", drift_ppm)) drift_ppm = 3.0;
    if (!$value$plusargs("offset_span=%f", offset_span_hz)) offset_span_hz = 100.0e3;
    if (!$value$plusargs("echo_gain=%f", echo_gain)) echo_gain = 0.3;
    if (!$value$plusargs("diverge_gain=%f", diverge_gain)) diverge_gain = 0.7;
    if (!$value$plusargs("diverge_variant=%d", diverge_variant)) diverge_variant = -1;
    if (!$value$plusargs("diverge_hold=%d", diverge_hold)) diverge_hold = 8000;
    if (!$value$plusargs("echo_delay=%f", echo_delay)) echo_delay = 2.0;
    if (!$value$plusargs("track=%d", track_records)) track_records = 1000;
    if (!$value$plusargs("echo_track=%d", echo_track)) echo_track = 10000;
    if (!$value$plusargs("retrack=%d", retrack_records)) retrack_records = 1000;
    if (!$value$plusargs("tail=%d", tail_records)) tail_records = 500;
    if (!$value$plusargs("recovery_limit=%d", recovery_limit)) recovery_limit = 20000;
    if (!$value$plusargs("lock_limit=%d", lock_limit)) lock_limit = 50000;
    if (!$value$plusargs("run_symbols=%d", run_symbols)) run_symbols = 6000;
    if (!$value$plusargs("poll=%d", poll_cycles)) poll_cycles = 4000;
    if (!$value$plusargs("stall=%d", stall_cycles)) stall_cycles = 20000;
    if (!$value$plusargs("stall_delay=%d", stall_delay)) stall_delay = 40000;
    if (!$value$plusargs("false_lock_hold=%d", false_lock_hold)) false_lock_hold = 2000;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 1;
    if (!$value$plusargs("ready_low=%f", ready_low)) ready_low = 0.1;
    if (!$value$plusargs("parity_plan=%s", parity_plan)) parity_plan = "";
    if (!$value$plusargs("seed=%d", base_seed)) base_seed = 1;
    // 30 level units, beyond the 256-QAM corner at 21.2
    if (!$value$plusargs("starve_tau=%d", starve_tau)) starve_tau = 30 * 1024;
    if (!$value$plusargs("spacing_first=%d", spacing_first)) spacing_first = -48;
    if (!$value$plusargs("spacing_step=%d", spacing_step)) spacing_step = 8;
    if (channels < 1 || channels > NUM_CH || fault_channels > channels)
      $fatal(1, "FAIL tb_toprec: bad channel counts");
    $display("scenario %s, %0d channels, %0d with faults, Es/N0 %0.1f dB, drift %0.1f ppm",
             scenario, channels, fault_channels, esn0_db, drift_ppm);

    // Lock, the faults and their recoveries, then the runs alone
    watchdog_symbols = 2 * lock_limit + rounds * 2 * (lock_limit + 8000) +
        echo_track + run_symbols;
    watchdog_cycles = longint'(real'(watchdog_symbols) * real'(CLOCK_KHZ) * 1.0e3 / symbol_rate) *
        (1 + compare_channels) + 1000000;

    harness.start($sformatf("tb_toprec %s", scenario), watchdog_cycles);
    run();
  end

endmodule
