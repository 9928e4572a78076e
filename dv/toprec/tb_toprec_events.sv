// Recovery controller faults, restarts, phase steps, echoes and false alarms at the top level.
module tb_toprec_events;

  import sdm_pkg::*;
  import sdm_regs_pkg::*;
  import sdm_tb_pkg::*;
  import top_harness_pkg::*;

  localparam int HOLD_BACK = 64;
  localparam int EARLY = 8;  // symbols before the onset that the pulse tails and the FFE lead reach
  localparam int LOCK_LIMIT = 50000;  // symbols from the add to the first tracking run
  localparam int RECOVERY_LIMIT = 20000;
  localparam int RUN_AGAIN = 1000;  // valid records in a row that count as tracking again
  localparam int CONTROLLER_RAM = 9;
  localparam int SAMPLE_RAM = 1;
  localparam int RESTART_WAIT = 64;  // jobs in RESTART before the command is sent again
  localparam int HELD_JOBS = 8;  // a command held behind a bad history word
  localparam int LANDING_JOBS = 8;  // from the job that sends a command to its landing
  localparam int HIT_AHEAD = 64;  // symbols from the decision to the hit, so none is sent yet
  localparam int PAUSE_CYCLES = 3000;  // input stopped before a paused restart
  localparam int PENDING_READS = 26;  // reads of APPLY_PENDING that cover the copy bound
  localparam int COPY_BOUND = 100;  // cycles from an APPLY request to its copy at the nominal rate
  localparam int FIT_RECORDS = 64;  // valid records that fix the alignment of a new lock
  localparam int TRACK_FIT = 256;  // TRACK records that fix the alignment of a short valid run
  localparam int BURST_RECORDS = 16;  // valid records in a row that may hold half wrong
  localparam logic [NUM_EVT-1:0] INVALIDATING = ~(NUM_EVT'(1) << EVT_LOCK);
  localparam logic [NUM_EVT-1:0] SLIPS = (NUM_EVT'(1) << EVT_CYCLE_SLIP) |
      (NUM_EVT'(1) << EVT_QUAD_JUMP);
  localparam logic [NUM_EVT-1:0] KEPT = SLIPS | (NUM_EVT'(1) << EVT_PHASE_HIT);  // judged as sticky
  localparam logic [NUM_EVT-1:0] RESTARTS = (NUM_EVT'(1) << EVT_RESTART) |
      (NUM_EVT'(1) << EVT_RUNAWAY) | (NUM_EVT'(1) << EVT_SAMPLE_PARITY) |
      (NUM_EVT'(1) << EVT_SYMBOL_PARITY);

  typedef enum int {
    WAIT_TRACK,
    RAMP,
    WATCH,
    DONE
  } phase_e;

  top_harness harness ();

  // SETTINGS FROM PLUSARGS
  string scenario;
  int channels;
  real esn0_db;
  real symbol_rate;
  real offset_span_hz;
  real phases_offset_hz;  // offset of the echo_start_phases channels away from 0 kHz
  int track_records;  // valid records in a row before the fault or the window
  int window_records;  // records watched after it
  int points;
  int odd_points;  // constellation of the odd channels
  string point_list;  // constellations the channels take in turn, such as 4,16,64,256
  mod_e modulation;
  mod_e channel_mod[NUM_CH];
  int lock_limit;  // symbols from the add to the first tracking run
  int dwell_symbols;  // DWELL and SETTLE, 0 keeps the reset value
  int settle_symbols;
  bit los_timeout_off;
  real echo_gain;
  bit echo_from_start;  // echo_start_phases or echo_start_random
  string echo_mode;  // start, switched or both, which alternate by channel
  real echo_delay_set;  // symbols, negative alternates T/2 and 2T
  real echo_degrees_set;  // negative alternates 90 and 0 degrees
  int echo_ramp;  // symbols over which an echo_hit echo grows from 0, 0 for an echo from the start
  int poll_cycles;
  real control_degrees;  // phase step beside 80 degrees that no rotation explains
  string step_list;  // hit90 step of each channel in degrees, such as 90,90,-90,-90
  bit step_early;  // hit90 step at +track valid records, before the decision check aligns
  bit los_set;  // +los replaces the whole LOS word
  logic [31:0] los_word;
  int apply_delay;  // cycles from a job to the APPLY write, negative for none
  longint unsigned base_seed;

  // The harness prints its first 20 failures only
  function automatic void fail(string text);
    if (harness.errors >= 20) $display("FAIL: %s", text);
    harness.fail(text);
  endfunction

  // RECOVERY CONTROLLER OUTPUTS
  // Every job of a channel gives one record, both counted from the add, so
  // job n decides record n. The outputs are read between edges.
  longint jobs[NUM_CH];
  logic [2:0] job_state[NUM_CH][$];  // state after each job
  longint event_job[NUM_CH][$];
  logic [NUM_EVT-1:0] event_bits[NUM_CH][$];
  logic [2:0] event_state_before[NUM_CH][$];
  longint command_job[NUM_CH][$];
  sample_cmd_e command_kind[NUM_CH][$];
  bit command_full[NUM_CH][$];
  bit command_dropped[NUM_CH][$];
  longint inject_job[NUM_CH];  // job that wrote the controller's words with flipped parity

  // Commands of a channel in the mask do not reach the sample path, so the
  // RESTART wait can time out. The mask is cleared after the first one.
  bit [NUM_CH-1:0] drop_mask = '0;
  bit [NUM_CH-1:0] drop_release = '0;

  // APPLY WRITES WITH RESTART
  // A job leaves the recovery controller at offset 47 and writes its record
  // into the hold-back at 49, pushing out the record 64 before it. So the
  // jobs seen up to two cycles before the write's access cycle push out
  // the last records that may leave valid, and the record pushed out by the
  // next job is the first that must be invalid.
  longint jobs_earlier[NUM_CH];  // jobs seen up to two cycles before this one
  longint apply_cycle[NUM_CH];  // access cycle of the APPLY write with RESTART
  longint apply_first_invalid[NUM_CH];  // first record that leaves the hold-back after the write
  longint apply_bound_records[NUM_CH];  // records out COPY_BOUND cycles after the write

  always @(negedge harness.clk) begin
    if (harness.rst_n) begin
      if (harness.apb.psel && harness.apb.penable && harness.apb.pready && harness.apb.pwrite &&
          harness.apb.paddr == REG_APPLY && harness.apb.pwdata[APPLY_RESTART_BIT]) begin
        int ch;
        ch = int'(harness.apb.pwdata[APPLY_RESTART_BIT-1:APPLY_CH_LSB]);
        if (ch < NUM_CH) begin
          apply_cycle[ch] = harness.cycle;
          apply_first_invalid[ch] = jobs_earlier[ch] - HOLD_BACK;
          apply_bound_records[ch] = -1;
        end
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (apply_cycle[ch] >= 0 && harness.cycle == apply_cycle[ch] + COPY_BOUND)
          apply_bound_records[ch] = harness.record_valid[ch].size();
        jobs_earlier[ch] = jobs[ch];
      end
      for (int ch = 0; ch < NUM_CH; ch++)
        if (drop_release[ch]) begin
          drop_mask[ch] = 1'b0;
          drop_release[ch] = 1'b0;
        end
      if (harness.dut.u_symbol_path.u_recovery.o_out_valid) begin
        int ch;
        logic [NUM_EVT-1:0] events;
        logic [2:0] previous;
        ch = int'(harness.dut.u_symbol_path.u_recovery.o_out_ch);
        events = harness.dut.u_symbol_path.u_recovery.o_events;
        previous = job_state[ch].size() > 0 ? job_state[ch][$] : 3'(ST_INIT);
        if (events != 0) begin
          event_job[ch].push_back(jobs[ch]);
          event_bits[ch].push_back(events);
          event_state_before[ch].push_back(previous);
        end
        if (harness.dut.u_symbol_path.u_recovery.o_inject_done) inject_job[ch] = jobs[ch];
        if (harness.dut.u_symbol_path.u_recovery.o_cmd_valid) begin
          int target;
          target = int'(harness.dut.u_symbol_path.u_recovery.o_cmd.ch);
          if (target != ch) fail($sformatf("command for channel %0d on a job of channel %0d", target, ch));
          command_job[ch].push_back(jobs[ch]);
          command_kind[ch].push_back(harness.dut.u_symbol_path.u_recovery.o_cmd.kind);
          command_full[ch].push_back(harness.dut.u_symbol_path.u_recovery.o_cmd_full);
          command_dropped[ch].push_back(drop_mask[ch]);
          if (drop_mask[ch]) drop_release[ch] = 1'b1;
        end
        job_state[ch].push_back(3'(harness.dut.u_symbol_path.u_recovery.o_status.state));
        jobs[ch]++;
      end
    end
  end

  // RECORD FLAGS
  // Kept beside the harness's decisions, one entry per record that leaves
  bit record_flagged[NUM_CH][$];  // CYCLE_SLIP or QUAD_JUMP

  always @(posedge harness.clk) begin
    if (harness.rst_n && harness.m_tvalid && harness.m_tready) begin
      record_t record;
      record = decode_record(harness.m_tdata);
      record_flagged[record.ch].push_back(record.cycle_slip || record.quad_jump);
    end
  end

  // CHANNEL AT THE RESET VALUES
  // Software writes CFG, NCO_INC, FREQ_LIMIT and LOS.POWER only, the last
  // over the reset value of LOS.TIMEOUT. +dwell and +settle also write
  // DWELL, a paused restart turns the LOS timeout off, and +los writes the
  // whole LOS word.
  task automatic add_at_reset_values(int ch, channel_cfg_t cfg);
    logic [31:0] words[13];
    logic [31:0] los;
    channel_words(cfg, words);
    harness.read_word(harness.cfg_addr(ch, CFG_LOS), los);
    if (los_timeout_off) los[31:16] = '0;
    harness.write_word(harness.cfg_addr(ch, CFG_NCO_INC), words[CFG_NCO_INC/4]);
    harness.write_word(harness.cfg_addr(ch, CFG_FREQ_LIMIT), words[CFG_FREQ_LIMIT/4]);
    if (los_set) harness.write_word(harness.cfg_addr(ch, CFG_LOS), los_word);
    else harness.write_word(harness.cfg_addr(ch, CFG_LOS), {los[31:16], words[CFG_LOS/4][15:0]});
    if (dwell_symbols > 0) harness.write_word(harness.cfg_addr(ch, CFG_DWELL), words[CFG_DWELL/4]);
    harness.write_word(harness.cfg_addr(ch, CFG_CFG), words[CFG_CFG/4]);
    harness.pending_cfg[ch] = cfg;
    harness.apply(ch);
  endtask

  // PARITY INJECTION
  task automatic inject(int ch, int ram);
    logic [31:0] value;
    int waited;
    harness.write_word(REG_PARITY_INJECT, (32'(1) << INJECT_ARM_BIT) |
                       (32'(ram) << INJECT_RAM_LSB) | 32'(ch));
    waited = 0;
    do begin
      harness.read_word(REG_PARITY_INJECT, value);
      waited++;
    end while (value[INJECT_ARM_BIT] && waited < 2000);
    if (value[INJECT_ARM_BIT]) fail($sformatf("channel %0d: ARM of RAM %0d never cleared", ch, ram));
  endtask

  // CHANNEL STATE
  phase_e phase[NUM_CH];
  longint start_job[NUM_CH];  // first job of the fault or the window
  longint onset_record[NUM_CH];  // first record an echo can reach, -1 without one
  longint fault_delay[NUM_CH];
  int fault_quarters[NUM_CH];
  bit sample_variant[NUM_CH];  // restart timeout of a sample-side restart, else of a full one
  real echo_delay[NUM_CH];
  real echo_degrees[NUM_CH];
  real echo_amplitude[NUM_CH];
  bit echo_at_start[NUM_CH];
  longint hit_symbol[NUM_CH];
  real hit_degrees[NUM_CH];
  longint step_from[NUM_CH];  // records out when the step was placed, all valid
  longint restart_job[NUM_CH];  // jobs of the channel before the APPLY with RESTART
  longint restart_before[NUM_CH];  // records out before the copy for certain
  longint restart_after[NUM_CH];  // records out once the copy had been made
  longint pause_records[NUM_CH];  // records out when the input stopped
  longint track_symbol[NUM_CH];  // symbols from the add when the valid run reached +track
  longint run_delay[NUM_CH];  // fitted by the bench on the valid run before an early step
  int run_quarters[NUM_CH];
  longint judged_records[NUM_CH];  // records out at the harness's verdict

  // Transmitter time of the channel in symbols, from its sample count
  function automatic real transmit_time(int ch);
    return real'(harness.source.generator[ch].sample_index) *
        harness.source.generator[ch].symbol_rate *
        (1.0 + harness.source.generator[ch].drift_ppm * 1.0e-6) / SAMPLE_RATE;
  endfunction

  task automatic add_echo(int ch, real gain = echo_gain);
    real radians;
    radians = echo_degrees[ch] * PI / 180.0;
    harness.source.clear_paths(ch);
    harness.source.add_path(ch, 0.0, 1.0, 0.0);
    harness.source.add_path(ch, echo_delay[ch], gain * $cos(radians), gain * $sin(radians));
  endtask

  // ECHO RAMP
  // The echo grows in steps of one poll, which the DD equalizer follows, so
  // the hit finds the echo already cancelled
  real ramp_from[NUM_CH];  // transmitter time at the start of the ramp

  task automatic start_ramp(int ch);
    ramp_from[ch] = transmit_time(ch);
    phase[ch] = RAMP;
    $display("channel %0d record %0d: echo of %0.2f at %0.1f symbols, %0.0f degrees, rising over %0d symbols",
             ch, harness.record_valid[ch].size(), echo_gain, echo_delay[ch], echo_degrees[ch],
             echo_ramp);
  endtask

  task automatic ramp_step(int ch, output bit full);
    real progress;
    progress = (transmit_time(ch) - ramp_from[ch]) / real'(echo_ramp);
    if (progress > 1.0) progress = 1.0;
    add_echo(ch, echo_gain * progress);
    full = progress >= 1.0;
  endtask

  // APPLY WITH RESTART
  // The copy lands between the sampling of the last read that shows
  // APPLY_PENDING and that of the first read that shows it clear. Records
  // out before the first of those reads left before the copy, records out
  // after the second left after it, and the one or two in between are not
  // judged.
  task automatic apply_restart(int ch);
    logic [31:0] pending;
    longint ahead, started;
    int reads;
    if (scenario == "apply_restart_paused") begin
      harness.stop_stream(ch);
      pause_records[ch] = harness.record_valid[ch].size();
      repeat (PAUSE_CYCLES) @(posedge harness.clk);
    end

    // With +apply_delay the write follows the channel's next job by that
    // many cycles, which can place it while a later job is in flight
    if (apply_delay >= 0) begin
      longint seen;
      seen = jobs[ch];
      while (jobs[ch] == seen) @(posedge harness.clk);
      repeat (apply_delay) @(posedge harness.clk);
    end
    restart_job[ch] = jobs[ch];
    ahead = harness.record_valid[ch].size();
    harness.write_word(REG_APPLY, (32'(1) << APPLY_RESTART_BIT) | 32'(ch));
    harness.mark_add(ch);

    // The held and in-flight records of the old life leave first, so the
    // new life's records lie more than the hold-back behind its symbols
    harness.new_check(ch, harness.symbols_before_add[ch] - 2 * HOLD_BACK);
    reads = 0;
    do begin
      started = harness.record_valid[ch].size();
      harness.read_word(REG_APPLY_PENDING, pending);
      if (pending[ch]) ahead = started;
      reads++;
    end while (pending[ch] && reads < PENDING_READS);
    if (pending[ch]) fail($sformatf("channel %0d: APPLY_PENDING still set after %0d reads", ch, reads));
    restart_before[ch] = ahead;
    restart_after[ch] = harness.record_valid[ch].size();
    if (scenario == "apply_restart_paused") begin
      $display("channel %0d: input stopped after record %0d, %0d records left in the pause", ch,
               pause_records[ch], restart_before[ch] - pause_records[ch]);
      harness.source.set_enable(ch, 1'b1);
    end
    $display("channel %0d record %0d: APPLY with RESTART on job %0d, the copy lands after record %0d left and before record %0d left",
             ch, ahead, restart_job[ch], restart_before[ch], restart_after[ch]);
  endtask

  function automatic string restart_kind(bit full);
    if (full) return "full";
    return "sample-side";
  endfunction

  task automatic start_fault(int ch);
    decision_check check;
    check = harness.check[ch];
    start_job[ch] = jobs[ch];
    case (scenario)
      "controller_parity": begin
        inject(ch, CONTROLLER_RAM);
        $display("channel %0d record %0d: parity injected in RAM %0d", ch,
                 harness.record_valid[ch].size(), CONTROLLER_RAM);
      end
      "restart_timeout": begin
        drop_mask[ch] = 1'b1;
        inject(ch, sample_variant[ch] ? SAMPLE_RAM : CONTROLLER_RAM);
        $display("channel %0d record %0d: parity injected in RAM %0d, the %s restart command dropped",
                 ch, harness.record_valid[ch].size(),
                 sample_variant[ch] ? SAMPLE_RAM : CONTROLLER_RAM,
                 restart_kind(!sample_variant[ch]));
      end
      "echo_hit": begin
        fault_delay[ch] = check.delay;
        fault_quarters[ch] = check.quarters;
        hit_symbol[ch] = longint'($ceil(transmit_time(ch))) + HIT_AHEAD;
        onset_record[ch] = hit_symbol[ch] - check.delay;
        harness.source.add_phase_hit(ch, int'(hit_symbol[ch]), 45.0);
        $display("channel %0d record %0d: 45 degree phase hit at symbol %0d (record %0d), echo of %0.2f at %0.1f symbols, %0.0f degrees",
                 ch, harness.record_valid[ch].size(), hit_symbol[ch], onset_record[ch], echo_gain,
                 echo_delay[ch], echo_degrees[ch]);
      end
      "apply_restart", "apply_restart_paused": apply_restart(ch);
      "hit90": begin
        longint lock_record;
        fault_delay[ch] = step_early ? run_delay[ch] : check.delay;
        fault_quarters[ch] = step_early ? run_quarters[ch] : check.quarters;
        hit_symbol[ch] = longint'($ceil(transmit_time(ch))) + HIT_AHEAD;
        onset_record[ch] = hit_symbol[ch] - fault_delay[ch];
        step_from[ch] = harness.record_valid[ch].size();
        lock_record = -1;
        foreach (event_job[ch][n]) if (event_bits[ch][n][EVT_LOCK]) lock_record = event_job[ch][n];
        harness.source.add_phase_hit(ch, int'(hit_symbol[ch]), hit_degrees[ch]);
        $display("channel %0d record %0d: %0.0f degree phase step at symbol %0d (record %0d, %0d records after LOCK on record %0d), lock at rotation %0d degrees",
                 ch, harness.record_valid[ch].size(), hit_degrees[ch], hit_symbol[ch],
                 onset_record[ch], onset_record[ch] - lock_record, lock_record,
                 90 * fault_quarters[ch]);
      end
      "echo", "echo_start_phases", "echo_start_random": begin
        fault_delay[ch] = check.delay;
        fault_quarters[ch] = check.quarters;
        if (!echo_at_start[ch]) begin
          onset_record[ch] = longint'($ceil(transmit_time(ch))) - check.delay;
          add_echo(ch, echo_amplitude[ch]);
        end
        $display("channel %0d record %0d: echo of %0.3f at %0.1f symbols, %0.0f degrees, %s",
                 ch, harness.record_valid[ch].size(), echo_amplitude[ch], echo_delay[ch],
                 echo_degrees[ch],
                 echo_at_start[ch] ? string'("there from the start") : string'("switched in now"));
      end
      default: ;
    endcase
    phase[ch] = WATCH;
  endtask

  // EARLY STEP
  // The decision check fixes its alignment on 256 valid records, which is
  // later than +track when +step_early places the step. So the bench fits
  // the delay and rotation itself on the present valid run, over the
  // check's delay range, with the check's test for a clear fit. A run
  // shorter than FIT_RECORDS, down to the first valid record of a lock,
  // fits many delays by chance. It is therefore fitted together with the
  // TRACK records before it, whose decisions are kept although they are not
  // valid. The fit only places the step, and the rotation judge fits the
  // rotation of every lock again on its own valid records.
  function automatic bit fit_run(int ch);
    longint last, first, valid_first, best_delay;
    int counts[4], best_hits, second_hits, best_quarters, rotation;
    real chance, limit;
    decision_check check;
    check = harness.check[ch];
    last = harness.record_valid[ch].size();
    first = last - harness.streak[ch];
    valid_first = first;
    if (last - first < FIT_RECORDS) begin
      while (first > 0 && last - first < TRACK_FIT && job_state[ch][first-1] == 3'(ST_TRACK)) begin
        first--;
      end
    end
    best_hits = -1;
    second_hits = -1;
    best_delay = 0;
    best_quarters = 0;
    for (longint delay = check.delay_low; delay <= check.delay_high; delay++) begin
      foreach (counts[r]) counts[r] = 0;
      for (longint index = first; index < last; index++) begin
        rotation = record_rotation(ch, index, delay);
        if (rotation >= 0) counts[rotation]++;
      end
      foreach (counts[r])
        if (counts[r] > best_hits) begin
          second_hits = best_hits;
          best_hits = counts[r];
          best_delay = delay;
          best_quarters = r;
        end else if (counts[r] > second_hits) begin
          second_hits = counts[r];
        end
    end
    chance = real'(last - first) / real'(1 << bits_per_symbol(channel_mod[ch]));
    limit = chance + 8.0 * $sqrt(chance);
    if (limit < real'(last - first) / 10.0) limit = real'(last - first) / 10.0;
    if (2 * best_hits < last - first || real'(second_hits) > limit) return 1'b0;
    run_delay[ch] = best_delay;
    run_quarters[ch] = best_quarters;
    $display("channel %0d record %0d: delay %0d and rotation %0d degrees fit %0d of the %0d records from record %0d, valid from record %0d (next best %0d)",
             ch, last, best_delay, 90 * best_quarters, best_hits, last - first, first, valid_first,
             second_hits);
    return 1'b1;
  endfunction

  // First record of a run of RUN_AGAIN valid records from record from on, or -1
  function automatic longint tracking_again(int ch, longint from);
    int run;
    run = 0;
    for (longint index = from < 0 ? 0 : from; index < harness.record_valid[ch].size(); index++)
    begin
      run = harness.record_valid[ch][index] ? run + 1 : 0;
      if (run == RUN_AGAIN) return index - RUN_AGAIN + 1;
    end
    return -1;
  endfunction

  function automatic bit watch_done(int ch);
    longint size;
    size = harness.record_valid[ch].size();
    case (scenario)
      "controller_parity", "restart_timeout":
      return tracking_again(ch, start_job[ch]) >= 0 ||
          size > start_job[ch] + RECOVERY_LIMIT + RUN_AGAIN + HOLD_BACK;
      "echo_hit":
      return size > onset_record[ch] + HOLD_BACK && (tracking_again(ch, onset_record[ch]) >= 0 ||
          size > onset_record[ch] + RECOVERY_LIMIT + RUN_AGAIN + HOLD_BACK);
      "apply_restart", "apply_restart_paused":
      return size > restart_after[ch] + HOLD_BACK && (tracking_again(ch, restart_after[ch]) >= 0 ||
          size > restart_after[ch] + RECOVERY_LIMIT + RUN_AGAIN + HOLD_BACK);
      "hit90":
      return size >= onset_record[ch] + window_records && (harness.streak[ch] >= RUN_AGAIN ||
          size > onset_record[ch] + RECOVERY_LIMIT + RUN_AGAIN + HOLD_BACK);
      "echo", "echo_start_phases", "echo_start_random":
      return size >= start_job[ch] + window_records && (harness.streak[ch] >= RUN_AGAIN ||
          size > start_job[ch] + RECOVERY_LIMIT + RUN_AGAIN + HOLD_BACK);
      default: return size >= start_job[ch] + window_records;
    endcase
  endfunction

  // JUDGEMENT
  int latencies[$];
  longint recoveries[$];

  // First job at or after from with any of the events, or -1
  function automatic int find_event(int ch, longint from, logic [NUM_EVT-1:0] wanted);
    foreach (event_job[ch][n]) if (event_job[ch][n] >= from && (event_bits[ch][n] & wanted) != 0) return n;
    return -1;
  endfunction

  function automatic int find_command(int ch, longint from);
    foreach (command_job[ch][n]) if (command_job[ch][n] >= from) return n;
    return -1;
  endfunction

  function automatic string event_name(int bit_number);
    case (bit_number)
      EVT_LOCK: return "LOCK";
      EVT_LOSS_OF_LOCK: return "LOSS_OF_LOCK";
      EVT_FALSE_LOCK: return "FALSE_LOCK";
      EVT_PHASE_HIT: return "PHASE_HIT";
      EVT_LOS: return "LOS";
      EVT_OVERFLOW: return "OVERFLOW";
      EVT_ALIAS: return "ALIAS";
      EVT_STARVATION: return "STARVATION";
      EVT_DIVERGENCE: return "DIVERGENCE";
      EVT_RUNAWAY: return "RUNAWAY";
      EVT_SAMPLE_PARITY: return "SAMPLE_PARITY";
      EVT_SYMBOL_PARITY: return "SYMBOL_PARITY";
      EVT_RESTART: return "RESTART";
      EVT_CYCLE_SLIP: return "CYCLE_SLIP";
      EVT_QUAD_JUMP: return "QUAD_JUMP";
      default: return $sformatf("event %0d", bit_number);
    endcase
  endfunction

  function automatic string event_names(logic [NUM_EVT-1:0] bits);
    string text = "";
    for (int b = 0; b < NUM_EVT; b++) if (bits[b]) text = {text, text == "" ? "" : " ", event_name(b)};
    return text == "" ? "none" : text;
  endfunction

  function automatic void note_latency(int ch, longint first, longint detected, string how);
    latencies.push_back(int'(detected - first));
    $display("channel %0d: first affected record %0d, detected on record %0d by %s, latency %0d records (hold-back %0d)",
             ch, first, detected, how, detected - first, HOLD_BACK);
    if (detected - first >= HOLD_BACK)
      fail($sformatf("channel %0d: detected %0d records after the first affected one, limit %0d",
                     ch, detected - first, HOLD_BACK - 1));
  endfunction

  // Records from first up to the next LOCK must be invalid, and a run of
  // valid records must follow within the recovery limit
  // Valid records of the channel from record first up to, not including, record last
  function automatic longint valid_between(int ch, longint first, longint last);
    longint count;
    count = 0;
    for (longint index = first; index < last && index < harness.record_valid[ch].size(); index++)
      if (harness.record_valid[ch][index]) count++;
    return count;
  endfunction

  // Tracking again within the recovery limit of a fault, step or restart at record first
  function automatic void judge_again(int ch, longint first, string what, string lock_text);
    longint again;
    again = tracking_again(ch, first);
    if (again < 0 || again - first > RECOVERY_LIMIT) begin
      fail($sformatf("channel %0d: no %0d valid records in a row within %0d records of the %s",
                     ch, RUN_AGAIN, RECOVERY_LIMIT, what));
    end else begin
      recoveries.push_back(again - first);
      $display("channel %0d: %stracking again from record %0d, %0d records after the %s", ch,
               lock_text, again, again - first, what);
    end
  endfunction

  function automatic void judge_recovery(int ch, longint first);
    int lock;
    longint lock_job, valid_early;
    lock = find_event(ch, first + 1, NUM_EVT'(1) << EVT_LOCK);
    lock_job = lock >= 0 ? event_job[ch][lock] : harness.record_valid[ch].size();
    valid_early = valid_between(ch, first, lock_job);
    if (valid_early != 0)
      fail($sformatf("channel %0d: %0d valid records between the fault at record %0d and LOCK", ch,
                     valid_early, first));
    judge_again(ch, first, "fault", $sformatf("LOCK on record %0d, ", lock_job));
  endfunction

  // A state other than RESTART after the job, from job from on
  function automatic longint left_restart(int ch, longint from);
    for (longint job = from; job < job_state[ch].size(); job++)
      if (job_state[ch][job] != 3'(ST_RESTART)) return job;
    return -1;
  endfunction

  // The flagged pair of a full restart is also marked reinit, so its job
  // reads INIT and may leave it at once
  function automatic bit fresh(int ch, longint job);
    return job_state[ch][job] == 3'(ST_INIT) || job_state[ch][job] == 3'(ST_SETTLE);
  endfunction

  task automatic judge_controller_parity(int ch);
    int found, sent;
    longint entry, landing;
    if (inject_job[ch] < 0) begin
      fail($sformatf("channel %0d: no injection acknowledged by the recovery controller", ch));
      return;
    end
    found = find_event(ch, inject_job[ch] + 1, NUM_EVT'(1) << EVT_SYMBOL_PARITY);
    if (found < 0) begin
      fail($sformatf("channel %0d: no SYMBOL_PARITY after the injection on job %0d", ch,
                     inject_job[ch]));
      return;
    end
    entry = event_job[ch][found];
    note_latency(ch, inject_job[ch] + 1, entry, event_names(event_bits[ch][found]));
    if (job_state[ch][entry] != 3'(ST_RESTART))
      fail($sformatf("channel %0d: state %s after the bad words, RESTART expected", ch,
                     state_name(job_state[ch][entry])));

    // The full command leaves eight jobs later and lands eight after that
    sent = find_command(ch, entry);
    if (sent < 0 || command_kind[ch][sent] != CMD_RESTART || !command_full[ch][sent]) begin
      fail($sformatf("channel %0d: no full restart command after the bad words", ch));
    end else begin
      $display("channel %0d: full restart command on job %0d, %0d after the bad words", ch,
               command_job[ch][sent], command_job[ch][sent] - entry);
      if (command_job[ch][sent] != entry + HELD_JOBS)
        fail($sformatf("channel %0d: full restart sent %0d jobs after the bad words, %0d expected",
                       ch, command_job[ch][sent] - entry, HELD_JOBS));
      landing = left_restart(ch, entry + 1);
      if (landing < 0 || landing - command_job[ch][sent] > LANDING_JOBS || !fresh(ch, landing))
        fail($sformatf("channel %0d: the full restart did not land within %0d jobs", ch,
                       LANDING_JOBS));
      else
        $display("channel %0d: landed on job %0d, %s after it", ch, landing,
                 state_name(job_state[ch][landing]));
    end
    judge_recovery(ch, entry);
  endtask

  task automatic judge_restart_timeout(int ch);
    int found, first, again, raised;
    longint entry, landing;
    logic [NUM_EVT-1:0] wanted;
    wanted = NUM_EVT'(1) << (sample_variant[ch] ? EVT_SAMPLE_PARITY : EVT_SYMBOL_PARITY);
    found  = find_event(ch, start_job[ch], wanted);
    if (found < 0) begin
      fail($sformatf("channel %0d: no %s after the injection", ch, event_names(wanted)));
      return;
    end
    entry = event_job[ch][found];
    note_latency(ch, start_job[ch], entry, event_names(event_bits[ch][found]));

    // First command dropped, the same sent again by the 64th job in RESTART
    first = find_command(ch, entry);
    again = first >= 0 ? find_command(ch, command_job[ch][first] + 1) : -1;
    if (first < 0 || !command_dropped[ch][first] || again < 0) begin
      fail($sformatf("channel %0d: no dropped restart command followed by another", ch));
      return;
    end
    $display("channel %0d: RESTART entered on job %0d, %s restart sent on job %0d and dropped, sent again on job %0d, %0d jobs after the entry",
             ch, entry, restart_kind(command_full[ch][first]), command_job[ch][first],
             command_job[ch][again], command_job[ch][again] - entry);
    if (command_kind[ch][first] != CMD_RESTART || command_full[ch][first] == sample_variant[ch])
      fail($sformatf("channel %0d: the first command is not a %s restart", ch,
                     restart_kind(!sample_variant[ch])));
    if (command_kind[ch][again] != CMD_RESTART || command_full[ch][again] != command_full[ch][first])
      fail($sformatf("channel %0d: the command sent again is not of the same kind", ch));
    if (command_dropped[ch][again]) fail($sformatf("channel %0d: the second command was dropped too", ch));
    if (command_job[ch][again] != entry + RESTART_WAIT)
      fail($sformatf("channel %0d: command sent again %0d jobs after RESTART entry, %0d expected",
                     ch, command_job[ch][again] - entry, RESTART_WAIT));

    // The wait raises nothing and ends at the landing of the second command
    landing = left_restart(ch, entry + 1);
    raised = find_event(ch, entry + 1, INVALIDATING);
    if (raised >= 0 && event_job[ch][raised] < landing)
      fail($sformatf("channel %0d: %s raised during the RESTART wait", ch,
                     event_names(event_bits[ch][raised])));
    if (landing < 0 || landing < command_job[ch][again] ||
        landing - command_job[ch][again] > LANDING_JOBS ||
        (sample_variant[ch] ? job_state[ch][landing] != 3'(ST_SETTLE) : !fresh(ch, landing)))
      fail($sformatf("channel %0d: no landing within %0d jobs of the second command", ch,
                     LANDING_JOBS));
    if (landing >= 0)
      $display("channel %0d: left RESTART on job %0d, %s after it", ch, landing,
               state_name(job_state[ch][landing]));
    judge_recovery(ch, entry);
  endtask

  // The hit must be detected within the hold-back of the record that
  // carries its first symbol. Up to the next TRACK entry the channel may not
  // pass INIT or RESTART nor report divergence or parity, because each of
  // those clears the kept equalizer.
  task automatic judge_echo_hit(int ch);
    int found, cleared;
    longint detected, track_entry;
    logic [2:0] state;
    bit [7:0] seen;
    string path;
    found = find_event(ch, onset_record[ch] - EARLY, INVALIDATING);
    if (found < 0) begin
      fail($sformatf("channel %0d: the phase hit at record %0d raised no event", ch,
                     onset_record[ch]));
      return;
    end
    detected = event_job[ch][found];
    note_latency(ch, onset_record[ch], detected, event_names(event_bits[ch][found]));

    track_entry = -1;
    seen = '0;
    path = "";
    for (longint job = detected; job < job_state[ch].size(); job++) begin
      state = job_state[ch][job];
      if (job > detected && state == 3'(ST_TRACK)) begin
        track_entry = job;
        break;
      end
      if (!seen[state]) path = {path, path == "" ? "" : " ", state_name(state)};
      seen[state] = 1'b1;
    end
    $display("channel %0d: %s after the hit, TRACK again on job %0d", ch, path, track_entry);
    if (seen[ST_INIT] || seen[ST_RESTART])
      fail($sformatf("channel %0d: passed %s after the hit, so the equalizer was not kept", ch,
                     seen[ST_INIT] ? "INIT" : "RESTART"));
    cleared = find_event(ch, detected, (NUM_EVT'(1) << EVT_DIVERGENCE) |
                         (NUM_EVT'(1) << EVT_SYMBOL_PARITY));
    if (cleared >= 0 && (track_entry < 0 || event_job[ch][cleared] < track_entry))
      fail($sformatf("channel %0d: %s on record %0d before TRACK, so the equalizer was reset", ch,
                     event_names(event_bits[ch][cleared]), event_job[ch][cleared]));
    judge_recovery(ch, onset_record[ch]);
  endtask

  // Every record that leaves the hold-back from the cycle after the APPLY
  // write on, whether pushed out by a job in flight at the write, held at
  // the copy or of the new life, must be invalid up to the record of the new
  // life's LOCK. That record is the first that may be valid: the recovery
  // controller's outputs give the job that raises LOCK, and job n decides
  // record n.
  task automatic judge_restart(int ch);
    int lock;
    longint size, landing, lock_record, first, valid_after, first_valid_after, valid_early;
    size = harness.record_valid[ch].size();
    if (apply_cycle[ch] < 0) begin
      fail($sformatf("channel %0d: no APPLY write with RESTART seen on the bus", ch));
      return;
    end
    $display("channel %0d: APPLY write in cycle %0d, first record to leave the hold-back after it %0d, %0d records out %0d cycles after the write, %0d by the first read with APPLY_PENDING clear",
             ch, apply_cycle[ch], apply_first_invalid[ch], apply_bound_records[ch], COPY_BOUND,
             restart_after[ch]);

    // With TREADY high the first record pushed out after the write is out
    // by the copy bound, so a later one means the job count is off
    if (apply_first_invalid[ch] < 0 || apply_bound_records[ch] < 0 ||
        apply_first_invalid[ch] > apply_bound_records[ch])
      fail($sformatf("channel %0d: record %0d as the first after the write does not fit the records out around it",
                     ch, apply_first_invalid[ch]));
    landing = -1;
    for (longint job = restart_job[ch]; job < job_state[ch].size(); job++)
      if (job_state[ch][job] == 3'(ST_INIT) || job_state[ch][job] == 3'(ST_SETTLE)) begin
        landing = job;
        break;
      end
    if (landing < 0) begin
      fail($sformatf("channel %0d: no job in INIT or SETTLE after the APPLY with RESTART", ch));
      return;
    end
    lock = find_event(ch, landing, NUM_EVT'(1) << EVT_LOCK);
    lock_record = lock >= 0 ? event_job[ch][lock] : size;
    if (lock < 0) fail($sformatf("channel %0d: no LOCK after the restart", ch));
    $display("channel %0d: states after the restart:%s", ch, state_path(ch, restart_job[ch]));
    $display("channel %0d: events after the restart:%s", ch, event_path(ch, restart_job[ch]));

    first = apply_first_invalid[ch];
    valid_early = 0;
    for (longint index = apply_first_invalid[ch]; index < restart_after[ch] && index < size;
         index++)
      if (index >= 0 && harness.record_valid[ch][index]) valid_early++;
    valid_after = 0;
    first_valid_after = -1;
    for (longint index = first; index < lock_record && index < size; index++)
      if (index >= 0 && harness.record_valid[ch][index]) begin
        valid_after++;
        if (first_valid_after < 0) first_valid_after = index;
      end
    $display("channel %0d: restart landed on job %0d (%s), LOCK of the new life on record %0d, %0d valid of the %0d records from record %0d up to it, %0d valid of the %0d from the write to the first clear read",
             ch, landing, state_name(job_state[ch][landing]), lock_record, valid_after,
             lock_record - first, first, valid_early,
             restart_after[ch] - apply_first_invalid[ch]);
    if (valid_after != 0)
      fail($sformatf("channel %0d: %0d records left valid after the APPLY with RESTART, the first on record %0d, before LOCK on record %0d",
                     ch, valid_after, first_valid_after, lock_record));
    judge_again(ch, first, "restart", "");
  endtask

  // States after the jobs from job from on, each with its first job
  function automatic string state_path(int ch, longint from);
    string text;
    int steps;
    text = "";
    steps = 0;
    for (longint job = from; job < job_state[ch].size() && steps < 16; job++)
      if (job == from || job_state[ch][job] != job_state[ch][job-1]) begin
        text = {text, $sformatf(" %s@%0d", state_name(job_state[ch][job]), job)};
        steps++;
      end
    return text;
  endfunction

  // First job of the channel's last 16 state changes
  function automatic longint recent_states(int ch);
    int changes;
    changes = 0;
    for (longint job = job_state[ch].size() - 1; job > 0; job--) begin
      if (job_state[ch][job] != job_state[ch][job-1]) changes++;
      if (changes == 16) return job;
    end
    return 0;
  endfunction

  function automatic string event_path(int ch, longint from);
    string text;
    int shown;
    text = "";
    shown = 0;
    foreach (event_job[ch][n])
      if (event_job[ch][n] >= from && shown < 16) begin
        text = {text, $sformatf(" %s@%0d", event_names(event_bits[ch][n]), event_job[ch][n])};
        shown++;
      end
    return text == "" ? " none" : text;
  endfunction

  // Quarter turn that takes the sent symbol to the decision, or -1
  function automatic int record_rotation(int ch, longint index, longint delay);
    int level_i, level_q, want_i, want_q;
    harness.sent_symbol(ch, index + delay, level_i, level_q);
    for (int r = 0; r < 4; r++) begin
      rotate(level_i, level_q, r, want_i, want_q);
      if (want_i == harness.record_dec_i[ch][index] && want_q == harness.record_dec_q[ch][index])
        return r;
    end
    return -1;
  endfunction

  // First job after record from whose event ends the lock, or size
  function automatic longint lock_end(int ch, longint from, longint size);
    foreach (event_job[ch][n])
      if (event_job[ch][n] > from && event_job[ch][n] < size &&
          ((event_bits[ch][n] & INVALIDATING & ~SLIPS) != 0 || event_bits[ch][n][EVT_LOCK]))
        return event_job[ch][n];
    return size;
  endfunction

  // Delay and rotation of a new lock from its own first valid records, up
  // to its end or its first flagged record. A lock with fewer than
  // FIT_RECORDS of them keeps the delay before it and fits its rotation
  // only, because a few records fit some wrong delay by chance. The delay
  // before is tried first, so it also wins a tie.
  function automatic void fit_lock(int ch, longint from, longint last, inout longint delay,
                                   inout int quarters);
    longint indices[$];
    int hits, best_hits, span;
    longint best_delay, try_delay;
    int best_quarters;
    for (longint index = from; index < last && indices.size() < FIT_RECORDS; index++) begin
      if (index > from && record_flagged[ch][index]) break;
      if (harness.record_valid[ch][index]) indices.push_back(index);
    end
    span = indices.size() < FIT_RECORDS ? 0 : 16;
    best_hits = -1;
    best_delay = delay;
    best_quarters = quarters;
    for (int step = 0; step <= 2 * span; step++) begin
      try_delay = delay + (step % 2 == 1 ? (step + 1) / 2 : -(step / 2));
      for (int r = 0; r < 4; r++) begin
        hits = 0;
        foreach (indices[n]) if (record_rotation(ch, indices[n], try_delay) == r) hits++;
        if (hits > best_hits) begin
          best_hits = hits;
          best_delay = try_delay;
          best_quarters = r;
        end
      end
    end
    if (2 * best_hits < indices.size()) begin
      fail($sformatf("channel %0d: no delay and rotation fit the valid records of the new lock from record %0d (best %0d of %0d)",
                     ch, from, best_hits, indices.size()));
      return;
    end
    $display("channel %0d: new lock from record %0d at delay %0d, rotation %0d degrees, fitted on %0d valid records",
             ch, from, best_delay, 90 * best_quarters, indices.size());
    delay = best_delay;
    quarters = best_quarters;
  endfunction

  // Rotation of the next valid record after index and before last, or -1
  function automatic int next_rotation(int ch, longint index, longint delay, longint last);
    for (longint next = index + 1; next < last; next++)
      if (harness.record_valid[ch][next]) return record_rotation(ch, next, delay);
    return -1;
  endfunction

  // The rotation between the sent symbols and the decisions of valid
  // records is fixed for the lock. It may change only across a LOCK or a
  // record flagged with CYCLE_SLIP or QUAD_JUMP between two valid records.
  // A new rotation counts once the next valid record of the lock shows it
  // too, because a wrong decision near the centre can look like a turned
  // symbol, and it may differ by one quarter turn per flagged record. Every
  // lock of the channel is judged from its first valid record on, so the
  // lock that takes the step is judged before it as well as after. A wrong
  // decision must be a neighbour of the sent symbol, and no 16 valid
  // records in a row of a lock may hold more than 8. Records that left
  // after the harness's verdict are not judged.
  task automatic judge_rotation(int ch);
    longint delay, size, last_valid, checked, wrong, wrong_after, allowed, programmed_allowed;
    longint dropped_on, last;
    int quarters, rotation, next_event, silent, flagged_changes, locks, unqualified, marked, turn;
    int level_i, level_q, want_i, want_q, far, burst;
    bit new_lock, qualified, burst_failed;
    bit recent[$];
    logic [NUM_EVT-1:0] dropped_by;
    real mean;
    decision_check check;
    check = harness.check[ch];
    delay = fault_delay[ch];
    quarters = fault_quarters[ch];
    size = judged_records[ch];
    if (record_flagged[ch].size() < size) size = record_flagged[ch].size();
    if (job_state[ch].size() < size) size = job_state[ch].size();
    next_event = 0;
    marked = 0;
    far = 0;
    burst = 0;
    burst_failed = 1'b0;
    last = size;
    new_lock = 1'b0;
    qualified = 1'b0;
    dropped_on = -1;
    dropped_by = '0;
    last_valid = -1;
    silent = 0;
    flagged_changes = 0;
    locks = 0;
    unqualified = 0;
    checked = 0;
    wrong = 0;
    wrong_after = 0;
    mean = 0.0;
    for (longint index = 0; index < size; index++) begin
      if (record_flagged[ch][index]) marked++;

      // Every event but a slip drops the lock from its own record on, and
      // a LOCK qualifies it again from its own record on
      while (next_event < event_job[ch].size() && event_job[ch][next_event] <= index) begin
        if ((event_bits[ch][next_event] & INVALIDATING & ~SLIPS) != 0) begin
          qualified = 1'b0;
          dropped_on = event_job[ch][next_event];
          dropped_by = event_bits[ch][next_event];
        end
        if (event_bits[ch][next_event][EVT_LOCK]) begin
          qualified = 1'b1;
          new_lock = 1'b1;
        end
        next_event++;
      end
      if (!harness.record_valid[ch][index]) continue;

      // VALID is set only in TRACK after a qualified lock, whose job decides
      // the first record that may be valid, and after an event only once a
      // new LOCK has qualified the lock again
      if (!qualified || job_state[ch][index] != 3'(ST_TRACK)) begin
        unqualified++;
        if (!qualified && dropped_on < 0)
          fail($sformatf("channel %0d record %0d: valid before the first LOCK", ch, index));
        else if (!qualified)
          fail($sformatf("channel %0d record %0d: valid after %s on record %0d with no LOCK since",
                         ch, index, event_names(dropped_by), dropped_on));
        else
          fail($sformatf("channel %0d record %0d: valid in %s", ch, index,
                         state_name(job_state[ch][index])));
        if (locks == 0) new_lock = 1'b1;
      end
      if (new_lock) begin
        last = lock_end(ch, index, size);
        fit_lock(ch, index, last, delay, quarters);
        locks++;
        new_lock = 1'b0;
        marked = 0;
        recent.delete();
        burst = 0;
        burst_failed = 1'b0;
      end

      rotation = record_rotation(ch, index, delay);
      turn = (rotation - quarters) & 3;
      if (turn == 3) turn = 1;
      if (rotation >= 0 && rotation != quarters &&
          next_rotation(ch, index, delay, last) == rotation) begin
        if (marked >= turn) begin
          flagged_changes++;
          $display("channel %0d record %0d: rotation %0d degrees after a flagged record, %0d before",
                   ch, index, 90 * rotation, 90 * quarters);
        end else begin
          silent++;
          fail($sformatf("channel %0d record %0d: valid at rotation %0d degrees, the lock's is %0d, with no flag or LOCK since the valid record %0d",
                         ch, index, 90 * rotation, 90 * quarters, last_valid));
        end
        quarters = rotation;
      end
      checked++;
      mean += check.wrong_rate(index + delay);
      recent.push_back(rotation != quarters);
      if (rotation != quarters) begin
        wrong++;
        burst++;
        if (index >= onset_record[ch]) wrong_after++;
        harness.sent_symbol(ch, index + delay, level_i, level_q);
        rotate(level_i, level_q, quarters, want_i, want_q);
        if (!neighbour(want_i, want_q, harness.record_dec_i[ch][index],
                       harness.record_dec_q[ch][index])) begin
          far++;
          fail($sformatf("channel %0d record %0d: decision %0d %0d, sent %0d %0d at the lock's rotation, not a neighbour",
                         ch, index, harness.record_dec_i[ch][index],
                         harness.record_dec_q[ch][index], want_i, want_q));
        end
      end
      if (recent.size() > BURST_RECORDS) begin
        if (recent.pop_front()) burst--;
      end
      if (2 * burst > BURST_RECORDS && !burst_failed) begin
        burst_failed = 1'b1;
        fail($sformatf("channel %0d: %0d of the %0d valid records up to record %0d are wrong", ch,
                       burst, BURST_RECORDS, index));
      end
      marked = 0;
      last_valid = index;
    end

    // Every valid record of the run against the sent symbol, each at the
    // ideal receiver's Es/N0 of the channel as its symbol was sent
    allowed = poisson_quantile(mean, ALLOWANCE_TAIL);
    programmed_allowed = wrong_allowance(channel_mod[ch], esn0_db, checked);
    $display("channel %0d: records 0 to %0d, %0d locks, %0d valid outside a qualified lock in TRACK, %0d flagged and %0d silent changes of rotation, %0d valid decisions checked, %0d wrong (%0d from the step on, %0d not neighbours), %0d allowed at the ideal receiver's Es/N0 %s dB (%0d at the programmed %0.1f dB)",
             ch, size - 1, locks, unqualified, flagged_changes, silent, checked, wrong, wrong_after,
             far, allowed, check.ideal_text(), programmed_allowed, esn0_db);
    if (locks == 0) fail($sformatf("channel %0d: no valid record to judge", ch));
    if (wrong > allowed)
      fail($sformatf("channel %0d: %0d wrong valid decisions, %0d of them from the step at record %0d on, at most %0d allowed by the noise",
                     ch, wrong, wrong_after, onset_record[ch], allowed));
  endtask

  // The step must find the channel tracking, or nothing below would judge
  // it. A step that is not a multiple of 90 degrees must be detected within
  // the hold-back, with no valid record from it to the next LOCK. A 90
  // degree step may be detected in the same way, or flagged as a slip, which
  // keeps the lock but must clear VALID from the step to the flagged record.
  // A 90 degree step that raises no event at all fails here, and one
  // detected too late fails in the rotation judge on its turned valid
  // records. Either way the channel must track again within the recovery
  // limit of the step.
  task automatic judge_hit(int ch);
    int found;
    bit control, slip;
    longint reach, flagged, valid_early;
    control = hit_degrees[ch] != 90.0 && hit_degrees[ch] != -90.0;
    reach = onset_record[ch] - EARLY;
    found = find_event(ch, step_from[ch], INVALIDATING);
    if (found >= 0 && event_job[ch][found] < reach) begin
      fail($sformatf("channel %0d: %s on record %0d, before the %0.0f degree step reached record %0d",
                     ch, event_names(event_bits[ch][found]), event_job[ch][found],
                     hit_degrees[ch], reach));
      return;
    end
    if (reach < 1 || reach + window_records > job_state[ch].size()) begin
      fail($sformatf("channel %0d: the run ended on job %0d, before the window of the step at record %0d",
                     ch, job_state[ch].size(), onset_record[ch]));
      return;
    end
    if (job_state[ch][reach-1] != 3'(ST_TRACK)) begin
      fail($sformatf("channel %0d: %s on job %0d, before the step reached the channel", ch,
                     state_name(job_state[ch][reach-1]), reach - 1));
      return;
    end

    $display("channel %0d: states from the step on:%s", ch, state_path(ch, reach));
    $display("channel %0d: events from the step on:%s", ch, event_path(ch, reach));

    found = find_event(ch, reach, INVALIDATING);
    slip = found >= 0 && (event_bits[ch][found] & INVALIDATING & ~SLIPS) == 0;
    if (found >= 0 && (control || event_job[ch][found] < onset_record[ch] + HOLD_BACK)) begin
      note_latency(ch, onset_record[ch], event_job[ch][found], event_names(event_bits[ch][found]));
      if (control || !slip) begin
        judge_recovery(ch, onset_record[ch]);
        judge_rotation(ch);
        return;
      end
      flagged = event_job[ch][found];
      valid_early = valid_between(ch, onset_record[ch], flagged + 1);
      if (valid_early != 0)
        fail($sformatf("channel %0d: %0d valid records from the step at record %0d to the slip flagged on record %0d",
                       ch, valid_early, onset_record[ch], flagged));
    end else if (control) begin
      fail($sformatf("channel %0d: the %0.0f degree step at record %0d raised no event", ch,
                     hit_degrees[ch], onset_record[ch]));
    end else if (found >= 0) begin
      $display("channel %0d: first event %s on record %0d, beyond the hold-back of the step at record %0d",
               ch, event_names(event_bits[ch][found]), event_job[ch][found], onset_record[ch]);
    end else begin
      fail($sformatf("channel %0d: the %0.0f degree step at record %0d raised no event, so no slip flag or count either",
                     ch, hit_degrees[ch], onset_record[ch]));
    end

    judge_again(ch, onset_record[ch], "step", "");
    judge_rotation(ch);
  endtask

  // The bench clears no sticky bit, so every phase hit and slip seen at the
  // recovery controller's outputs must be sticky, and SLIPS must count at
  // least the slips since the last restart. Events from the jobs after the
  // first read are left out, because the reads may sample before them.
  task automatic judge_counts(int ch);
    channel_status_t status;
    logic [NUM_EVT-1:0] seen;
    longint unread;
    int cycle_slips, quad_jumps, counted_slips, counted_jumps;
    unread = jobs[ch];
    harness.read_status(ch, status);
    seen = '0;
    cycle_slips = 0;
    quad_jumps = 0;
    foreach (event_job[ch][n]) begin
      if (event_job[ch][n] >= unread) break;
      seen |= event_bits[ch][n] & KEPT;
      if ((event_bits[ch][n] & RESTARTS) != 0) begin
        cycle_slips = 0;
        quad_jumps  = 0;
      end
      if (event_bits[ch][n][EVT_CYCLE_SLIP]) cycle_slips++;
      if (event_bits[ch][n][EVT_QUAD_JUMP]) quad_jumps++;
    end
    counted_slips = int'(status.word[STAT_SLIPS/4][15:0]);
    counted_jumps = int'(status.word[STAT_SLIPS/4][31:16]);
    $display("%s", harness.status_text(ch, status));
    $display("channel %0d: %0d cycle slips and %0d quadrant jumps raised since the last restart, SLIPS counts %0d and %0d",
             ch, cycle_slips, quad_jumps, counted_slips, counted_jumps);
    if ((status.sticky[NUM_EVT-1:0] & seen) != seen)
      fail($sformatf("channel %0d: %s raised but not sticky", ch,
                     event_names(seen & ~status.sticky[NUM_EVT-1:0])));
    if (counted_slips < (cycle_slips > 65535 ? 65535 : cycle_slips) ||
        counted_jumps < (quad_jumps > 65535 ? 65535 : quad_jumps))
      fail($sformatf("channel %0d: SLIPS counts %0d cycle slips and %0d quadrant jumps, %0d and %0d raised",
                     ch, counted_slips, counted_jumps, cycle_slips, quad_jumps));
  endtask

  // Sent symbol of a record at the alignment of the lock before the echo
  function automatic bit record_wrong(int ch, longint index);
    int level_i, level_q, want_i, want_q;
    harness.sent_symbol(ch, index + fault_delay[ch], level_i, level_q);
    rotate(level_i, level_q, fault_quarters[ch], want_i, want_q);
    return want_i != harness.record_dec_i[ch][index] || want_q != harness.record_dec_q[ch][index];
  endfunction

  // Events and the valid share of the watched records. An echo switched in
  // must either leave every decision right or be detected within the
  // hold-back of the first wrong one.
  task automatic judge_window(int ch, output int tracking_events);
    longint last, valid, first_wrong;
    int counts[NUM_EVT];
    int found;
    string text;
    last = start_job[ch] + window_records;
    foreach (counts[b]) counts[b] = 0;
    tracking_events = 0;
    foreach (event_job[ch][n]) begin
      if (event_job[ch][n] < start_job[ch] || event_job[ch][n] >= last) continue;
      for (int b = 0; b < NUM_EVT; b++) if (event_bits[ch][n][b]) counts[b]++;
      if ((event_bits[ch][n] & INVALIDATING) != 0 && event_state_before[ch][n] == 3'(ST_TRACK)) begin
        tracking_events++;
        $display("channel %0d record %0d: %s raised in TRACK", ch, event_job[ch][n],
                 event_names(event_bits[ch][n]));
      end
    end
    valid = 0;
    for (longint index = start_job[ch]; index < last && index < harness.record_valid[ch].size();
         index++)
      if (harness.record_valid[ch][index]) valid++;
    text = "";
    for (int b = 1; b < NUM_EVT; b++)
      if (counts[b] != 0) text = {text, $sformatf(" %s %0d", event_name(b), counts[b])};
    $display("channel %0d: records %0d to %0d, %0d valid (%0.2f%%), %0d events in TRACK, events:%s",
             ch, start_job[ch], last - 1, valid, 100.0 * real'(valid) / real'(window_records),
             tracking_events, text == "" ? " none" : text);

    if (scenario != "echo" || echo_at_start[ch]) return;
    first_wrong = -1;
    for (longint index = onset_record[ch] - EARLY; index < last; index++) begin
      if (index < 0 || index >= harness.record_valid[ch].size()) continue;
      if (record_wrong(ch, index)) begin
        first_wrong = index;
        break;
      end
    end
    found = find_event(ch, onset_record[ch] - EARLY, INVALIDATING);
    if (first_wrong < 0) begin
      $display("channel %0d: no wrong decision in the lock before the echo", ch);
    end else if (found >= 0) begin
      note_latency(ch, first_wrong, event_job[ch][found], event_names(event_bits[ch][found]));
      judge_recovery(ch, event_job[ch][found]);
    end else begin
      $display("channel %0d: first wrong decision of the old lock on record %0d, no event", ch,
               first_wrong);
    end
  endtask

  // ACQUISITION REPORT
  // The coarse estimate against the sent offset, the state and the first
  // valid record of a channel that had its echo from the first sample
  task automatic report_acquisition(int ch, stream_cfg_t stream);
    channel_status_t status;
    real coarse_hz, rate;
    harness.read_status(ch, status);
    rate = harness.active_cfg[ch].symbol_rate;
    coarse_hz = carrier_hz(status.word[STAT_COARSE_FREQ/4], rate);
    $display("channel %0d: %0d-QAM, echo of %0.3f %0.1f symbols late at %0.0f degrees, offset %0.1f kHz, COARSE_FREQ %0.1f kHz (error %0.1f kHz, %0.4f Rs), %s, first valid record %0d, %0d valid in a row by symbol %0d of the add",
             ch, 1 << bits_per_symbol(channel_mod[ch]), echo_amplitude[ch], echo_delay[ch],
             echo_degrees[ch],
             stream.offset_hz / 1.0e3, coarse_hz / 1.0e3, (coarse_hz - stream.offset_hz) / 1.0e3,
             (coarse_hz - stream.offset_hz) / rate,
             state_name(status.word[STAT_STATE/4][2:0]), harness.first_valid[ch], track_records,
             track_symbol[ch]);
  endtask

  // MAIN
  initial begin
    channel_cfg_t cfg[NUM_CH];
    stream_cfg_t stream[NUM_CH];
    bit busy;
    int echo_kind;
    int tracking_events, total_events;
    longint watchdog;
    real steps[$];

    if (!$value$plusargs("scenario=%s", scenario)) scenario = "";
    if (!$value$plusargs("channels=%d", channels)) channels = 8;
    if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = 40.0;
    if (!$value$plusargs("rate=%f", symbol_rate)) symbol_rate = 5.0e6;
    if (!$value$plusargs("offset_span=%f", offset_span_hz)) offset_span_hz = 50.0e3;
    if (!$value$plusargs("phases_offset=%f", phases_offset_hz)) phases_offset_hz = 30.0e3;
    if (!$value$plusargs("track=%d", track_records)) track_records = 1000;
    if (!$value$plusargs("window=%d", window_records)) window_records = 10000;
    if (!$value$plusargs("echo_gain=%f", echo_gain)) echo_gain = 0.3;
    if (!$value$plusargs("echo_mode=%s", echo_mode)) echo_mode = "both";
    if (!$value$plusargs("echo_delay=%f", echo_delay_set)) echo_delay_set = -1.0;
    if (!$value$plusargs("echo_degrees=%f", echo_degrees_set)) echo_degrees_set = -1.0;
    if (!$value$plusargs("points=%d", points)) points = 256;
    if (!$value$plusargs("odd_points=%d", odd_points)) odd_points = points;
    if (!$value$plusargs("point_list=%s", point_list)) point_list = "";
    if (!$value$plusargs("lock_limit=%d", lock_limit)) lock_limit = LOCK_LIMIT;
    if (!$value$plusargs("dwell=%d", dwell_symbols)) dwell_symbols = 0;
    if (!$value$plusargs("settle=%d", settle_symbols)) settle_symbols = 0;
    if (!$value$plusargs("echo_ramp=%d", echo_ramp)) echo_ramp = 0;
    if (!$value$plusargs("poll=%d", poll_cycles)) poll_cycles = 2000;
    if (!$value$plusargs("control=%f", control_degrees)) control_degrees = 60.0;
    if (!$value$plusargs("steps=%s", step_list)) step_list = "";
    step_early = $test$plusargs("step_early");
    los_set = $value$plusargs("los=%h", los_word);
    if (!$value$plusargs("apply_delay=%d", apply_delay)) apply_delay = -1;
    if (!$value$plusargs("seed=%d", base_seed)) base_seed = 1;
    los_timeout_off = scenario == "apply_restart_paused";
    watchdog = longint'(real'(lock_limit + track_records + window_records + RECOVERY_LIMIT +
                              2 * RUN_AGAIN + echo_ramp) * real'(CLOCK_KHZ) * 1.0e3 / symbol_rate) +
        400000;
    harness.start({"tb_toprec_events ", scenario}, watchdog);
    if (scenario != "controller_parity" && scenario != "restart_timeout" && scenario != "echo" &&
        scenario != "echo_hit" && scenario != "false_alarm" && scenario != "apply_restart" &&
        scenario != "apply_restart_paused" && scenario != "hit90" &&
        scenario != "echo_start_phases" && scenario != "echo_start_random")
      fail($sformatf(
           "+scenario=%s is not controller_parity, restart_timeout, echo, echo_hit, false_alarm, apply_restart, apply_restart_paused, hit90, echo_start_phases or echo_start_random",
           scenario));
    echo_from_start = scenario == "echo_start_phases" || scenario == "echo_start_random";
    modulation = MOD_QAM256;
    for (int m = 0; m < 8; m++)
      if (1 << bits_per_symbol(mod_e'(m)) == points) modulation = mod_e'(m);
    if (1 << bits_per_symbol(modulation) != points)
      fail($sformatf("+points=%0d is no constellation", points));
    for (int ch = 0; ch < NUM_CH; ch++) begin
      channel_mod[ch] = modulation;
      if (ch % 2 == 1)
        for (int m = 0; m < 8; m++)
          if (1 << bits_per_symbol(mod_e'(m)) == odd_points) channel_mod[ch] = mod_e'(m);
    end
    if (1 << bits_per_symbol(channel_mod[1]) != odd_points)
      fail($sformatf("+odd_points=%0d is no constellation", odd_points));

    // Constellations of +point_list in turn
    if (point_list != "") begin
      mod_e listed[$];
      int start, value, found;
      start = 0;
      for (int n = 0; n <= point_list.len(); n++) begin
        if (n < point_list.len() && point_list[n] != ",") continue;
        value = point_list.substr(start, n - 1).atoi();
        found = -1;
        for (int m = 0; m < 8; m++) if (1 << bits_per_symbol(mod_e'(m)) == value) found = m;
        if (found < 0) fail($sformatf("+point_list=%s holds %0d, no constellation", point_list, value));
        else listed.push_back(mod_e'(found));
        start = n + 1;
      end
      if (listed.size() != 0)
        for (int ch = 0; ch < NUM_CH; ch++) channel_mod[ch] = listed[ch % listed.size()];
    end

    // Steps of +steps by channel, in turn
    if (step_list != "") begin
      int start;
      start = 0;
      for (int n = 0; n <= step_list.len(); n++) begin
        if (n < step_list.len() && step_list[n] != ",") continue;
        steps.push_back(step_list.substr(start, n - 1).atoreal());
        start = n + 1;
      end
    end
    if (channels < 1 || channels > NUM_CH) fail($sformatf("+channels=%0d out of range", channels));
    if (echo_mode != "start" && echo_mode != "switched" && echo_mode != "both")
      fail($sformatf("+echo_mode=%s is not start, switched or both", echo_mode));
    harness.sink.keep_records = 1'b0;
    harness.keep_decisions = 1'b1;
    if (scenario == "restart_timeout")
      force harness.dut.u_sample_path.i_cmd_valid = harness.dut.cmd_valid &&
          !drop_mask[harness.dut.cmd.ch];

    for (int ch = 0; ch < NUM_CH; ch++) begin
      jobs[ch] = 0;
      jobs_earlier[ch] = 0;
      apply_cycle[ch] = -1;
      apply_first_invalid[ch] = -1;
      apply_bound_records[ch] = -1;
      inject_job[ch] = -1;
      start_job[ch] = -1;
      onset_record[ch] = -1;
      sample_variant[ch] = ch % 2 == 0;
      // T/2 and 2T in turn, at 90 degrees and then 0
      echo_kind = echo_mode == "both" && scenario != "echo_hit" ? ch / 2 : ch;
      echo_delay[ch] = echo_kind % 2 == 0 ? 0.5 : 2.0;
      echo_degrees[ch] = (echo_kind / 2) % 2 == 0 ? 90.0 : 0.0;
      if (echo_delay_set >= 0.0) echo_delay[ch] = echo_delay_set;
      if (echo_degrees_set >= 0.0) echo_degrees[ch] = echo_degrees_set;
      echo_amplitude[ch] = echo_gain;
      echo_at_start[ch] = scenario == "echo_hit" ? echo_ramp == 0 :
          echo_mode == "start" || (echo_mode == "both" && ch % 2 == 0);
      hit_symbol[ch] = -1;
      step_from[ch] = -1;
      restart_job[ch] = -1;
      restart_before[ch] = -1;
      restart_after[ch] = -1;
      pause_records[ch] = -1;
      track_symbol[ch] = -1;

      // Steps of +-90 degrees and the controls, each on both constellations
      case ((ch / 2) % 6)
        0: hit_degrees[ch] = 90.0;
        1: hit_degrees[ch] = -90.0;
        2: hit_degrees[ch] = control_degrees;
        3: hit_degrees[ch] = 80.0;
        4: hit_degrees[ch] = -control_degrees;
        default: hit_degrees[ch] = -80.0;
      endcase

      if (steps.size() != 0) hit_degrees[ch] = steps[ch % steps.size()];

      phase[ch] = ch < channels ? WAIT_TRACK : DONE;
      if (ch >= channels) continue;
      cfg[ch] = recommended_cfg(channel_mod[ch], symbol_rate);
      if (dwell_symbols > 0) cfg[ch].dwell = dwell_symbols;
      if (settle_symbols > 0) cfg[ch].settle = settle_symbols;
      stream[ch] = default_stream(base_seed * 1000 + 64'(ch) + 1);
      stream[ch].esn0_db = esn0_db;
      stream[ch].offset_hz = channels == 1 ? 0.0 :
          offset_span_hz * (2.0 * real'(ch) / real'(channels - 1) - 1.0);

      // Echoes of 90 and -90 degrees at T/2 on both constellations at 0, 0,
      // +f and -f, then T/2 and 2T echoes in all four phases at +-f, with f
      // from +phases_offset (30 kHz unless given)
      if (scenario == "echo_start_phases") begin
        echo_at_start[ch] = 1'b1;
        if (ch < 8) begin
          echo_delay[ch] = 0.5;
          echo_degrees[ch] = (ch / 2) % 2 == 0 ? 90.0 : -90.0;
          case ((ch / 2) % 4)
            0, 1: stream[ch].offset_hz = 0.0;
            2: stream[ch].offset_hz = phases_offset_hz;
            default: stream[ch].offset_hz = -phases_offset_hz;
          endcase
        end else begin
          echo_delay[ch] = ch % 8 < 4 ? 0.5 : 2.0;
          echo_degrees[ch] = 90.0 * real'(ch % 4);
          stream[ch].offset_hz = ch % 2 == 0 ? phases_offset_hz : -phases_offset_hz;
        end
      end

      // Delay, phase, amplitude up to +echo_gain and offset drawn per
      // channel from the run's seed, apart from the stream's own draws
      if (scenario == "echo_start_random") begin
        tb_rng draw;
        draw = new((base_seed * 1000 + 64'(ch) + 1) ^ 64'hEC40_0000_0000_0003);
        echo_at_start[ch] = 1'b1;
        echo_delay[ch] = draw.below(2) == 0 ? 0.5 : 2.0;
        echo_degrees[ch] = 360.0 * draw.uniform();
        echo_amplitude[ch] = echo_gain * draw.uniform();
        stream[ch].offset_hz = offset_span_hz * (2.0 * draw.uniform() - 1.0);
        $display("channel %0d: %0d-QAM, seed %0d, echo of %0.3f %0.1f symbols late at %0.1f degrees, offset %0.1f kHz",
                 ch, 1 << bits_per_symbol(channel_mod[ch]), base_seed, echo_amplitude[ch],
                 echo_delay[ch], echo_degrees[ch], stream[ch].offset_hz / 1.0e3);
      end
      harness.start_stream(ch, cfg[ch], stream[ch]);
      if ((scenario == "echo" || scenario == "echo_hit" || echo_from_start) && echo_at_start[ch])
        add_echo(ch, echo_amplitude[ch]);
    end
    if (point_list != "")
      $display("scenario %s, %0d channels of %s-QAM in turn at %0.3f Msym/s and %0.1f dB, reset values",
               scenario, channels, point_list, symbol_rate / 1.0e6, esn0_db);
    else
      $display("scenario %s, %0d channels of %0d-QAM (odd channels %0d-QAM) at %0.3f Msym/s and %0.1f dB, reset values",
               scenario, channels, points, odd_points, symbol_rate / 1.0e6, esn0_db);
    repeat (500) @(posedge harness.clk);
    for (int ch = 0; ch < channels; ch++) add_at_reset_values(ch, cfg[ch]);

    busy = 1'b1;
    while (busy) begin
      repeat (poll_cycles) @(posedge harness.clk);
      busy = 1'b0;
      for (int ch = 0; ch < channels; ch++) begin
        case (phase[ch])
          WAIT_TRACK: begin
            if (harness.streak[ch] >= track_records &&
                (step_early ? fit_run(ch) : harness.check[ch].aligned)) begin
              track_symbol[ch] = harness.symbols_since_add(ch);
              if (scenario == "echo_hit" && !echo_at_start[ch]) start_ramp(ch);
              else start_fault(ch);
            end else if (harness.symbols_since_add(ch) > lock_limit) begin
              fail($sformatf("channel %0d: no %0d valid records in a row within %0d symbols", ch,
                             track_records, lock_limit));
              phase[ch] = DONE;
            end
          end
          RAMP: begin
            bit full;
            ramp_step(ch, full);
            if (full && harness.streak[ch] >= track_records && harness.check[ch].aligned) begin
              start_fault(ch);
            end else if (transmit_time(ch) > ramp_from[ch] + real'(echo_ramp + lock_limit)) begin
              fail($sformatf("channel %0d: no %0d valid records in a row within %0d symbols of the full echo",
                             ch, track_records, lock_limit));
              phase[ch] = DONE;
            end
          end
          WATCH: if (watch_done(ch)) phase[ch] = DONE;
          default: ;
        endcase
        if (phase[ch] != DONE) busy = 1'b1;
      end

      // A hit90 run goes on past a channel that failed, so that every step
      // placed is still watched in full
      if (harness.errors != 0 && scenario != "hit90") busy = 1'b0;
    end

    total_events = 0;
    for (int ch = 0; ch < channels; ch++) begin
      logic [31:0] sticky;
      harness.judge_decisions(ch, 1'b0);
      judged_records[ch] = harness.record_valid[ch].size();
      $display("channel %0d: %0d jobs, %0d records out", ch, jobs[ch],
               harness.record_valid[ch].size());
      if (jobs[ch] - harness.record_valid[ch].size() < HOLD_BACK ||
          jobs[ch] - harness.record_valid[ch].size() > 2 * HOLD_BACK)
        fail($sformatf("channel %0d: jobs and records do not line up", ch));
      if (echo_from_start) begin
        report_acquisition(ch, stream[ch]);

        // Every lock from the add on, with no valid record before the first,
        // also on a channel that missed the lock bound. The harness check
        // leaves short valid runs before its first alignment unchecked.
        if (harness.check[ch] != null && harness.check[ch].aligned) begin
          fault_delay[ch] = harness.check[ch].delay;
          fault_quarters[ch] = harness.check[ch].quarters;
          judge_rotation(ch);
        end
      end
      if (start_job[ch] < 0) begin
        channel_status_t status;
        harness.read_status(ch, status);
        $display("%s", harness.status_text(ch, status));
        if (scenario == "hit90") begin
          longint from;
          from = recent_states(ch);
          $display("channel %0d: no step placed, states from job %0d on:%s", ch, from,
                   state_path(ch, from));
          $display("channel %0d: events from job %0d on:%s", ch, from, event_path(ch, from));
        end

        // First and last state changes of a channel that never tracked
        if (echo_from_start) begin
          longint from;
          from = recent_states(ch);
          $display("channel %0d: no tracking run, states from job 0 on:%s", ch, state_path(ch, 0));
          $display("channel %0d: states from job %0d on:%s", ch, from, state_path(ch, from));
          $display("channel %0d: events from job 0 on:%s", ch, event_path(ch, 0));
        end
        continue;
      end
      harness.read_word(harness.sticky_addr(ch), sticky);
      case (scenario)
        "controller_parity": begin
          judge_controller_parity(ch);
          if (!sticky[EVT_SYMBOL_PARITY]) fail($sformatf("channel %0d: SYMBOL_PARITY not sticky", ch));
        end
        "restart_timeout": begin
          judge_restart_timeout(ch);
          if (!sticky[sample_variant[ch] ? EVT_SAMPLE_PARITY : EVT_SYMBOL_PARITY])
            fail($sformatf("channel %0d: the parity event is not sticky", ch));
        end
        "echo_hit": judge_echo_hit(ch);
        "apply_restart", "apply_restart_paused": judge_restart(ch);
        "hit90": begin
          judge_hit(ch);
          judge_counts(ch);
        end
        default: begin
          judge_window(ch, tracking_events);
          total_events += tracking_events;
          if (scenario == "false_alarm" && tracking_events != 0)
            fail($sformatf("channel %0d: %0d events raised in TRACK on a clean channel", ch,
                           tracking_events));
        end
      endcase
    end
    if (scenario == "false_alarm" || scenario == "echo" || echo_from_start)
      $display("%0d events in TRACK over %0d channels of %0d records at %0.1f dB", total_events,
               channels, window_records, esn0_db);
    if (latencies.size() != 0) begin
      int largest = latencies[0];
      foreach (latencies[n]) if (latencies[n] > largest) largest = latencies[n];
      $display("%0d faults detected, largest latency %0d records (limit %0d)", latencies.size(),
               largest, HOLD_BACK - 1);
    end
    if (recoveries.size() != 0) begin
      longint worst = 0, total = 0;
      foreach (recoveries[n]) begin
        total += recoveries[n];
        if (recoveries[n] > worst) worst = recoveries[n];
      end
      $display("%0d recoveries, mean %0d records, worst %0d, limit %0d", recoveries.size(),
               total / recoveries.size(), worst, RECOVERY_LIMIT);
    end
    harness.finish();
  end

endmodule
