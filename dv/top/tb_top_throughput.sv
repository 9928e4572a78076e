module tb_top_throughput;

  import sdm_pkg::*;
  import sdm_regs_pkg::*;
  import sdm_tb_pkg::*;
  import top_harness_pkg::*;

  localparam int ACQ_LIMIT = 50000;
  localparam int LOAD_WINDOW = 1024;  // cycles per scheduler load sample
  localparam int OVERFLOW_BIT = 5;

  top_harness harness ();

  real symbol_rate;
  real drift_ppm;
  real ready_low;
  int track_records;
  longint run_cycles;
  bit measuring = 1'b0;

  function automatic void fail(string text);
    harness.fail(text);
  endfunction

  // FILL PROBES
  // Read-only views of the design's FIFO counts and the symbol scheduler's
  // issue strobe
  int ingest_peak[NUM_CH];
  int interp_peak[NUM_CH];
  int output_peak = 0;
  longint jobs = 0;
  longint probe_cycles = 0;
  int window_jobs = 0;
  int window_phase = 0;
  real load_peak = 0.0;

  initial begin
    foreach (ingest_peak[c]) begin
      ingest_peak[c] = 0;
      interp_peak[c] = 0;
    end
  end

  always @(posedge harness.clk) begin
    if (harness.rst_n && measuring) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        int fill;
        fill = int'(harness.dut.u_sample_path.u_ingest.count_r[ch]);
        if (fill > ingest_peak[ch]) ingest_peak[ch] = fill;
        fill = int'(harness.dut.u_sample_path.u_fifo.count_r[ch]);
        if (fill > interp_peak[ch]) interp_peak[ch] = fill;
      end
      if (int'(harness.dut.u_symbol_path.u_output.count_r) > output_peak)
        output_peak = int'(harness.dut.u_symbol_path.u_output.count_r);
      probe_cycles++;
      if (harness.dut.u_symbol_path.job_valid) begin
        jobs++;
        window_jobs++;
      end
      window_phase++;
      if (window_phase == LOAD_WINDOW) begin
        if (2.0 * real'(window_jobs) / LOAD_WINDOW > load_peak)
          load_peak = 2.0 * real'(window_jobs) / LOAD_WINDOW;
        window_jobs  = 0;
        window_phase = 0;
      end
    end
  end

  function automatic int peak_of(int values[NUM_CH]);
    int top;
    top = 0;
    foreach (values[c]) if (values[c] > top) top = values[c];
    return top;
  endfunction

  initial begin
    channel_cfg_t cfg[NUM_CH];
    stream_cfg_t stream[NUM_CH];
    tb_rng rng;
    bit [NUM_CH-1:0] waiting;
    logic [31:0] sticky;
    longint end_cycle;
    int gaps;

    if (!$value$plusargs("rate=%f", symbol_rate)) symbol_rate = 7.0e6;
    if (!$value$plusargs("drift=%f", drift_ppm)) drift_ppm = 0.0;
    if (!$value$plusargs("ready_low=%f", ready_low)) ready_low = 0.1;
    if (!$value$plusargs("track=%d", track_records)) track_records = 0;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 400000;
    harness.start("tb_top_throughput", 2000000);
    if (track_records > 0)
      harness.set_watchdog(
          longint'(real'(ACQ_LIMIT + track_records + 2000) * real'(CLOCK_KHZ) *
                                    1.0e3 / symbol_rate) + 400000);
    else harness.set_watchdog(run_cycles + 400000);
    harness.sink.keep_records = 1'b0;
    harness.sink.set_random_ready(ready_low);
    $display(
        "probe widths: ingest count %0d bits, interpolant count %0d bits, output count %0d bits",
        $bits(harness.dut.u_sample_path.u_ingest.count_r[0]),
        $bits(harness.dut.u_sample_path.u_fifo.count_r[0]),
        $bits(harness.dut.u_symbol_path.u_output.count_r));

    // Every channel at the same rate, drift alternating in sign
    rng = new(64'd4242);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      cfg[ch] = recommended_cfg(MOD_QAM256, symbol_rate);
      harness.diagnostic_overrides(cfg[ch]);
      stream[ch] = default_stream(64'd300 + 64'(ch));
      stream[ch].esn0_db = 35.0;
      stream[ch].offset_hz = -20.0e3 + 40.0e3 * rng.uniform();
      stream[ch].drift_ppm = ch % 2 == 0 ? drift_ppm : -drift_ppm;
      harness.start_stream(ch, cfg[ch], stream[ch]);
    end
    $display(
        "32 channels of 256-QAM at %0.3f Msym/s, drift +-%0.1f ppm, TREADY low %0.0f%% of cycles",
        symbol_rate / 1.0e6, drift_ppm, 100.0 * ready_low);
    repeat (500) @(posedge harness.clk);
    for (int ch = 0; ch < NUM_CH; ch++) harness.add_channel(ch, cfg[ch]);
    measuring = 1'b1;

    // Fixed length, or until every channel has its valid records
    if (track_records > 0) begin
      waiting = '1;
      while (waiting != 0) begin
        harness.poll_states(waiting);
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (!waiting[ch]) continue;
          if (harness.valid_out[ch] >= track_records || harness.symbols_since_add(
                  ch
              ) >= ACQ_LIMIT + track_records)
            waiting[ch] = 1'b0;
        end
        repeat (2000) @(posedge harness.clk);
      end
    end else begin
      end_cycle = harness.cycle + run_cycles;
      while (harness.cycle < end_cycle) begin
        harness.poll_states('1);
        repeat (5000) @(posedge harness.clk);
      end
    end
    measuring = 1'b0;

    // Overflow, gaps and record counts
    gaps = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      int expected;
      harness.read_word(harness.sticky_addr(ch), sticky);
      if (sticky[OVERFLOW_BIT]) fail($sformatf("channel %0d: OVERFLOW sticky bit set", ch));
      if (harness.gap_out[ch] != 0)
        fail($sformatf("channel %0d: %0d records with GAP", ch, harness.gap_out[ch]));
      gaps += harness.gap_out[ch];
      expected = int'(real'(harness.cycle - harness.add_cycle[ch]) / harness.cycles_per_symbol(ch) *
                      (1.0 + stream[ch].drift_ppm * 1.0e-6));
      if (harness.records_out[ch] < expected - 300 || harness.records_out[ch] > expected + 10)
        fail($sformatf(
             "channel %0d: %0d records for about %0d symbols", ch, harness.records_out[ch], expected
             ));
      if (track_records > 0 && harness.valid_out[ch] < track_records)
        fail($sformatf(
             "channel %0d: %0d valid records, %0d needed", ch, harness.valid_out[ch], track_records
             ));
    end

    // Valid decisions in order against the sent symbols
    for (int ch = 0; ch < NUM_CH; ch++) harness.judge_decisions(ch, 1'b1);

    $display(
        "high-water marks: ingest FIFO %0d of %0d, interpolant FIFO %0d of %0d, output FIFO %0d of %0d",
        peak_of(ingest_peak), INGEST_DEPTH, peak_of(interp_peak), INTERP_DEPTH, output_peak,
        OUT_FIFO_DEPTH);
    $display(
        "symbol scheduler load %0.1f%% mean, %0.1f%% peak over %0d cycles, %0d cycles measured",
        200.0 * real'(jobs) / real'(probe_cycles), 100.0 * load_peak, LOAD_WINDOW, probe_cycles);
    $display("%0d records out, %0d with GAP, TREADY low on %0d cycles", harness.sink.total, gaps,
             harness.sink.ready_low_cycles);
    harness.finish();
  end

endmodule
