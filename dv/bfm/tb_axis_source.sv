// Stream source self-test: channel rates, levels and the analysis channels.
module tb_axis_source;
  import sdm_pkg::*;
  import sdm_tb_pkg::*;

  localparam int ANALYSIS_CH = 5;  // channels 0 to 4 carry the analysis settings

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic            tvalid;
  logic            tready;
  logic [    31:0] tdata;
  logic [CH_W-1:0] tuser;

  axis_source source (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_tvalid(tvalid),
      .i_tready(tready),
      .o_tdata (tdata),
      .o_tuser (tuser)
  );

  // +break=tready pulls TREADY low now and then, which the source must report
  bit break_tready = 1'b0;
  assign tready = rst_n && !(break_tready && cycle % 5000 == 4999);

  string  scenario;
  int     cycles;
  int     warmup;
  int     others;
  int     errors = 0;
  longint cycle = 0;
  bit     counting = 1'b0;
  longint window_count    [NUM_CH];
  longint last_cycle      [NUM_CH];
  longint min_gap         [NUM_CH];
  longint max_gap         [NUM_CH];
  real    power_sum       [NUM_CH];
  longint total = 0;
  real    expected_rms    [NUM_CH];

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("FAIL: %s", text);
  endfunction

  // BUS MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (tvalid && tready) begin
        int ch;
        int sample_i;
        int sample_q;
        ch = tuser;
        sample_i = int'(signed'(tdata[ADC_W-1:0]));
        sample_q = int'(signed'(tdata[16+ADC_W-1:16]));
        if (last_cycle[ch] >= 0) begin
          if (cycle - last_cycle[ch] < min_gap[ch]) min_gap[ch] = cycle - last_cycle[ch];
          if (cycle - last_cycle[ch] > max_gap[ch]) max_gap[ch] = cycle - last_cycle[ch];
        end
        last_cycle[ch] = cycle;
        if (counting) begin
          window_count[ch]++;
          total++;
          power_sum[ch] += real'(sample_i * sample_i + sample_q * sample_q);
        end
      end
    end
  end

  // CHANNEL SETTINGS
  // Analysis channels, mirrored in check_source.py
  task automatic setup_analysis();
    source.set_modulation(0, MOD_QAM256);
    source.set_symbol_rate(0, 5.0e6);
    source.set_rolloff(0, 0.20);
    source.set_noise(0, 20.0);
    source.set_drift(0, 40.0);
    source.set_seed(0, 101);

    source.set_modulation(1, MOD_QPSK);
    source.set_symbol_rate(1, 3.5e6);
    source.set_rolloff(1, 0.12);
    source.set_noise(1, 12.0);
    source.set_drift(1, -25.0);
    source.set_level(1, 700.0);
    source.set_seed(1, 202);

    source.set_modulation(2, MOD_QAM64);
    source.set_symbol_rate(2, 2.0e6);
    source.set_rolloff(2, 0.15);
    source.set_noise(2, 30.0);
    source.set_carrier(2, 287.0e3);
    source.add_phase_hit(2, 2500, 30.0);
    source.set_seed(2, 303);

    source.set_modulation(3, MOD_QAM16);
    source.set_symbol_rate(3, 6.0e6);
    source.set_rolloff(3, 0.25);
    source.set_noise(3, 35.0);
    source.clear_paths(3);
    source.add_path(3, 0.0, 1.0, 0.0);
    source.add_path(3, 1.0, 0.3, -0.2);
    source.add_path(3, 2.5, -0.1, 0.15);
    source.set_seed(3, 404);

    source.set_modulation(4, MOD_QAM1024);
    source.set_symbol_rate(4, 7.0e6);
    source.set_rolloff(4, 0.18);
    source.set_noise(4, 38.0);
    source.set_carrier(4, -120.0e3);
    source.set_phase_noise(4, 1.0e-4);
    source.set_level(4, 150.0);
    source.add_dropout(4, 1000, 100, 1'b0);
    source.add_dropout(4, 2000, 50, 1'b1);
    source.set_seed(4, 505);

    for (int ch = 0; ch < ANALYSIS_CH; ch++) source.set_enable(ch, 1'b1);
  endtask

  // Every modulation, rate plan and impairment across the other channels
  task automatic setup_others(longint unsigned seed, bit gaps);
    tb_rng rng;
    rng = new(seed);
    for (int ch = ANALYSIS_CH; ch < NUM_CH; ch++) begin
      source.set_modulation(ch, mod_e'(ch % 8));
      source.set_symbol_rate(ch, 1.0e6 + 6.0e6 * rng.uniform());
      source.set_rolloff(ch, 0.12 + 0.13 * rng.uniform());
      source.set_noise(ch, 15.0 + 25.0 * rng.uniform());
      source.set_carrier(ch, 600.0e3 * rng.uniform() - 300.0e3);
      source.set_drift(ch, 200.0 * rng.uniform() - 100.0);
      source.set_phase_noise(ch, 1.0e-5 * rng.uniform());
      source.set_level(ch, 100.0 + 400.0 * rng.uniform());
      if (ch % 3 == 0) source.add_path(ch, 1.0 + 2.0 * rng.uniform(), 0.2, 0.1);
      if (ch % 5 == 0) source.add_phase_hit(ch, 300, 45.0);
      if (ch % 7 == 0) source.add_dropout(ch, 200, 20, !gaps || ch % 2 == 1);
      source.set_seed(ch, rng.next());
      source.set_enable(ch, 1'b1);
    end
  endtask

  // Signal plus noise power of a channel without paths, dropouts or clipping
  function automatic real plain_rms(int ch);
    real sps, esn0;
    sps  = SAMPLE_RATE / source.generator[ch].symbol_rate;
    esn0 = 10.0 ** (source.generator[ch].esn0_db / 10.0);
    return source.generator[ch].level * $sqrt(1.0 + sps / esn0);
  endfunction

  // RUN
  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "rate";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 400000;
    if (!$value$plusargs("others=%d", others)) others = 1;
    break_tready = $test$plusargs("break=tready");
    warmup = 1000;
    foreach (window_count[c]) begin
      window_count[c] = 0;
      last_cycle[c]   = -1;
      min_gap[c]      = 1 << 30;
      max_gap[c]      = 0;
      power_sum[c]    = 0.0;
    end

    if (scenario == "rate") begin
      source.set_fill_unused(1'b1);
      setup_others(64'd77, 1'b0);
      // The analysis channels get plain settings so their level can be checked
      for (int ch = 0; ch < ANALYSIS_CH; ch++) begin
        source.set_modulation(ch, mod_e'(ch));
        source.set_symbol_rate(ch, 1.0e6 + 1.5e6 * ch);
        source.set_noise(ch, 30.0);
        source.set_seed(ch, 1000 + ch);
        source.set_enable(ch, 1'b1);
      end
    end else begin
      setup_analysis();
      if (others != 0) setup_others(64'd99, 1'b1);
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (warmup) @(posedge clk);
    counting <= 1'b1;
    repeat (cycles) @(posedge clk);
    counting <= 1'b0;
    @(posedge clk);
    source.close_logs();

    if (source.errors != 0) fail($sformatf("the source reported %0d errors", source.errors));

    if (scenario == "rate") begin
      real expected;
      expected = real'(cycles) * SAMPLE_KHZ / CLOCK_KHZ;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        real rms;
        if (window_count[ch] < expected - 1.0 || window_count[ch] > expected + 1.0)
          fail($sformatf(
               "channel %0d sent %0d samples in %0d cycles, expected %0.3f",
               ch,
               window_count[ch],
               cycles,
               expected
               ));
        if (min_gap[ch] < 40 || max_gap[ch] > 43)
          fail($sformatf(
               "channel %0d sample spacing %0d to %0d cycles", ch, min_gap[ch], max_gap[ch]));
        if (ch < ANALYSIS_CH) begin
          rms = $sqrt(power_sum[ch] / real'(window_count[ch]));
          if (rms < 0.95 * plain_rms(ch) || rms > 1.05 * plain_rms(ch))
            fail($sformatf("channel %0d RMS %0.1f, expected %0.1f", ch, rms, plain_rms(ch)));
        end
      end
      expected = real'(cycles) * NUM_CH * SAMPLE_KHZ / CLOCK_KHZ;
      if (total < expected - 1.0 || total > expected + 1.0)
        fail($sformatf("%0d transfers in %0d cycles, expected %0.3f", total, cycles, expected));
      $display("rate: %0d transfers in %0d cycles (%0.5f per cycle), channel 0 sent %0d", total,
               cycles, real'(total) / cycles, window_count[0]);
    end

    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL: %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    int limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 400000;
    #(2 * (limit + 20000));
    $fatal(1, "FAIL: watchdog");
  end

endmodule
