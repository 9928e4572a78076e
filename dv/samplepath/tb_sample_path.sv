// Testbench that plays channel cases through the sample path and logs its T/2 pairs.
module tb_sample_path;

  import sdm_pkg::*;

  // SETTINGS
  localparam int MAX_SAMPLES = 1 << 16;
  localparam int INPUT_RATE = 14;  // Msample/s per channel
  localparam int CLOCK_RATE = 575;  // MHz
  localparam int POP_SPACING = SYMBOL_SPACING;
  localparam int RESTART_AHEAD = 16;  // T/2 samples past the pair in hand

  string         case_list;
  string         injection_list;
  string         readd_list;
  string         log_name;
  int            pause_percent;
  int            junk_percent;  // idle cycles that carry a sample of a channel with no case
  int            allow_overflow;
  int            restart_pairs;  // pairs between restarts of a channel that asks for them
  longint        max_cycles;
  int            drain_cycles;
  logic   [15:0] agc_loop_word;
  logic   [31:0] timing_loop_word;

  // CLOCK AND RESET
  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  longint        cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT SIGNALS
  logic s_tvalid = 1'b0;
  logic s_tready;
  logic [31:0] s_tdata = '0;
  logic [CH_W-1:0] s_tuser = '0;
  ch_cfg_t cfg[NUM_CH];
  logic [15:0] agc_loop = '0;
  logic [31:0] timing_loop = '0;  // TIMING_LOOP word, split into its fields below
  logic [NUM_CH-1:0] add = '0;
  logic [NUM_CH-1:0] remove = '0;
  logic [NUM_CH-1:0] hold = '0;
  logic [NUM_CH-1:0] busy;
  logic inject_arm = 1'b0;
  logic [CH_W-1:0] inject_ch = '0;
  logic [3:0] inject_ram = '0;
  logic inject_done;
  logic [NUM_CH-1:0] overflow_evt;
  logic [NUM_CH-1:0] los_evt;
  logic [NUM_CH-1:0] los_status;
  logic restart_valid = 1'b0;
  sample_cmd_t restart = '0;
  logic [NUM_CH-1:0] pair_ready;
  logic pop_valid = 1'b0;
  logic [CH_W-1:0] pop_ch = '0;
  logic pair_valid;
  logic [CH_W-1:0] pair_ch;
  t2_sample_t mid;
  t2_sample_t ontime;

  sdm_sample_path dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_s_axis_tvalid(s_tvalid),
      .o_s_axis_tready(s_tready),
      .i_s_axis_tdata (s_tdata),
      .i_s_axis_tuser (s_tuser),
      .i_cfg          (cfg),
      .i_agc_loop     (agc_loop),
      .i_agc_track    ('0),
      .i_level_step   ('0),
      .i_loop_kp      (timing_loop[4:0]),
      .i_loop_ki      (timing_loop[12:8]),
      .i_runaway      (timing_loop[31:16]),
      .i_add          (add),
      .i_remove       (remove),
      .i_hold         (hold),
      .o_busy         (busy),
      .i_inject_arm   (inject_arm),
      .i_inject_ch    (inject_ch),
      .i_inject_ram   (inject_ram),
      .o_inject_done  (inject_done),
      .o_overflow_evt (overflow_evt),
      .o_los_evt      (los_evt),
      .o_los_status   (los_status),
      .i_cmd_valid    (restart_valid),
      .i_cmd          (restart),
      .o_pair_ready   (pair_ready),
      .i_pop_valid    (pop_valid),
      .i_pop_ch       (pop_ch),
      .o_pair_valid   (pair_valid),
      .o_pair_ch      (pair_ch),
      .o_mid          (mid),
      .o_ontime       (ontime)
  );

  // CASES
  logic   [31:0] samples             [NUM_CH] [MAX_SAMPLES];
  int            num_samples         [NUM_CH];
  int            sent                [NUM_CH];
  bit            used                [NUM_CH];
  bit            wants_restart       [NUM_CH];
  int            phase               [NUM_CH];
  int            pairs               [NUM_CH];
  longint        last_pop            [NUM_CH];
  bit            restart_pending     [NUM_CH];
  longint        restart_count       [NUM_CH];
  int            log_file;
  int            overflows = 0;
  int            junk_sent = 0;
  bit            paused              [NUM_CH];
  int            protocol_errors = 0;

  task automatic fail(input string text);
    $display("FAIL: %s (cycle %0d)", text, cycle);
    $fatal(1, "testbench stopped");
  endtask

  task automatic read_cases();
    int list;
    int data;
    int ch;
    int plan;
    int modulation;
    int los_power;
    int restarts;
    logic [31:0] inc;
    logic [31:0] word;
    string file_name;
    list = $fopen(case_list, "r");
    if (list == 0) fail($sformatf("cannot open %s", case_list));
    while ($fscanf(
        list, "%d %d %h %d %d %d %s\n", ch, plan, inc, modulation, los_power, restarts, file_name
    ) == 7) begin
      cfg[ch].enable = 1'b1;
      cfg[ch].rate_plan = rate_plan_e'(plan);
      cfg[ch].nco_inc = inc;
      cfg[ch].modulation = mod_e'(modulation);
      cfg[ch].los_power = 16'(los_power);
      used[ch] = 1'b1;
      wants_restart[ch] = restarts != 0;
      data = $fopen(file_name, "r");
      if (data == 0) fail($sformatf("cannot open %s", file_name));
      num_samples[ch] = 0;
      while ($fscanf(
          data, "%h\n", word
      ) == 1) begin
        if (num_samples[ch] == MAX_SAMPLES) fail($sformatf("%s is too long", file_name));
        samples[ch][num_samples[ch]] = word;
        num_samples[ch]++;
      end
      $fclose(data);
    end
    $fclose(list);
  endtask

  // SAMPLE SOURCE
  // Every channel is due INPUT_RATE times in CLOCK_RATE cycles. Due channels
  // queue for the single stream, so the aggregate is exact over time.
  int due[$];

  task automatic source_cycle();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!used[ch] || sent[ch] + due_count(ch) >= num_samples[ch] || held_back(ch)) continue;
      phase[ch] += INPUT_RATE;
      if (phase[ch] >= CLOCK_RATE) begin
        phase[ch] -= CLOCK_RATE;
        due.push_back(ch);
      end
    end
    s_tvalid <= 1'b0;
    if (due.size() != 0) begin
      int ch;
      ch = due.pop_front();
      s_tvalid <= 1'b1;
      s_tuser  <= CH_W'(ch);
      s_tdata  <= samples[ch][sent[ch]];
      $fdisplay(log_file, "S %0d %08h %0d", ch, samples[ch][sent[ch]], cycle);
      sent[ch]++;
    end else if (!all_sent() && $urandom_range(99) < junk_percent) begin
      int ch;
      ch = $urandom_range(NUM_CH - 1);
      if (!used[ch]) begin
        s_tvalid <= 1'b1;
        s_tuser  <= CH_W'(ch);
        s_tdata  <= $urandom;
        junk_sent++;
      end
    end
  endtask

  function automatic bit all_sent();
    for (int ch = 0; ch < NUM_CH; ch++) if (used[ch] && sent[ch] != num_samples[ch]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int due_count(input int ch);
    int count = 0;
    foreach (due[k]) if (due[k] == ch) count++;
    return count;
  endfunction

  // PARITY INJECTION
  // The channel's input is held back until its pipeline is empty, so that
  // the armed write lands on the job that pops the named sample.
  localparam int DRAIN_CYCLES = 1500;
  localparam int ARM_TIMEOUT = 2000;

  int     inject_chs       [$];
  int     inject_rams      [$];
  int     inject_samples   [$];
  int     inject_state = 0;
  longint inject_since;

  function automatic bit held_back(input int ch);
    if (paused[ch]) return 1'b1;
    if (readd_state == 0 && readd_chs.size() != 0 && readd_chs[0] == ch && sent[ch] + due_count(
            ch
        ) >= readd_samples[0])
      return 1'b1;
    return inject_state == 0 && inject_chs.size() != 0 && inject_chs[0] == ch &&
        sent[ch] + due_count(
        ch
    ) >= inject_samples[0];
  endfunction

  task automatic read_injections();
    int list;
    int ch;
    int ram;
    int sample;
    if (!$value$plusargs("injections=%s", injection_list)) return;
    list = $fopen(injection_list, "r");
    if (list == 0) fail($sformatf("cannot open %s", injection_list));
    while ($fscanf(
        list, "%d %d %d\n", ch, ram, sample
    ) == 3) begin
      inject_chs.push_back(ch);
      inject_rams.push_back(ram);
      inject_samples.push_back(sample);
    end
    $fclose(list);
  endtask

  task automatic inject_cycle();
    int ch;
    if (inject_chs.size() == 0) return;
    ch = inject_chs[0];
    case (inject_state)
      0:
      if (sent[ch] >= inject_samples[0] && due_count(ch) == 0) begin
        paused[ch]   = 1'b1;
        inject_since = cycle;
        inject_state = 1;
      end
      1:
      if (cycle - inject_since > DRAIN_CYCLES && !busy[ch]) begin
        inject_arm <= 1'b1;
        inject_ch  <= CH_W'(ch);
        inject_ram <= 4'(inject_rams[0]);
        paused[ch]   = 1'b0;
        inject_since = cycle;
        inject_state = 2;
        $fdisplay(log_file, "I %0d %0d %0d", ch, inject_rams[0], sent[ch]);
      end
      default:
      if (inject_done) begin
        inject_arm <= 1'b0;
        void'(inject_chs.pop_front());
        void'(inject_rams.pop_front());
        void'(inject_samples.pop_front());
        inject_state = 0;
      end else if (cycle - inject_since > ARM_TIMEOUT) begin
        fail($sformatf("parity injection on channel %0d was not taken", ch));
      end
    endcase
  endtask

  // REMOVE AND ADD AGAIN
  // At the named sample the channel's input stops and its pipeline drains.
  // It is then removed and added again through the apply handshake.
  localparam int REMOVED_CYCLES = 100;

  int     readd_chs       [$];
  int     readd_samples   [$];
  int     readd_state = 0;
  longint readd_since;

  task automatic read_readds();
    int list;
    int ch;
    int sample;
    if (!$value$plusargs("readds=%s", readd_list)) return;
    list = $fopen(readd_list, "r");
    if (list == 0) fail($sformatf("cannot open %s", readd_list));
    while ($fscanf(
        list, "%d %d\n", ch, sample
    ) == 2) begin
      readd_chs.push_back(ch);
      readd_samples.push_back(sample);
    end
    $fclose(list);
  endtask

  task automatic readd_cycle();
    int ch;
    if (readd_chs.size() == 0) return;
    ch = readd_chs[0];
    case (readd_state)
      0:
      if (sent[ch] >= readd_samples[0] && due_count(ch) == 0) begin
        paused[ch]  = 1'b1;
        readd_since = cycle;
        readd_state = 1;
      end
      1:
      if (cycle - readd_since > DRAIN_CYCLES) begin
        hold[ch] <= 1'b1;
        readd_state = 2;
      end
      2:
      if (hold[ch] && !busy[ch]) begin
        cfg[ch].enable <= 1'b0;
        remove[ch] <= 1'b1;
        readd_since = cycle;
        readd_state = 3;
      end
      3: begin
        remove[ch] <= 1'b0;
        if (cycle - readd_since > REMOVED_CYCLES && !busy[ch]) begin
          cfg[ch].enable <= 1'b1;
          add[ch] <= 1'b1;
          pairs[ch] = 0;
          restart_pending[ch] = 1'b0;
          readd_state = 4;
          $fdisplay(log_file, "A %0d %0d", ch, sent[ch]);
        end
      end
      default: begin
        add[ch]  <= 1'b0;
        hold[ch] <= 1'b0;
        paused[ch] = 1'b0;
        void'(readd_chs.pop_front());
        void'(readd_samples.pop_front());
        readd_state = 0;
      end
    endcase
  endtask

  // SYMBOL-SIDE POPPER
  // One pop per two-cycle slot at most, SYMBOL_SPACING cycles between pops of
  // a channel, round robin, with random pauses.
  int     next_ch = 0;

  // A stall stops the pops of one channel from the cycle its named sample
  // is sent, so its interpolant and ingest FIFOs fill and samples are dropped.
  int     stall_ch = -1;
  int     stall_sample;
  int     stall_cycles;
  longint stall_start = -1;

  function automatic bit stalled(input int ch);
    return ch == stall_ch && stall_start >= 0 && cycle - stall_start < stall_cycles;
  endfunction

  task automatic popper_cycle();
    if (stall_ch >= 0 && stall_start < 0 && sent[stall_ch] >= stall_sample) stall_start = cycle;
    pop_valid <= 1'b0;
    restart_valid <= 1'b0;
    if (cycle % 2 != 0 || $urandom_range(99) < pause_percent) return;
    for (int step = 0; step < NUM_CH; step++) begin
      int ch;
      ch = (next_ch + step) % NUM_CH;
      if (pair_ready[ch] && cycle - last_pop[ch] >= POP_SPACING && !stalled(ch)) begin
        pop_valid <= 1'b1;
        pop_ch <= CH_W'(ch);
        last_pop[ch] = cycle;
        next_ch = (ch + 1) % NUM_CH;
        pairs[ch]++;

        // Restart named from the pair in hand, as the symbol side does
        if (wants_restart[ch] && !restart_pending[ch] && pairs[ch] % restart_pairs == 0) begin
          restart_count[ch]   = 2 * longint'(pairs[ch] - 1) + RESTART_AHEAD;
          restart_pending[ch] = 1'b1;
          restart_valid <= 1'b1;
          restart <= '{kind: CMD_RESTART, count: ICOUNT_W'(restart_count[ch]), ch: CH_W'(ch)};
          $fdisplay(log_file, "R %0d %0d", ch, restart_count[ch]);
        end
        return;
      end
    end
  endtask

  // PAIR LOG
  // Copy I and Q to signed locals first. Verilator 5.052 prints $signed() of a
  // struct member with the bit above it, so the direct form logs wrong values.
  function automatic string fields(input t2_sample_t value);
    logic signed [DATA_W-1:0] value_i;
    logic signed [DATA_W-1:0] value_q;
    value_i = value.i;
    value_q = value.q;
    return $sformatf(
        "%0d %0d %0d %0d %0d %0d %0d %0d %0d",
        value.ontime,
        value_i,
        value_q,
        value.gap,
        value.los,
        value.sparity,
        value.restart,
        value.timing_lock,
        value.tsnap
    );
  endfunction

  always @(posedge clk) begin
    if (rst_n && pair_valid) begin
      $fdisplay(log_file, "P %0d %s %s", pair_ch, fields(mid), fields(ontime));
      if (mid.restart) restart_pending[pair_ch] = 1'b0;
    end
    if (rst_n && overflow_evt != '0) begin
      overflows++;
      for (int ch = 0; ch < NUM_CH; ch++)
      if (overflow_evt[ch]) $fdisplay(log_file, "O %0d %0d", ch, cycle);
    end
    if (rst_n && !s_tready) protocol_errors++;
  end

  // TEST SEQUENCE
  initial begin
    longint idle;
    if (!$value$plusargs("cases=%s", case_list)) case_list = "cases.txt";
    if (!$value$plusargs("log=%s", log_name)) log_name = "sample_path.log";
    if (!$value$plusargs("pause=%d", pause_percent)) pause_percent = 10;
    if (!$value$plusargs("junk=%d", junk_percent)) junk_percent = 0;
    if (!$value$plusargs("allow_overflow=%d", allow_overflow)) allow_overflow = 0;
    if ($value$plusargs("stall_ch=%d", stall_ch)) begin
      if (!$value$plusargs("stall_sample=%d", stall_sample)) stall_sample = 1000;
      if (!$value$plusargs("stall_cycles=%d", stall_cycles)) stall_cycles = 3000;
    end
    if (!$value$plusargs("restart_pairs=%d", restart_pairs)) restart_pairs = 300;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    if (!$value$plusargs("drain=%d", drain_cycles)) drain_cycles = 3000;
    if (!$value$plusargs("agc_loop=%h", agc_loop_word)) agc_loop_word = 16'h8666;
    if (!$value$plusargs("timing_loop=%h", timing_loop_word)) timing_loop_word = 32'h01000C08;

    for (int ch = 0; ch < NUM_CH; ch++) begin
      cfg[ch] = '0;
      used[ch] = 1'b0;
      sent[ch] = 0;
      num_samples[ch] = 0;
      pairs[ch] = 0;
      last_pop[ch] = -POP_SPACING;
      restart_pending[ch] = 1'b0;
      paused[ch] = 1'b0;
      phase[ch] = (ch * CLOCK_RATE) / NUM_CH;
    end
    log_file = $fopen(log_name, "w");
    if (log_file == 0) fail($sformatf("cannot open %s", log_name));

    // Reset with every channel off, then add the cases in one cycle
    repeat (8) @(posedge clk);
    if (s_tready) fail("TREADY high in reset");
    rst_n <= 1'b1;
    agc_loop <= agc_loop_word;
    timing_loop <= timing_loop_word;
    @(posedge clk);
    read_cases();
    read_injections();
    read_readds();
    for (int ch = 0; ch < NUM_CH; ch++) add[ch] <= used[ch];
    @(posedge clk);
    add <= '0;

    // Stream until every case is sent, then drain
    idle = 0;
    while (idle < drain_cycles) begin
      @(posedge clk);
      source_cycle();
      popper_cycle();
      inject_cycle();
      readd_cycle();
      idle = (due.size() != 0 || s_tvalid || pop_valid || pair_ready != '0 || inject_chs.size() != 0 ||
                readd_chs.size() != 0) ?
          0 : idle + 1;
      if (cycle > max_cycles) fail("watchdog, the run did not drain");
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (used[ch] && sent[ch] != num_samples[ch])
        fail($sformatf("channel %0d not fully sent", ch));
    end
    $fclose(log_file);
    if (protocol_errors != 0)
      fail($sformatf("TREADY low in %0d cycles out of reset", protocol_errors));
    if (overflows != 0 && !allow_overflow) fail($sformatf("%0d ingest overflow events", overflows));
    if (inject_chs.size() != 0) fail("parity injections left over");
    if (readd_chs.size() != 0) fail("channel re-adds left over");
    $display("tb_sample_path: %0d cycles, %0d samples for channels with no case, log in %s", cycle,
             junk_sent, log_name);
    $finish;
  end

endmodule
