module top_harness;

  import sdm_pkg::*;
  import sdm_regs_pkg::*;
  import sdm_tb_pkg::*;
  import top_harness_pkg::*;

  string name = "top_harness";
  int errors = 0;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int reset_edges = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // STREAM INJECTION
  // Lets a bench drive one transfer of its own, such as the one in the
  // first cycle after reset, over the source.
  logic                   poke = 1'b0;
  logic [           31:0] poke_data = '0;
  logic [       CH_W-1:0] poke_ch = '0;

  // BUS MODELS AND DESIGN
  logic                   source_tvalid;
  logic [           31:0] source_tdata;
  logic [       CH_W-1:0] source_tuser;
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

  axis_source source (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_tvalid(source_tvalid),
      .i_tready(s_tready),
      .o_tdata (source_tdata),
      .o_tuser (source_tuser)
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
      .i_s_axis_tvalid(source_tvalid || poke),
      .o_s_axis_tready(s_tready),
      .i_s_axis_tdata (poke ? poke_data : source_tdata),
      .i_s_axis_tuser (poke ? poke_ch : source_tuser),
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
    if (errors <= 20) $display("FAIL: %s at cycle %0d: %s", name, cycle, text);
  endfunction

  // WATCHDOG
  longint watchdog_limit = 64'd2_000_000;

  task automatic set_watchdog(longint cycles_from_now);
    watchdog_limit = cycle + cycles_from_now;
  endtask

  always @(posedge clk) begin
    if (cycle >= watchdog_limit) $fatal(1, "FAIL %s: watchdog at cycle %0d", name, cycle);
  end

  // PORTS IN RESET
  // Reset is synchronous, so the outputs are checked from the second edge
  // of a reset on. The sink and the APB model check their own handshakes.
  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_edges > 0) begin
        if (s_tready !== 1'b0) fail("o_s_axis_tready high during reset");
        if (irq !== 1'b0) fail("o_irq high during reset");
        if (m_tvalid !== 1'b0) fail("o_m_axis_tvalid high during reset");
        if (apb.pready !== 1'b0) fail("o_apb_pready high during reset");
      end
      reset_edges++;
    end else begin
      reset_edges = 0;
    end
  end

  // RESET
  // Reset disables every channel, pending and active
  task automatic reset_assert();
    @(posedge clk);
    rst_n <= 1'b0;
    foreach (active_cfg[c]) begin
      active_cfg[c].enable  = 1'b0;
      pending_cfg[c].enable = 1'b0;
    end
  endtask

  // Returns at the edge that starts the first cycle out of reset. With
  // first_access set, that cycle carries an ID read and a transfer for an
  // inactive channel, and TREADY must be high in it.
  task automatic reset_release(bit first_access = 1'b1);
    @(posedge clk);
    rst_n <= 1'b1;
    if (!first_access) return;
    poke_data = $urandom;
    poke_ch   = CH_W'(NUM_CH - 1);
    poke <= 1'b1;
    fork
      apb.read_check(REG_ID, ID_VALUE);
      begin
        @(posedge clk);
        if (s_tready !== 1'b1) fail("TREADY low in the first cycle after reset");
        poke <= 1'b0;
      end
    join
  endtask

  task automatic reset_pulse(int cycles = 8, bit first_access = 1'b1);
    reset_assert();
    repeat (cycles - 1) @(posedge clk);
    reset_release(first_access);
  endtask

  // Names the bench, sets the watchdog and brings the design out of reset
  task automatic start(string bench, longint watchdog_cycles, bit first_access = 1'b1);
    name = bench;
    set_watchdog(watchdog_cycles);
    if (!$value$plusargs("log=%s", log_prefix)) log_prefix = "";
    if (log_prefix != "") source.log_prefix = log_prefix;
    repeat (8) @(posedge clk);
    reset_release(first_access);
  endtask

  task automatic finish();
    if (diagnostic) fail("OCC differs from the recommended setting, so no target was measured");
    foreach (judged[c])
      if (judged[c] && records_out[c] > judged_out[c])
        $display("channel %0d: %0d records (%0d valid) left after the verdict and were not judged", c,
                 records_out[c] - judged_out[c], valid_out[c] - judged_valid[c]);
    close_logs();
    errors += apb.errors + source.errors + sink.errors;
    if (errors == 0) begin
      $display("PASS %s", name);
      $finish;
    end else begin
      $fatal(1, "FAIL %s: %0d errors", name, errors);
    end
  endtask

  // REGISTER ACCESS
  function automatic logic [ADDR_W-1:0] cfg_addr(int ch, logic [5:0] offset);
    return REG_CH_CFG0 + ADDR_W'(ch * CH_STRIDE) + ADDR_W'(offset);
  endfunction

  function automatic logic [ADDR_W-1:0] status_addr(int ch, logic [5:0] offset);
    return REG_CH_STATUS0 + ADDR_W'(ch * CH_STRIDE) + ADDR_W'(offset);
  endfunction

  function automatic logic [ADDR_W-1:0] sticky_addr(int ch);
    return REG_STICKY0 + ADDR_W'(4 * ch);
  endfunction

  task automatic read_word(input logic [ADDR_W-1:0] addr, output logic [31:0] data);
    logic error;
    apb.read(addr, data, error);
    if (apb.aborted) fail($sformatf("read 0x%03h cut short by reset", addr));
    else if (error) fail($sformatf("read 0x%03h returned PSLVERR", addr));
  endtask

  task automatic write_word(input logic [ADDR_W-1:0] addr, input logic [31:0] data);
    apb.write_check(addr, data);
  endtask

  // CHANNEL CONFIGURATION
  channel_cfg_t active_cfg[NUM_CH];
  channel_cfg_t pending_cfg[NUM_CH];
  longint add_cycle[NUM_CH];
  longint symbols_before_add[NUM_CH];

  // Writes every pending word, CFG last, and reads each one back
  task automatic write_channel(int ch, channel_cfg_t cfg);
    logic [31:0] words[13];
    channel_words(cfg, words);
    for (int n = 1; n < 13; n++) begin
      apb.write_check(cfg_addr(ch, 6'(4 * n)), words[n]);
      apb.read_check(cfg_addr(ch, 6'(4 * n)), words[n]);
    end
    apb.write_check(cfg_addr(ch, CFG_CFG), words[0]);
    apb.read_check(cfg_addr(ch, CFG_CFG), words[0]);
    pending_cfg[ch] = cfg;
  endtask

  // Requests the copy and waits for it. The copy is due within 100 cycles of
  // the request, which 26 reads of APPLY_PENDING cover.
  task automatic apply(int ch, bit restart = 1'b0);
    logic [31:0] active;
    bit adding;
    adding = pending_cfg[ch].enable && !active_cfg[ch].enable;
    apb.write_check(REG_APPLY, (32'(restart) << APPLY_RESTART_BIT) | 32'(ch));
    if (adding || restart) mark_add(ch);
    apb.poll(REG_APPLY_PENDING, 32'(1) << ch, '0, 26);
    active_cfg[ch] = pending_cfg[ch];
    read_word(REG_CH_ACTIVE, active);
    if (active[ch] !== pending_cfg[ch].enable)
      fail($sformatf("CH_ACTIVE 0x%08h after the apply of channel %0d", active, ch));
  endtask

  task automatic add_channel(int ch, channel_cfg_t cfg);
    cfg.enable = 1'b1;
    write_channel(ch, cfg);
    apply(ch);
  endtask

  task automatic remove_channel(int ch);
    channel_cfg_t cfg;
    cfg = pending_cfg[ch];
    cfg.enable = 1'b0;
    write_channel(ch, cfg);
    apply(ch);
  endtask

  // Starts the record checks of a channel from its add on
  function automatic void mark_add(int ch);
    add_cycle[ch] = cycle;
    symbols_before_add[ch] = longint'(real'(source.generator[ch].sample_index) *
                                      source.generator[ch].symbol_rate / SAMPLE_RATE);
    records_out[ch] = 0;
    valid_out[ch] = 0;
    gap_out[ch] = 0;
    first_valid[ch] = -1;
    first_track[ch] = -1;
    last_state[ch] = 3'd0;
    new_check(ch, symbols_before_add[ch]);
  endfunction

  // Record r of the channel is expected to carry about symbol r + symbols_ahead
  function automatic void new_check(int ch, longint symbols_ahead);
    check[ch]  = null;
    judged[ch] = 1'b0;
    if (check_on[ch]) begin
      check[ch] = new(
          ch,
          source.generator[ch].modulation,
          programmed_esn0_db(ch),
          source.generator[ch].seed,
          symbols_ahead
      );
      note_channel(ch, -longint'(1) << 62);
    end
  endfunction

  // CHANNEL AS SENT
  // The paths, roll-off and noise of every checked channel are compared
  // with the last seen at each falling edge. A change gives the check the
  // ideal receiver's Es/N0 from the first symbol sent after it, so a record
  // is judged at the echo in force when its symbol was sent.
  real seen_delay[NUM_CH][$];
  real seen_re[NUM_CH][$];
  real seen_im[NUM_CH][$];
  real seen_rolloff[NUM_CH];
  real seen_esn0_db[NUM_CH];

  function automatic real programmed_esn0_db(int ch);
    return source.generator[ch].noise_on ? source.generator[ch].esn0_db : NOISE_FREE_DB;
  endfunction

  function automatic bit channel_changed(int ch);
    if (source.generator[ch].rolloff != seen_rolloff[ch] ||
        programmed_esn0_db(ch) != seen_esn0_db[ch] ||
        source.generator[ch].path_delay.size() != seen_delay[ch].size())
      return 1'b1;
    foreach (seen_delay[ch][m])
      if (source.generator[ch].path_delay[m] != seen_delay[ch][m] ||
          source.generator[ch].path_re[m] != seen_re[ch][m] ||
          source.generator[ch].path_im[m] != seen_im[ch][m])
        return 1'b1;
    return 1'b0;
  endfunction

  function automatic void note_channel(int ch, longint first_symbol);
    seen_delay[ch]   = source.generator[ch].path_delay;
    seen_re[ch]      = source.generator[ch].path_re;
    seen_im[ch]      = source.generator[ch].path_im;
    seen_rolloff[ch] = source.generator[ch].rolloff;
    seen_esn0_db[ch] = programmed_esn0_db(ch);
    check[ch].set_channel(first_symbol, seen_esn0_db[ch],
                          ideal_esn0_db(seen_esn0_db[ch], seen_rolloff[ch], seen_delay[ch],
                                        seen_re[ch], seen_im[ch]));
  endfunction

  // Transmitter time of the next sample, in symbols
  function automatic longint next_symbol_sent(int ch);
    return longint'($ceil(real'(source.generator[ch].sample_index) *
                          source.generator[ch].symbol_rate *
                          (1.0 + source.generator[ch].drift_ppm * 1.0e-6) / SAMPLE_RATE));
  endfunction

  always @(negedge clk) begin
    for (int ch = 0; ch < NUM_CH; ch++)
      if (check[ch] != null && !judged[ch] && channel_changed(ch))
        note_channel(ch, next_symbol_sent(ch));
  end

  function automatic real cycles_per_symbol(int ch);
    return real'(CLOCK_KHZ) * 1.0e3 / active_cfg[ch].symbol_rate;
  endfunction

  function automatic longint symbols_since_add(int ch);
    return longint'(real'(cycle - add_cycle[ch]) / cycles_per_symbol(ch));
  endfunction

  // +occ_radius and +occ_needed are for diagnosis only. A run that uses
  // them fails, because away from the recommended OCC word it measures no
  // target.
  bit diagnostic = 1'b0;

  function automatic void diagnostic_overrides(inout channel_cfg_t cfg);
    int radius, needed;
    if (!$value$plusargs("occ_radius=%d", radius) || !$value$plusargs("occ_needed=%d", needed))
      return;
    cfg.occ_radius = radius;
    cfg.occ_needed = needed;
    if (!diagnostic)
      $display("OCC radius %0d and needed %0d replace the recommended setting", radius, needed);
    diagnostic = 1'b1;
  endfunction

  // SOURCE SETTINGS OF A CHANNEL
  // The stream follows the channel's modulation and rate, and the sink
  // checks its decisions against that modulation.
  task automatic start_stream(int ch, channel_cfg_t cfg, stream_cfg_t stream);
    source.set_seed(ch, stream.seed);
    source.set_modulation(ch, cfg.modulation);
    source.set_symbol_rate(ch, cfg.symbol_rate);
    source.set_rolloff(ch, stream.rolloff);
    source.set_noise(ch, stream.esn0_db);
    source.set_carrier(ch, stream.offset_hz);
    source.set_drift(ch, stream.drift_ppm);
    source.set_enable(ch, 1'b1);
    sink.set_modulation(ch, cfg.modulation);
    if (active_cfg[ch].enable) new_check(ch, -longint'(records_out[ch]));
    log_settings(ch, cfg, stream);
  endtask

  task automatic stop_stream(int ch);
    source.set_enable(ch, 1'b0);
  endtask

  // STATUS
  task automatic read_status(int ch, output channel_status_t status);
    for (int n = 0; n < STATUS_WORDS; n++) read_word(status_addr(ch, 6'(4 * n)), status.word[n]);
    read_word(sticky_addr(ch), status.sticky);
  endtask

  task automatic read_state(int ch, output logic [31:0] state);
    read_word(status_addr(ch, STAT_STATE), state);
  endtask

  function automatic string status_text(int ch, channel_status_t status);
    real rate;
    rate = active_cfg[ch].symbol_rate > 0.0 ? active_cfg[ch].symbol_rate : 1.0;
    return $sformatf(
        "channel %0d: STATE 0x%04h (%s, attempts %0d), MER %0.2f dB, COARSE_FREQ %0.1f Hz, LOOP_FREQ %0.1f Hz, RELOCKS 0x%08h, SLIPS 0x%08h, OCCUPANCY %0.3f, STICKY 0x%04h",
        ch,
        status.word[STAT_STATE/4][15:0],
        state_name(
            status.word[STAT_STATE/4][2:0]
        ),
        status.word[STAT_STATE/4][15:8],
        mer_db(
            status.word[STAT_MER/4]
        ),
        carrier_hz(
            status.word[STAT_COARSE_FREQ/4], rate
        ),
        carrier_hz(
            status.word[STAT_LOOP_FREQ/4], rate
        ),
        status.word[STAT_RELOCKS/4],
        status.word[STAT_SLIPS/4],
        real'(status.word[STAT_OCCUPANCY/4][7:0]) / 256.0,
        status.sticky[15:0]
    );
  endfunction

  // Reads STATE of every channel in the mask once and prints changes
  logic [2:0] last_state[NUM_CH];
  longint first_track[NUM_CH];  // symbols from the add to the first TRACK read

  task automatic poll_states(bit [NUM_CH-1:0] mask);
    logic [31:0] state;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!mask[ch]) continue;
      read_state(ch, state);
      if (state[2:0] != last_state[ch]) begin
        $display("channel %2d symbol %6d: STATE 0x%08h %s", ch, symbols_since_add(ch), state,
                 state_name(state[2:0]));
        last_state[ch] = state[2:0];
      end
      if (state[2:0] == 3'(ST_TRACK) && first_track[ch] < 0)
        first_track[ch] = symbols_since_add(ch);
    end
  endtask

  // RECORDS
  // Counted and checked where they leave the design, independent of the
  // sink's own queues
  int records_out[NUM_CH];
  int valid_out[NUM_CH];
  int gap_out[NUM_CH];
  longint first_valid[NUM_CH];
  bit check_on[NUM_CH];
  decision_check check[NUM_CH];
  bit judged[NUM_CH];  // verdict given, later records stay out of the check
  int judged_out[NUM_CH];  // records out at the verdict
  int judged_valid[NUM_CH];

  // Decisions and validity of every record from the start of the run, kept
  // only for benches that set keep_decisions, and the valid streak of each
  // channel up to its last record
  bit keep_decisions = 1'b0;
  int record_dec_i[NUM_CH][$];
  int record_dec_q[NUM_CH][$];
  bit record_valid[NUM_CH][$];
  int streak[NUM_CH];

  initial begin
    foreach (records_out[c]) begin
      records_out[c] = 0;
      valid_out[c] = 0;
      gap_out[c] = 0;
      first_valid[c] = -1;
      check_on[c] = 1'b1;
      judged[c] = 1'b0;
      judged_out[c] = 0;
      judged_valid[c] = 0;
      streak[c] = 0;
      last_state[c] = 3'd0;
      first_track[c] = -1;
      add_cycle[c] = 0;
      symbols_before_add[c] = 0;
      record_fd[c] = 0;
      active_cfg[c] = recommended_cfg(MOD_QAM256, 5.0e6);
      active_cfg[c].enable = 1'b0;
      pending_cfg[c] = active_cfg[c];
    end
  end

  always @(posedge clk) begin
    if (rst_n && m_tvalid && m_tready) begin
      record_t record;
      record = decode_record(m_tdata);
      record.cycle = cycle;
      records_out[record.ch]++;
      if (record.valid) begin
        valid_out[record.ch]++;
        if (first_valid[record.ch] < 0) first_valid[record.ch] = records_out[record.ch] - 1;
      end
      if (record.gap) gap_out[record.ch]++;
      streak[record.ch] = record.valid ? streak[record.ch] + 1 : 0;
      if (keep_decisions) begin
        record_dec_i[record.ch].push_back(record.dec_i);
        record_dec_q[record.ch].push_back(record.dec_q);
        record_valid[record.ch].push_back(record.valid);
      end
      if (check[record.ch] != null && !judged[record.ch]) check[record.ch].push(record);
      if (record_fd[record.ch] != 0) $fdisplay(record_fd[record.ch], "%0d %024h", cycle, m_tdata);
    end
  end

  // Prints the decision check of a channel and fails on a valid decision
  // that is not the sent symbol or its neighbour, on a run that fits no
  // single delay and rotation, and on more wrong valid decisions than the
  // noise allows behind the ideal receiver. With fixed_delay set, a new
  // delay between runs also fails, because a record was lost or duplicated.
  // Records that leave after the verdict, such as during the final status
  // reads, are not fed to the check until a new one is made for the
  // channel, and finish prints how many left.
  function automatic void judge_decisions(int ch, bit fixed_delay);
    if (check[ch] == null) begin
      fail($sformatf("channel %0d has no decision check", ch));
      return;
    end
    judged[ch] = 1'b1;
    judged_out[ch] = records_out[ch];
    judged_valid[ch] = valid_out[ch];
    check[ch].flush();
    if (check[ch].checked > 0)
      $display(
          "%s, %0.1f wrong expected and %0.0f allowed at the ideal receiver's Es/N0 %s dB (%0.0f allowed at the programmed %0.1f dB), MER %0.2f dB against the sent symbols",
          check[ch].summary(),
          check[ch].wrong_expected(),
          check[ch].wrong_allowed(),
          check[ch].ideal_text(),
          check[ch].programmed_allowed(),
          check[ch].esn0_db,
          check[ch].checked_mer()
      );
    else $display("%s", check[ch].summary());
    foreach (check[ch].problems[n]) fail(check[ch].problems[n]);
    check[ch].problems.delete();
    if (check[ch].far != 0)
      fail($sformatf(
           "channel %0d: %0d valid decisions are not neighbours of the sent symbol",
           ch,
           check[ch].far
           ));
    if (real'(check[ch].wrong) > check[ch].wrong_allowed())
      fail($sformatf(
           "channel %0d: %0d wrong valid decisions, at most %0.0f allowed by the noise",
           ch,
           check[ch].wrong,
           check[ch].wrong_allowed()
           ));
    if (fixed_delay && check[ch].delay_changes != 0)
      fail($sformatf(
           "channel %0d: the delay between records and symbols changed %0d times",
           ch,
           check[ch].delay_changes
           ));
  endfunction

  // Sent symbol k of a channel, drawn by its decision check whether or not
  // the channel has been judged. Nothing is counted or judged.
  function automatic void sent_symbol(int ch, longint k, output int level_i, output int level_q);
    level_i = 0;
    level_q = 0;
    if (check[ch] == null) begin
      fail($sformatf("channel %0d has no decision check to give sent symbols", ch));
      return;
    end
    check[ch].sent(k, level_i, level_q);
  endfunction

  // LOGS
  // With +log=PREFIX the source writes PREFIX_chNN_samples.txt and
  // PREFIX_chNN_symbols.txt, and each record that leaves goes to
  // PREFIX_chNN_records.txt as its accepting cycle and TDATA in hex.
  string log_prefix = "";
  int record_fd[NUM_CH];

  function automatic void log_settings(int ch, channel_cfg_t cfg, stream_cfg_t stream);
    logic [31:0] words[13];
    string text;
    if (log_prefix == "") return;
    if (record_fd[ch] == 0) begin
      record_fd[ch] = $fopen($sformatf("%s_ch%02d_records.txt", log_prefix, ch), "w");
      if (record_fd[ch] == 0) fail($sformatf("cannot open the record log of channel %0d", ch));
    end
    channel_words(cfg, words);
    text = "";
    foreach (words[n]) text = {text, $sformatf(" %08h", words[n])};
    $fdisplay(record_fd[ch], "# cycle %0d seed %0d esn0 %0.2f offset %0.1f drift %0.2f words%s",
              cycle, stream.seed, stream.esn0_db, stream.offset_hz, stream.drift_ppm, text);
  endfunction

  function automatic void close_logs();
    source.close_logs();
    sink.close_log();
    foreach (record_fd[c]) begin
      if (record_fd[c] != 0) $fclose(record_fd[c]);
      record_fd[c] = 0;
    end
  endfunction

endmodule
