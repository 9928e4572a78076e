// Stream sink self-test against a small record generator.
module tb_axis_sink;
  import sdm_pkg::*;
  import sdm_tb_pkg::*;

  localparam int RESET_AT = 60000;  // a mid-run reset, in generator cycles
  localparam int BANNED_CH = 31;  // the only channel the generator never uses

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic                   tvalid = 1'b0;
  logic                   tready;
  logic [OUT_TDATA_W-1:0] tdata = '0;

  axis_sink sink (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_tvalid(tvalid),
      .o_tready(tready),
      .i_tdata (tdata)
  );

  string profile;
  string break_mode;
  int    cycles;
  real   low_probability;
  int    stall_length;
  int    stall_period;
  int    burst_max;
  int    stall_max;
  int    errors = 0;
  tb_rng rng;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("FAIL: %s", text);
  endfunction

  // GENERATOR
  record_t sent                                                      [NUM_CH][$];
  record_t current;
  bit      pending = 1'b0;
  bit      generating = 1'b0;
  bit      broken = 1'b0;  // the deliberate rule break has been made
  longint  generator_cycle = 0;
  int      layout_errors = 0;

  function automatic record_t random_record();
    record_t record;
    mod_e    mod;
    int      outer;
    record.ch = int'(rng.below(NUM_CH - 1));
    mod = mod_e'(record.ch % 8);
    outer = levels_per_axis(mod) - 1;
    record.eq_i = int'(rng.below(65536)) - 32768;
    record.eq_q = int'(rng.below(65536)) - 32768;
    draw_symbol(rng, mod, record.dec_i, record.dec_q);
    record.err_i = saturate(longint'(record.eq_i) - record.dec_i * LEVEL_STEP, ERR_W);
    record.err_q = saturate(longint'(record.eq_q) - record.dec_q * LEVEL_STEP, ERR_W);
    record.carrier_lock = rng.below(2) == 1;
    record.timing_lock = rng.below(2) == 1;
    record.eq_dd = rng.below(2) == 1;
    record.gap = rng.below(8) == 0;
    record.cycle_slip = rng.below(16) == 0;
    record.quad_jump = rng.below(16) == 0;
    record.valid = record.carrier_lock && !record.gap && !record.cycle_slip && !record.quad_jump
        && rng.below(4) != 0;
    record.reserved = 0;
    record.cycle = 0;
    return record;
  endfunction

  // The RTL package's record struct must pack as the specification places the fields
  function automatic void check_layout(record_t record);
    out_record_t packed_record;
    packed_record = out_record_t'(encode_record(record));
    if (int'(packed_record.eq_i) != record.eq_i || int'(packed_record.eq_q) != record.eq_q ||
        int'(packed_record.dec_i) != record.dec_i || int'(packed_record.dec_q) != record.dec_q ||
        int'(packed_record.err_i) != record.err_i || int'(packed_record.err_q) != record.err_q ||
        int'(packed_record.ch) != record.ch || packed_record.valid != record.valid ||
        packed_record.carrier_lock != record.carrier_lock ||
        packed_record.timing_lock != record.timing_lock || packed_record.eq_dd != record.eq_dd ||
        packed_record.gap != record.gap || packed_record.cycle_slip != record.cycle_slip ||
        packed_record.quad_jump != record.quad_jump) begin
      layout_errors++;
      if (layout_errors == 1)
        fail("sdm_pkg::out_record_t differs from the specified record layout");
    end
  endfunction

  always @(posedge clk) begin
    bit stalled;
    if (!rst_n) begin
      pending = 1'b0;
      tvalid <= break_mode == "reset";
    end else begin
      generator_cycle++;
      stalled = tvalid && !tready;
      if (tvalid && tready) begin
        sent[current.ch].push_back(current);
        pending = 1'b0;
      end

      if (!pending && generating && rng.uniform() < 0.7) begin
        current = random_record();
        check_layout(current);
        pending = 1'b1;
        if (!broken && generator_cycle > 1000) begin
          if (break_mode == "reserved") begin
            current.reserved = 8'h10;
            broken = 1'b1;
          end else if (break_mode == "channel") begin
            current.ch = BANNED_CH;
            broken = 1'b1;
          end else if (break_mode == "field") begin
            current.err_i = current.err_i + 1;
            broken = 1'b1;
          end
        end
      end

      // Breaks of a transfer that is waiting
      if (stalled && !broken && generator_cycle > 1000) begin
        if (break_mode == "tdata") begin
          current.eq_q = current.eq_q ^ 1;
          current.err_q = saturate(longint'(current.eq_q) - current.dec_q * LEVEL_STEP, ERR_W);
          broken = 1'b1;
        end else if (break_mode == "tvalid") begin
          pending = 1'b0;
          broken  = 1'b1;
        end
      end

      tvalid <= pending;
      tdata  <= pending ? encode_record(current) : OUT_TDATA_W'(rng.next());
    end
  end

  // TREADY RUNS
  int     longest_low = 0;
  int     longest_high = 0;
  int     shortest_low = 1 << 30;
  int     shortest_high = 1 << 30;
  longint ready_cycles = 0;
  longint low_cycles = 0;
  bit     watch_ready = 1'b0;
  bit     run_level;
  int     run_length = 0;
  bit     first_run = 1'b1;

  // Runs cut by the window edges are not counted
  always @(posedge clk) begin
    if (watch_ready) begin
      ready_cycles++;
      if (!tready) low_cycles++;
      if (run_length > 0 && tready != run_level) begin
        if (!first_run && run_level) begin
          if (run_length > longest_high) longest_high = run_length;
          if (run_length < shortest_high) shortest_high = run_length;
        end else if (!first_run) begin
          if (run_length > longest_low) longest_low = run_length;
          if (run_length < shortest_low) shortest_low = run_length;
        end
        first_run  = 1'b0;
        run_length = 0;
      end
      run_level = tready;
      run_length++;
    end
  end

  // RUN
  initial begin
    longint unsigned seed;
    if (!$value$plusargs("profile=%s", profile)) profile = "random";
    if (!$value$plusargs("break=%s", break_mode)) break_mode = "none";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("low=%f", low_probability)) low_probability = 0.1;
    if (!$value$plusargs("stall=%d", stall_length)) stall_length = 200;
    if (!$value$plusargs("period=%d", stall_period)) stall_period = 1000;
    if (!$value$plusargs("burst_max=%d", burst_max)) burst_max = 40;
    if (!$value$plusargs("stall_max=%d", stall_max)) stall_max = 25;
    rng = new(seed);
    sink.set_seed(seed + 1);

    case (profile)
      "always": sink.set_always_ready();
      "random": sink.set_random_ready(low_probability);
      "stalls": sink.set_stalls(stall_length, stall_period);
      "bursts": sink.set_bursts(burst_max, stall_max);
      default:  fail($sformatf("unknown profile %s", profile));
    endcase
    sink.set_allowed_channels(~(NUM_CH'(1) << BANNED_CH));
    for (int ch = 0; ch < NUM_CH - 1; ch++) sink.set_modulation(ch, mod_e'(ch % 8));

    // Traffic, a reset in the middle of it, and more traffic
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    generating <= 1'b1;
    watch_ready <= 1'b1;
    repeat (RESET_AT) @(posedge clk);
    rst_n <= 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles - RESET_AT) @(posedge clk);
    watch_ready <= 1'b0;
    generating  <= 1'b0;
    while (pending || tvalid) @(posedge clk);
    repeat (5) @(posedge clk);

    // Scoreboard
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (sink.records[ch].size() != sent[ch].size())
        fail($sformatf(
             "channel %0d: %0d records sent, %0d captured",
             ch,
             sent[ch].size(),
             sink.records[ch].size()
             ));
      for (int n = 0; n < sent[ch].size() && n < sink.records[ch].size(); n++) begin
        record_t expected;
        record_t got;
        expected = sent[ch][n];
        got = sink.records[ch][n];
        got.cycle = 0;
        if (got != expected) begin
          fail($sformatf(
               "channel %0d record %0d: got %s, sent %s",
               ch,
               n,
               record_text(
                   got
               ),
               record_text(
                   expected
               )
               ));
          break;
        end
      end
    end
    if (sink.total < cycles / 4) fail($sformatf("only %0d records", sink.total));

    // Backpressure profile
    case (profile)
      "always": if (low_cycles != 0) fail($sformatf("TREADY low in %0d cycles", low_cycles));
      "random": begin
        real fraction;
        fraction = real'(low_cycles) / real'(ready_cycles);
        if (fraction < low_probability - 0.01 || fraction > low_probability + 0.01)
          fail($sformatf("TREADY low in %0.4f of cycles, set %0.4f", fraction, low_probability));
      end
      "stalls":
      if (shortest_low != stall_length || longest_low != stall_length ||
          shortest_high != stall_period - stall_length ||
          longest_high != stall_period - stall_length)
        fail($sformatf(
             "stalls of %0d to %0d cycles every %0d to %0d ready cycles",
             shortest_low,
             longest_low,
             shortest_high,
             longest_high
             ));
      "bursts":
      if (longest_low > stall_max || longest_high > burst_max || shortest_low != 1 ||
          shortest_high != 1 || longest_low < stall_max / 2 || longest_high < burst_max / 2)
        fail($sformatf(
             "stalls of %0d to %0d and bursts of %0d to %0d cycles",
             shortest_low,
             longest_low,
             shortest_high,
             longest_high
             ));
      default: ;
    endcase

    if (sink.errors != 0) fail($sformatf("the sink found %0d rule violations", sink.errors));
    $display("%0d records on %0d cycles, TREADY low in %0d, sink errors %0d", sink.total,
             ready_cycles, low_cycles, sink.errors);
    sink.close_log();
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL: %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    int limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 200000;
    #(2 * (limit + 20000));
    $fatal(1, "FAIL: watchdog");
  end

endmodule
