// Plays one recorded case per channel through sdm_top and logs every record and the final status.
module tb_topmodel;

  import sdm_pkg::*;
  import sdm_regs_pkg::*;
  import sdm_tb_pkg::*;

  localparam int NUM_WORDS = 13;  // CFG to OCC
  localparam int NUM_STATUS = 12;  // STATE to OCCUPANCY
  localparam int NUM_GLOBALS = 10;
  localparam real CYCLES_PER_SAMPLE = real'(CLOCK_KHZ) * 1.0e3 / SAMPLE_RATE;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  longint max_cycles;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // BUS MODELS
  logic                   s_tvalid = 1'b0;
  logic [           31:0] s_tdata = '0;
  logic [       CH_W-1:0] s_tuser = '0;
  logic                   s_tready;
  logic                   m_tvalid;
  logic                   m_tready;
  logic [OUT_TDATA_W-1:0] m_tdata;
  logic                   irq;

  apb_bfm #(
      .ADDR_W(ADDR_W)
  ) apb (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  axis_sink sink (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_tvalid(m_tvalid),
      .o_tready(m_tready),
      .i_tdata (m_tdata)
  );

  sdm_top dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_s_axis_tvalid(s_tvalid),
      .o_s_axis_tready(s_tready),
      .i_s_axis_tdata (s_tdata),
      .i_s_axis_tuser (s_tuser),
      .o_m_axis_tvalid(m_tvalid),
      .i_m_axis_tready(m_tready),
      .o_m_axis_tdata (m_tdata),
      .i_apb_psel     (apb.psel),
      .i_apb_penable  (apb.penable),
      .i_apb_pwrite   (apb.pwrite),
      .i_apb_paddr    (apb.paddr),
      .i_apb_pwdata   (apb.pwdata),
      .i_apb_pstrb    (apb.pstrb),
      .i_apb_pprot    (apb.pprot),
      .o_apb_pready   (apb.pready),
      .o_apb_prdata   (apb.prdata),
      .o_apb_pslverr  (apb.pslverr),
      .o_irq          (irq)
  );

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("FAIL: cycle %0d: %s", cycle, text);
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
    apb.write_check(REG_STATS_WINDOW, globals[0]);
    apb.write_check(REG_TIMING_LOOP, globals[1]);
    apb.write_check(REG_EQ_STEP, globals[2]);
    apb.write_check(REG_EQ_DIVERGE, globals[3]);
    apb.write_check(REG_AGC_LOOP, globals[4]);
    apb.write_check(REG_HIT_DETECT, globals[5]);
    for (int n = 0; n < 4; n++) apb.write_check(REG_PROFILE0 + ADDR_W'(4 * n), globals[6+n]);
    for (int n = 0; n < NUM_GLOBALS; n++)
      apb.read_check(n < 6 ? REG_STATS_WINDOW + ADDR_W'(4 * n) : REG_PROFILE0 + ADDR_W'(4 * (n - 6)),
                     globals[n]);

    // Every word other than CFG first, so the channel is added with all of them
    active = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!used[ch]) continue;
      for (int n = NUM_WORDS - 1; n >= 0; n--) begin
        apb.write_check(REG_CH_CFG0 + ADDR_W'(ch * CH_STRIDE + 4 * n), words[ch][n]);
        apb.read_check(REG_CH_CFG0 + ADDR_W'(ch * CH_STRIDE + 4 * n), words[ch][n]);
      end
      apb.write_check(REG_APPLY, 32'(ch));
      active[ch] = 1'b1;
    end
    apb.poll(REG_APPLY_PENDING, '1, '0);
    apb.read_check(REG_CH_ACTIVE, active);
  endtask

  // SAMPLE PLAYER
  // Each channel gets one sample every CYCLES_PER_SAMPLE on average. The
  // channel longest overdue goes first, and the starts are staggered.
  int sent[NUM_CH];
  real due[NUM_CH];

  task automatic play();
    foreach (due[ch]) begin
      sent[ch] = 0;
      due[ch]  = real'(cycle) + CYCLES_PER_SAMPLE * real'(ch) / real'(NUM_CH);
    end
    forever begin
      int pick;
      bit left;
      @(negedge clk);
      pick = -1;
      left = 1'b0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!used[ch] || sent[ch] >= samples[ch].size()) continue;
        left = 1'b1;
        if (due[ch] <= real'(cycle) && (pick < 0 || due[ch] < due[pick])) pick = ch;
      end
      if (!left) begin
        s_tvalid = 1'b0;
        break;
      end
      s_tvalid = pick >= 0;
      if (pick >= 0) begin
        s_tuser = CH_W'(pick);
        s_tdata = samples[pick][sent[pick]];
        sent[pick]++;
        due[pick] += CYCLES_PER_SAMPLE;
      end else begin
        s_tdata = 32'($urandom);
        s_tuser = CH_W'($urandom);
      end
    end
  endtask

  // TRANSFERS
  // The log gives what crossed the port, which the model then plays
  int delivered[NUM_CH] = '{default: 0};

  always @(posedge clk) begin
    if (rst_n && s_tvalid) begin
      if (!s_tready) fail("TREADY low under a sample");
      else delivered[s_tuser]++;
    end
  end

  // DRAIN
  task automatic wait_quiet(int cycles);
    int last, still;
    last  = -1;
    still = 0;
    while (still < cycles) begin
      @(posedge clk);
      if (sink.total == last) still++;
      else still = 0;
      last = sink.total;
    end
  endtask

  // STATUS
  task automatic log_status();
    logic [31:0] value;
    logic error;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!used[ch]) continue;
      for (int n = 0; n < NUM_STATUS; n++) begin
        apb.read(REG_CH_STATUS0 + ADDR_W'(ch * CH_STRIDE + 4 * n), value, error);
        if (error) fail($sformatf("status read of channel %0d word %0d returned PSLVERR", ch, n));
        $fdisplay(log_fd, "T %0d %0d %08h", ch, n, value);
      end
      apb.read(REG_STICKY0 + ADDR_W'(4 * ch), value, error);
      $fdisplay(log_fd, "K %0d %08h", ch, value);
    end
  endtask

  task automatic remove_all();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!used[ch]) continue;
      apb.write_check(REG_CH_CFG0 + ADDR_W'(ch * CH_STRIDE), words[ch][0] & ~32'(1));
      apb.write_check(REG_APPLY, 32'(ch));
    end
    apb.poll(REG_APPLY_PENDING, '1, '0);
    apb.read_check(REG_CH_ACTIVE, '0);
  endtask

  // RUN
  initial begin
    string cases, log_name;
    real ready_low;
    longint unsigned seed;
    if (!$value$plusargs("cases=%s", cases)) $fatal(1, "FAIL: +cases= missing");
    if (!$value$plusargs("log=%s", log_name)) $fatal(1, "FAIL: +log= missing");
    if (!$value$plusargs("ready_low=%f", ready_low)) ready_low = 0.0;
    if (!$value$plusargs("sink_seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 10_000_000;
    read_cases(cases);
    log_fd = $fopen(log_name, "w");
    if (log_fd == 0) $fatal(1, "FAIL: cannot open %s", log_name);

    sink.set_seed(seed);
    if (ready_low > 0.0) sink.set_random_ready(ready_low);
    for (int ch = 0; ch < NUM_CH; ch++)
      if (used[ch]) sink.set_modulation(ch, mod_e'(words[ch][0][3:1]));
    sink.set_allowed_channels(NUM_CH'(used));

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    configure();
    play();
    @(posedge clk);
    for (int ch = 0; ch < NUM_CH; ch++)
      if (used[ch]) $fdisplay(log_fd, "D %0d %0d", ch, delivered[ch]);
    $display("cycle %0d: every sample sent, %0d records out", cycle, sink.total);

    // Records wait in the hold-back, so the output goes quiet once the pipelines drain
    wait_quiet(4000);
    log_status();
    remove_all();
    wait_quiet(4000);
    $display("cycle %0d: %0d records out, TREADY low in %0d cycles", cycle, sink.total,
             sink.ready_low_cycles);
    $fclose(log_fd);
    sink.close_log();
    errors += apb.errors + sink.errors;
    if (errors == 0) begin
      $display("tb_topmodel done");
      $finish;
    end else begin
      $fatal(1, "FAIL tb_topmodel: %0d errors", errors);
    end
  end

  initial begin
    #1;
    wait (max_cycles > 0 && cycle >= max_cycles);
    $fatal(1, "FAIL tb_topmodel: watchdog at cycle %0d", cycle);
  end

endmodule
