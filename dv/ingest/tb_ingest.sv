// Ingest unit against a cycle model of its specification, random or LOS-directed traffic.
module tb_ingest;
  import sdm_pkg::*;

  localparam int FIFO_DEPTH = 32;
  localparam int WRITE_DELAY = 5;  // transfer to FIFO write
  localparam int THRESHOLD_DELAY = 2;  // transfer to the LOS.POWER sample
  localparam int WORD_DELAY = 3;  // pop to o_word
  localparam int POP_SPACING = 20;
  localparam int TICK_CYCLES = 64;
  localparam int STOP_TICKS = 2;  // ticks without a sample that make a stop

  // DUT
  logic                            clk = 0;
  logic                            rst_n;
  logic                            tvalid;
  logic                            tready;
  logic         [      31:0]       tdata;
  logic         [  CH_W-1:0]       tuser;
  logic         [NUM_CH-1:0]       active;
  logic         [NUM_CH-1:0]       flush;
  logic         [NUM_CH-1:0][15:0] los_power;
  logic         [NUM_CH-1:0][15:0] los_timeout;
  logic         [NUM_CH-1:0]       nonempty;
  logic         [NUM_CH-1:0]       backlog;
  logic                            pop_valid;
  logic         [  CH_W-1:0]       pop_ch;
  logic                            word_valid;
  ingest_word_t                    word;
  logic                            word_par_err;
  logic         [NUM_CH-1:0]       overflow_evt;
  logic         [NUM_CH-1:0]       los_status;
  logic         [NUM_CH-1:0]       los_evt;

  always #1 clk = ~clk;

  sdm_ingest u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_s_axis_tvalid(tvalid),
      .o_s_axis_tready(tready),
      .i_s_axis_tdata (tdata),
      .i_s_axis_tuser (tuser),
      .i_active       (active),
      .i_flush        (flush),
      .i_los_power    (los_power),
      .i_los_timeout  (los_timeout),
      .o_nonempty     (nonempty),
      .o_backlog      (backlog),
      .i_pop_valid    (pop_valid),
      .i_pop_ch       (pop_ch),
      .o_word_valid   (word_valid),
      .o_word         (word),
      .o_word_par_err (word_par_err),
      .o_overflow_evt (overflow_evt),
      .o_los_status   (los_status),
      .o_los_evt      (los_evt)
  );

  // MODEL STATE
  typedef struct {
    longint              cycle;
    int                  ch;
    adc_sample_t sample;
    int                  threshold;
    bit                  killed;
  } flight_t;

  typedef struct {
    longint       cycle;
    ingest_word_t word;
  } out_t;

  flight_t                   flight                [     $];
  out_t                      outputs               [     $];
  ingest_word_t              model_fifo            [NUM_CH]                                     [$];
  bit                        model_gap             [NUM_CH];
  bit                        model_los             [NUM_CH];
  int                        model_pos             [NUM_CH];
  longint                    model_sum             [NUM_CH];
  int                        model_idle            [NUM_CH];
  bit                        model_status          [NUM_CH];
  bit                        model_heard           [NUM_CH];
  int                        model_tick;
  longint                    idle_since            [NUM_CH];  // last clear of the timeout count
  longint                    timeout_set_at        [NUM_CH];

  // Expected outputs of the next cycle
  logic         [NUM_CH-1:0] expect_overflow;
  logic         [NUM_CH-1:0] expect_los_evt;

  // COVERAGE COUNTS
  int                        words_checked;
  int                        gap_words;
  int                        los_words;
  int                        overflows;
  int                        discarded;
  int                        flushes;
  int                        flushes_nonempty;
  int                        killed_in_flight;
  int                        los_sets;
  int                        los_clears;
  int                        boundary_equal;
  int                        boundary_below;
  int                        timeout_events;
  int                        resumes;
  int                        timeout_clears;
  int                        bounded_timeouts;
  int                        resets;
  int                        back_to_back;
  int                        first_cycle_transfers;
  int                        errors;

  // STIMULUS STATE
  string                     scenario;
  longint                    cycle;
  longint                    run_cycles;
  int                        level                 [NUM_CH];
  int                        mute_until            [NUM_CH];
  int                        chunk_left            [NUM_CH];
  int                        chunk_amplitude       [NUM_CH];
  bit                        chunk_on_q            [NUM_CH];
  longint                    last_pop              [NUM_CH];
  int                        burst_ch;
  int                        burst_left;
  int                        pop_stall_left;
  int                        round_robin;
  int                        pending_active_ch;
  bit                        pending_active_value;
  bit                        pending_active;
  bit                        pending_flush;
  int                        reset_left;
  bit                        was_in_reset;
  int                        last_tuser;
  bit                        last_tvalid;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("FAIL cycle %0d: %s", cycle, text);
  endfunction

  function automatic void model_reset();
    flight.delete();
    outputs.delete();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      model_fifo[ch].delete();
      model_gap[ch] = 0;
      model_los[ch] = 0;
      model_pos[ch] = 0;
      model_sum[ch] = 0;
      model_idle[ch] = 0;
      model_status[ch] = 0;
      model_heard[ch] = 0;
      idle_since[ch] = cycle;
    end
    model_tick = 0;
    expect_overflow = '0;
    expect_los_evt = '0;
  endfunction

  function automatic void model_flush(int ch);
    flushes++;
    if (model_fifo[ch].size() > 0) flushes_nonempty++;
    model_fifo[ch].delete();
    model_gap[ch] = 0;
    model_los[ch] = 0;
    model_pos[ch] = 0;
    model_sum[ch] = 0;
    foreach (flight[index]) begin
      if (flight[index].ch == ch && flight[index].cycle < cycle && !flight[index].killed) begin
        flight[index].killed = 1;
        killed_in_flight++;
      end
    end
  endfunction

  // One sample reaches its FIFO
  function automatic void model_write(flight_t entry);
    int ch;
    longint power;
    longint base;
    bit below;
    ingest_word_t stored;
    ch = entry.ch;

    // Block power, counted whether or not the sample is stored
    power = longint'(entry.sample.i) * longint'(entry.sample.i)
        + longint'(entry.sample.q) * longint'(entry.sample.q);
    base = model_pos[ch] == 0 ? 0 : model_sum[ch];
    model_sum[ch] = base + power;
    stored.los = model_los[ch];
    if (model_pos[ch] == 15) begin
      below = (model_sum[ch] >> 12) < entry.threshold;
      if ((model_sum[ch] >> 12) == entry.threshold) boundary_equal++;
      if ((model_sum[ch] >> 12) == entry.threshold - 1) boundary_below++;
      if (below && !model_los[ch]) los_sets++;
      if (!below && model_los[ch]) los_clears++;
      model_los[ch] = below;
    end
    model_pos[ch] = (model_pos[ch] + 1) % 16;

    if (!active[ch]) begin
      discarded++;
      return;
    end
    if (model_fifo[ch].size() == FIFO_DEPTH) begin
      expect_overflow[ch] = 1;
      model_gap[ch] = 1;
      overflows++;
      return;
    end
    stored.gap = model_gap[ch];
    stored.sample = entry.sample;
    model_gap[ch] = 0;
    model_fifo[ch].push_back(stored);
  endfunction

  // One clock cycle of the specification, with this cycle's inputs
  function automatic void model_step();
    bit tick;
    bit arrival[NUM_CH];
    int full_count[NUM_CH];
    expect_overflow = '0;
    expect_los_evt  = '0;

    if (!rst_n) begin
      model_reset();
      return;
    end

    tick = model_tick == TICK_CYCLES - 1;
    for (int ch = 0; ch < NUM_CH; ch++) arrival[ch] = 0;
    foreach (flight[index]) begin
      if (flight[index].cycle == cycle - 1) arrival[flight[index].ch] = 1;
      if (flight[index].cycle == cycle - THRESHOLD_DELAY) begin
        flight[index].threshold = int'(los_power[flight[index].ch]);
      end
    end

    // Write point
    while (flight.size() > 0 && flight[0].cycle <= cycle - WRITE_DELAY) begin
      flight_t entry;
      entry = flight.pop_front();
      if (entry.killed) continue;
      if (flush[entry.ch]) begin
        killed_in_flight++;
        continue;
      end
      model_write(entry);
    end

    // Pop
    if (pop_valid) begin
      out_t result;
      if (model_fifo[pop_ch].size() == 0) begin
        fail($sformatf("testbench popped empty channel %0d", pop_ch));
      end else begin
        result.cycle = cycle + WORD_DELAY;
        result.word  = model_fifo[pop_ch].pop_front();
        outputs.push_back(result);
      end
    end

    // Flush
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (flush[ch]) model_flush(ch);
    end

    // LOS by timeout, and the mark on the first sample after a stop
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (arrival[ch] && !flush[ch] && active[ch] && model_heard[ch] && los_timeout[ch] != 0
          && (model_status[ch] || model_idle[ch] >= STOP_TICKS)) begin
        model_gap[ch] = 1;
        resumes++;
      end
      if (flush[ch] || !active[ch]) model_heard[ch] = 0;
      else if (arrival[ch]) model_heard[ch] = 1;
      if (flush[ch] || !active[ch] || arrival[ch]) begin
        if (model_status[ch] && arrival[ch]) timeout_clears++;
        model_idle[ch]   = 0;
        model_status[ch] = 0;
        idle_since[ch]   = cycle;
      end else if (tick && !model_status[ch]) begin
        if (los_timeout[ch] != 0 && model_idle[ch] >= int'(los_timeout[ch])) begin
          model_status[ch]   = 1;
          expect_los_evt[ch] = 1;
          timeout_events++;

          // The status must rise between 64 T + 2 and 64 T + 65 cycles after the clear
          if (timeout_set_at[ch] <= idle_since[ch]) begin
            longint elapsed;
            longint low;
            elapsed = cycle + 1 - idle_since[ch];
            low = 64 * longint'(los_timeout[ch]) + 2;
            if (elapsed < low || elapsed > low + 63) begin
              fail($sformatf("LOS by timeout of channel %0d after %0d cycles", ch, elapsed));
            end
            bounded_timeouts++;
          end
        end else if (model_idle[ch] != 16'hffff) begin
          model_idle[ch]++;
        end
      end
    end

    // Transfer
    if (tvalid) begin
      if (active[tuser]) begin
        flight_t entry;
        entry.cycle = cycle;
        entry.ch = int'(tuser);
        entry.sample.i = tdata[11:0];
        entry.sample.q = tdata[27:16];
        entry.threshold = 0;
        entry.killed = 0;
        flight.push_back(entry);
        if (was_in_reset) first_cycle_transfers++;
      end else begin
        discarded++;
      end
    end

    model_tick = (model_tick + 1) % TICK_CYCLES;
  endfunction

  // Compare the outputs of the current cycle
  function automatic void check_outputs();
    logic [NUM_CH-1:0] expect_nonempty;
    logic [NUM_CH-1:0] expect_backlog;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      expect_nonempty[ch] = model_fifo[ch].size() > 0;
      expect_backlog[ch]  = model_fifo[ch].size() > 1;
    end
    if (tready !== rst_n) fail($sformatf("TREADY %b with reset %b", tready, rst_n));
    if (nonempty !== expect_nonempty) begin
      fail($sformatf("nonempty %h, expected %h", nonempty, expect_nonempty));
    end
    if (backlog !== expect_backlog) begin
      fail($sformatf("backlog %h, expected %h", backlog, expect_backlog));
    end
    if (overflow_evt !== expect_overflow) begin
      fail($sformatf("overflow %h, expected %h", overflow_evt, expect_overflow));
    end
    if (los_evt !== expect_los_evt) begin
      fail($sformatf("LOS event %h, expected %h", los_evt, expect_los_evt));
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (los_status[ch] !== model_status[ch]) begin
        fail($sformatf(
             "LOS status of channel %0d is %b, expected %b", ch, los_status[ch], model_status[ch]));
      end
    end
    while (outputs.size() > 0 && outputs[0].cycle < cycle) begin
      fail("word expected earlier");
      void'(outputs.pop_front());
    end
    if (outputs.size() > 0 && outputs[0].cycle == cycle) begin
      out_t result;
      result = outputs.pop_front();
      if (!word_valid) fail("word missing");
      else if (word !== result.word || word_par_err !== 1'b0) begin
        fail($sformatf("word %h parity error %b, expected %h", word, word_par_err, result.word));
      end else begin
        words_checked++;
        if (result.word.gap) gap_words++;
        if (result.word.los) los_words++;
      end
    end else if (word_valid) begin
      fail("unexpected word");
    end
  endfunction

  // STIMULUS
  function automatic adc_sample_t random_sample(int ch);
    adc_sample_t sample;
    if (scenario == "los") begin
      sample.i = chunk_on_q[ch] ? '0 : ADC_W'(chunk_amplitude[ch]);
      sample.q = chunk_on_q[ch] ? -ADC_W'(chunk_amplitude[ch]) : '0;
    end else begin
      sample.i = ADC_W'(int'($urandom_range(2 * level[ch])) - level[ch]);
      sample.q = ADC_W'(int'($urandom_range(2 * level[ch])) - level[ch]);
    end
    return sample;
  endfunction

  function automatic void new_chunk(int ch);
    chunk_left[ch] = 16;
    chunk_amplitude[ch] = 16 * int'($urandom_range(1, 8));
    chunk_on_q[ch] = 1'($urandom);
    if ($urandom_range(3) == 0) mute_until[ch] = int'(cycle) + int'($urandom_range(40, 500));
  endfunction

  function automatic void drive_transfer();
    int ch;
    adc_sample_t sample;
    tvalid = 0;
    ch = -1;
    if (was_in_reset && rst_n) begin
      // The first cycle out of reset carries a sample of an active channel
      for (int index = 0; index < NUM_CH; index++) begin
        if (active[index] && mute_until[index] <= cycle) ch = index;
      end
    end else if (burst_left > 0) begin
      burst_left--;
      if ($urandom_range(19) != 0) ch = burst_ch;
    end else if ($urandom_range(99) < 78) begin
      ch = int'($urandom_range(NUM_CH - 1));
      if (scenario == "traffic" && $urandom_range(299) == 0) begin
        burst_ch   = ch;
        burst_left = int'($urandom_range(2, 60));
      end
      if (scenario == "los" && $urandom_range(39) == 0) begin
        burst_ch   = ch;
        burst_left = 16;
      end
    end
    if (ch < 0 || mute_until[ch] > cycle) return;
    if (scenario == "los" && chunk_left[ch] == 0) new_chunk(ch);
    if (scenario == "los" && mute_until[ch] > cycle) return;
    sample = random_sample(ch);
    tvalid = 1;
    tuser = CH_W'(ch);
    tdata = $urandom;
    tdata[11:0] = sample.i;
    tdata[27:16] = sample.q;
    if (scenario == "los") chunk_left[ch]--;
    if (last_tvalid && last_tuser == ch) back_to_back++;
  endfunction

  function automatic void drive_pop();
    pop_valid = 0;
    if (pop_stall_left > 0) begin
      pop_stall_left--;
      return;
    end
    if (scenario == "traffic" && $urandom_range(3999) == 0) begin
      pop_stall_left = int'($urandom_range(100, 1500));
      return;
    end
    if ($urandom_range(9) == 0) return;
    for (int step = 1; step <= NUM_CH; step++) begin
      int ch;
      ch = (round_robin + step) % NUM_CH;
      if (nonempty[ch] && cycle - last_pop[ch] >= POP_SPACING) begin
        pop_valid = 1;
        pop_ch = CH_W'(ch);
        last_pop[ch] = cycle;
        round_robin = ch;
        return;
      end
    end
  endfunction

  function automatic void drive_configuration();
    flush = '0;
    if (pending_active) begin
      active[pending_active_ch] = pending_active_value;
      pending_active = 0;
    end
    if (pending_flush) begin
      flush[pending_active_ch] = 1;
      chunk_left[pending_active_ch] = 0;
      pending_flush = 0;
    end else if ($urandom_range(scenario == "traffic" ? 299 : 2999) == 0) begin
      int ch;
      // Half of the changes hit the channel of a running burst, which has samples in flight
      ch = burst_left > 0 && $urandom_range(1) == 0 ? burst_ch : int'($urandom_range(NUM_CH - 1));
      pending_active_ch = ch;
      case ($urandom_range(
          3
      ))
        0: begin
          flush[ch]  = 1;
          active[ch] = ~active[ch];
        end
        1: begin
          flush[ch] = 1;
          pending_active = 1;
          pending_active_value = ~active[ch];
        end
        2: begin
          active[ch] = ~active[ch];
          pending_flush = 1;
        end
        default: flush[ch] = 1;
      endcase
      if (flush[ch]) chunk_left[ch] = 0;
    end
    if ($urandom_range(499) == 0) begin
      int ch;
      ch = int'($urandom_range(NUM_CH - 1));
      if (scenario == "los") begin
        los_power[ch] = 16'(int'($urandom_range(1, 8)) ** 2 + int'($urandom_range(1)));
        los_timeout[ch] = 16'($urandom_range(0, 5));
        timeout_set_at[ch] = cycle;
      end else begin
        level[ch] = $urandom_range(1) ? int'($urandom_range(4, 120)) :
            int'($urandom_range(400, 2048));
        los_timeout[ch] = 16'($urandom_range(0, 6));
        timeout_set_at[ch] = cycle;
        if ($urandom_range(3) == 0) mute_until[ch] = int'(cycle) + int'($urandom_range(50, 900));
      end
    end
  endfunction

  // WATCHDOG
  initial begin
    longint limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 100_000;
    repeat (limit + 10_000) @(posedge clk);
    $display("FAIL watchdog after %0d cycles", limit + 10_000);
    $finish;
  end

  // MAIN LOOP
  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "traffic";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 100_000;
    rst_n = 0;
    tvalid = 0;
    tdata = '0;
    tuser = '0;
    pop_valid = 0;
    pop_ch = '0;
    flush = '0;
    active = '0;
    cycle = 0;
    burst_left = 0;
    pop_stall_left = 0;
    round_robin = 0;
    pending_active = 0;
    pending_flush = 0;
    reset_left = 3;
    was_in_reset = 0;
    last_tvalid = 0;
    last_tuser = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      level[ch] = ch % 3 == 0 ? 40 : 1500;
      mute_until[ch] = 0;
      chunk_left[ch] = 0;
      last_pop[ch] = -100;
      timeout_set_at[ch] = 0;
      active[ch] = ch % 5 != 4;
      if (scenario == "los") begin
        los_power[ch]   = 16'(int'((ch % 8) + 1) ** 2 + ch % 2);
        los_timeout[ch] = 16'(ch % 4);
      end else begin
        los_power[ch]   = 16'($urandom_range(0, 3000));
        los_timeout[ch] = 16'($urandom_range(0, 6));
      end
    end
    model_reset();

    while (cycle < run_cycles) begin
      @(posedge clk);
      #1;
      if (cycle > 0) check_outputs();

      // Reset now and then in mid-traffic
      was_in_reset = !rst_n;
      if (reset_left == 0 && ($urandom_range(29_999) == 0 || cycle == run_cycles / 2)) begin
        reset_left = int'($urandom_range(1, 5));
        resets++;
      end
      rst_n = reset_left == 0;
      if (reset_left > 0) reset_left--;
      if (!rst_n) begin
        for (int ch = 0; ch < NUM_CH; ch++) last_pop[ch] = -100;
      end

      drive_configuration();
      drive_transfer();
      if (rst_n) drive_pop();
      else pop_valid = 0;

      model_step();
      last_tvalid = tvalid;
      last_tuser  = int'(tuser);
      cycle++;
    end

    $display("%0d words checked (%0d gap, %0d LOS), %0d overflows, %0d discarded", words_checked,
             gap_words, los_words, overflows, discarded);
    $display("%0d flushes (%0d nonempty, %0d samples in flight), %0d resets, %0d back-to-back",
             flushes, flushes_nonempty, killed_in_flight, resets, back_to_back);
    $display(
        "LOS power %0d set, %0d cleared, boundary %0d equal %0d below; timeout %0d set (%0d bounded), %0d cleared",
        los_sets, los_clears, boundary_equal, boundary_below, timeout_events, bounded_timeouts,
        timeout_clears);
    $display("%0d transfers in the first cycle after reset, %0d samples after a stop",
             first_cycle_transfers, resumes);

    // Every case the scenario is meant to reach must have been reached
    if (words_checked < run_cycles / 4) fail("too few words");
    if (los_sets < 10 || los_clears < 10 || los_words < 100) fail("too few LOS by power cases");
    if (timeout_events < 5 || timeout_clears < 5 || bounded_timeouts < 5) begin
      fail("too few LOS by timeout cases");
    end
    if (flushes < 10 || flushes_nonempty < 3 || killed_in_flight < 1) fail("too few flushes");
    if (resumes < 5) fail("too few samples after a stop");
    if (back_to_back < 100 || discarded < 100) fail("too few bursts or discards");
    if (scenario == "traffic") begin
      if (overflows < 50 || gap_words < 20) fail("too few overflows");
      if (resets < 1 || first_cycle_transfers < 1) fail("too few resets");
    end else begin
      if (boundary_equal < 5 || boundary_below < 5) fail("too few blocks at the threshold");
    end

    if (errors == 0) $display("PASS tb_ingest %s", scenario);
    else $display("FAIL tb_ingest %s with %0d errors", scenario, errors);
    $finish;
  end

endmodule
