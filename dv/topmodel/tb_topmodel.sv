// Plays one recorded case per channel through the top-level harness and logs records and status.
module tb_topmodel;

  import sdm_pkg::*;
  import sdm_regs_pkg::*;
  import sdm_tb_pkg::*;

  localparam int NUM_WORDS = 13;  // CFG to OCC
  localparam int NUM_STATUS = 12;  // STATE to OCCUPANCY
  localparam int NUM_GLOBALS = 14;  // STATS_WINDOW to EQ_PHASE, one block of words
  localparam real CYCLES_PER_SAMPLE = real'(CLOCK_KHZ) * 1.0e3 / SAMPLE_RATE;

  longint max_cycles;

  top_harness harness ();

  function automatic void fail(string text);
    harness.fail(text);
  endfunction

  // CASES
  bit [NUM_CH-1:0] used = '0;
  logic [31:0] words[NUM_CH][NUM_WORDS];
  logic [31:0] samples[NUM_CH][$];
  logic [31:0] globals[NUM_GLOBALS];
  int log_fd;

  task automatic read_cases(string name);
    int fd, ch, count;
    string path;
    logic [31:0] word;
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "FAIL: cannot open %s", name);
    for (int n = 0; n < NUM_GLOBALS; n++) void'($fscanf(fd, "%h", globals[n]));
    while ($fscanf(fd, "%d", ch) == 1) begin
      int sample_fd;
      used[ch] = 1'b1;
      for (int n = 0; n < NUM_WORDS; n++) void'($fscanf(fd, "%h", words[ch][n]));
      void'($fscanf(fd, "%s", path));
      sample_fd = $fopen(path, "r");
      if (sample_fd == 0) $fatal(1, "FAIL: cannot open %s", path);
      while ($fscanf(sample_fd, "%h", word) == 1) samples[ch].push_back(word);
      $fclose(sample_fd);
    end
    $fclose(fd);
  endtask

  // CONFIGURATION
  task automatic configure();
    logic [31:0] active;
    harness.apb.write_check(REG_STATS_WINDOW, globals[0]);
    harness.apb.write_check(REG_TIMING_LOOP, globals[1]);
    harness.apb.write_check(REG_EQ_STEP, globals[2]);
    harness.apb.write_check(REG_EQ_DIVERGE, globals[3]);
    harness.apb.write_check(REG_AGC_LOOP, globals[4]);
    harness.apb.write_check(REG_HIT_DETECT, globals[5]);
    harness.apb.write_check(REG_AGC_TRACK, globals[6]);
    for (int n = 0; n < 4; n++) harness.apb.write_check(REG_PROFILE0 + ADDR_W'(4 * n), globals[7+n]);
    harness.apb.write_check(REG_EQ_ANCHOR, globals[11]);
    harness.apb.write_check(REG_LEVEL_STEP, globals[12]);
    harness.apb.write_check(REG_EQ_PHASE, globals[13]);
    for (int n = 0; n < NUM_GLOBALS; n++)
      harness.apb.read_check(REG_STATS_WINDOW + ADDR_W'(4 * n), globals[n]);

    // Every word other than CFG first, so the channel is added with all of them
    active = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!used[ch]) continue;
      for (int n = NUM_WORDS - 1; n >= 0; n--) begin
        harness.apb.write_check(REG_CH_CFG0 + ADDR_W'(ch * CH_STRIDE + 4 * n), words[ch][n]);
        harness.apb.read_check(REG_CH_CFG0 + ADDR_W'(ch * CH_STRIDE + 4 * n), words[ch][n]);
      end
      harness.apb.write_check(REG_APPLY, 32'(ch));
      active[ch] = 1'b1;
    end
    harness.apb.poll(REG_APPLY_PENDING, '1, '0);
    harness.apb.read_check(REG_CH_ACTIVE, active);
  endtask

  // SAMPLE PLAYER
  // Each channel gets one sample every CYCLES_PER_SAMPLE on average. The
  // channel longest overdue goes first, and the starts are staggered.
  int sent[NUM_CH];
  real due[NUM_CH];
  bit playing = 1'b0;  // the harness pokes a transfer of its own after reset

  task automatic play();
    foreach (due[ch]) begin
      sent[ch] = 0;
      due[ch]  = real'(harness.cycle) + CYCLES_PER_SAMPLE * real'(ch) / real'(NUM_CH);
    end
    playing = 1'b1;
    forever begin
      int pick;
      bit left;
      @(negedge harness.clk);
      pick = -1;
      left = 1'b0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!used[ch] || sent[ch] >= samples[ch].size()) continue;
        left = 1'b1;
        if (due[ch] <= real'(harness.cycle) && (pick < 0 || due[ch] < due[pick])) pick = ch;
      end
      if (!left) begin
        harness.poke = 1'b0;
        playing = 1'b0;
        break;
      end
      harness.poke = pick >= 0;
      if (pick >= 0) begin
        harness.poke_ch   = CH_W'(pick);
        harness.poke_data = samples[pick][sent[pick]];
        sent[pick]++;
        due[pick] += CYCLES_PER_SAMPLE;
      end
    end
  endtask

  // TRANSFERS
  // The log gives what crossed the port, which the model then plays
  int delivered[NUM_CH] = '{default: 0};

  always @(posedge harness.clk) begin
    if (harness.rst_n && harness.poke && playing) begin
      if (!harness.s_tready) fail("TREADY low under a sample");
      else delivered[harness.poke_ch]++;
    end
  end

  // DRAIN
  task automatic wait_quiet(int cycles);
    int last, still;
    last  = -1;
    still = 0;
    while (still < cycles) begin
      @(posedge harness.clk);
      if (harness.sink.total == last) still++;
      else still = 0;
      last = harness.sink.total;
    end
  endtask

  // STATUS
  task automatic log_status();
    logic [31:0] value;
    logic error;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!used[ch]) continue;
      for (int n = 0; n < NUM_STATUS; n++) begin
        harness.apb.read(REG_CH_STATUS0 + ADDR_W'(ch * CH_STRIDE + 4 * n), value, error);
        if (error) fail($sformatf("status read of channel %0d word %0d returned PSLVERR", ch, n));
        $fdisplay(log_fd, "T %0d %0d %08h", ch, n, value);
      end
      harness.apb.read(REG_STICKY0 + ADDR_W'(4 * ch), value, error);
      $fdisplay(log_fd, "K %0d %08h", ch, value);
    end
  endtask

  task automatic remove_all();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!used[ch]) continue;
      harness.apb.write_check(REG_CH_CFG0 + ADDR_W'(ch * CH_STRIDE), words[ch][0] & ~32'(1));
      harness.apb.write_check(REG_APPLY, 32'(ch));
    end
    harness.apb.poll(REG_APPLY_PENDING, '1, '0);
    harness.apb.read_check(REG_CH_ACTIVE, '0);
  endtask

  // RUN
  initial begin
    string cases, log_name;
    real ready_low;
    longint unsigned seed;
    if (!$value$plusargs("cases=%s", cases)) $fatal(1, "FAIL: +cases= missing");
    if (!$value$plusargs("status_log=%s", log_name)) $fatal(1, "FAIL: +status_log= missing");
    if (!$value$plusargs("ready_low=%f", ready_low)) ready_low = 0.0;
    if (!$value$plusargs("sink_seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 10_000_000;
    read_cases(cases);
    log_fd = $fopen(log_name, "w");
    if (log_fd == 0) $fatal(1, "FAIL: cannot open %s", log_name);

    harness.sink.set_seed(seed);
    if (ready_low > 0.0) harness.sink.set_random_ready(ready_low);
    for (int ch = 0; ch < NUM_CH; ch++)
      if (used[ch]) harness.sink.set_modulation(ch, mod_e'(words[ch][0][3:1]));
    harness.sink.set_allowed_channels(NUM_CH'(used));

    harness.start("tb_topmodel", max_cycles);
    configure();
    play();
    @(posedge harness.clk);
    for (int ch = 0; ch < NUM_CH; ch++)
      if (used[ch]) $fdisplay(log_fd, "D %0d %0d", ch, delivered[ch]);
    $display("cycle %0d: every sample sent, %0d records out", harness.cycle, harness.sink.total);

    // Records wait in the hold-back, so the output goes quiet once the pipelines drain
    wait_quiet(4000);
    log_status();
    remove_all();
    wait_quiet(4000);
    $display("cycle %0d: %0d records out, TREADY low in %0d cycles", harness.cycle,
             harness.sink.total, harness.sink.ready_low_cycles);
    $fclose(log_fd);
    harness.finish();
  end

endmodule
