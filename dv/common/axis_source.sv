module axis_source
  import sdm_pkg::*;
  import sdm_tb_pkg::*;
  import channel_gen_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    output logic            o_tvalid,
    input  logic            i_tready,
    output logic [    31:0] o_tdata,
    output logic [CH_W-1:0] o_tuser
);

  // CHANNELS
  channel_gen generator[NUM_CH];
  bit enabled[NUM_CH];
  int delivered[NUM_CH];
  int sample_fd[NUM_CH];
  int symbol_fd[NUM_CH];

  string log_prefix;
  bit fill_unused = 1'b0;  // random bits outside I and Q and in idle cycles
  tb_rng junk_rng;
  int errors = 0;
  longint cycle;  // 0 at the first edge out of reset

  // SLOT SCHEDULE
  // The aggregate accumulator hands one slot per overflow to the channels in
  // turn, as a channelizer's commutator would, so every channel gets exactly
  // 1/32 of 448/575 slots per cycle whether or not the others are enabled.
  int slot_phase;
  int slot_channel;

  // TRANSFER ON THE BUS
  longint bus_index;
  int bus_i;
  int bus_q;

  initial begin
    foreach (generator[c]) begin
      generator[c] = new(longint'(c) + 1);
      enabled[c]   = 1'b0;
      delivered[c] = 0;
      sample_fd[c] = 0;
      symbol_fd[c] = 0;
    end
    junk_rng = new(64'hC0FFEE);
    if (!$value$plusargs("source_log=%s", log_prefix)) log_prefix = "";
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= 10) $display("FAIL: axis_source at cycle %0d: %s", cycle, text);
  endfunction

  // LOG FILES
  function automatic void open_logs(int ch);
    string name;
    if (log_prefix == "" || sample_fd[ch] != 0) return;
    name = $sformatf("%s_ch%02d_samples.txt", log_prefix, ch);
    sample_fd[ch] = $fopen(name, "w");
    name = $sformatf("%s_ch%02d_symbols.txt", log_prefix, ch);
    symbol_fd[ch] = $fopen(name, "w");
    if (sample_fd[ch] == 0 || symbol_fd[ch] == 0) begin
      fail($sformatf("cannot open the logs of channel %0d", ch));
      return;
    end
    $fdisplay(sample_fd[ch], "# %s", generator[ch].settings_text());
    $fdisplay(symbol_fd[ch], "# %s", generator[ch].settings_text());
    generator[ch].symbol_fd = symbol_fd[ch];
  endfunction

  // A change after the first sample is logged with the sample it applies from
  function automatic void note_change(int ch);
    if (sample_fd[ch] != 0)
      $fdisplay(
          sample_fd[ch], "# from %0d %s", generator[ch].sample_index, generator[ch].settings_text()
      );
  endfunction

  function automatic void close_logs();
    foreach (sample_fd[c]) begin
      if (generator[c].clipped != 0)
        $display(
            "axis_source: channel %0d clipped %0d samples at 12 bits", c, generator[c].clipped
        );
      if (sample_fd[c] != 0) $fclose(sample_fd[c]);
      if (symbol_fd[c] != 0) $fclose(symbol_fd[c]);
      sample_fd[c] = 0;
      symbol_fd[c] = 0;
      generator[c].symbol_fd = 0;
    end
  endfunction

  // CHANNEL SETTINGS
  task automatic set_enable(int ch, bit on);
    enabled[ch] = on;
  endtask

  task automatic set_seed(int ch, longint unsigned seed);
    generator[ch].seed = seed;
    generator[ch].restart();
    note_change(ch);
  endtask

  task automatic restart_channel(int ch);
    generator[ch].restart();
    note_change(ch);
  endtask

  task automatic set_modulation(int ch, mod_e modulation);
    generator[ch].modulation = modulation;
    note_change(ch);
  endtask

  task automatic set_symbol_rate(int ch, real rate);
    if (rate < 1.0e6 || rate > 7.0e6) fail($sformatf("symbol rate %g outside 1 to 7 Msym/s", rate));
    generator[ch].symbol_rate = rate;
    note_change(ch);
  endtask

  task automatic set_rolloff(int ch, real rolloff);
    if (rolloff < 0.12 || rolloff > 0.25)
      fail($sformatf("roll-off %g outside 0.12 to 0.25", rolloff));
    generator[ch].rolloff = rolloff;
    note_change(ch);
  endtask

  task automatic clear_paths(int ch);
    generator[ch].clear_paths();
    note_change(ch);
  endtask

  task automatic add_path(int ch, real delay, real gain_re, real gain_im);
    if (delay < 0.0) fail("a path delay must not be negative");
    generator[ch].add_path(delay, gain_re, gain_im);
    note_change(ch);
  endtask

  task automatic set_noise(int ch, real esn0_db);
    generator[ch].noise_on = 1'b1;
    generator[ch].esn0_db  = esn0_db;
    note_change(ch);
  endtask

  task automatic set_noise_off(int ch);
    generator[ch].noise_on = 1'b0;
    note_change(ch);
  endtask

  task automatic set_carrier(int ch, real offset_hz);
    generator[ch].carrier_hz = offset_hz;
    note_change(ch);
  endtask

  task automatic set_phase_noise(int ch, real variance_per_symbol);
    generator[ch].phase_noise_var = variance_per_symbol;
    note_change(ch);
  endtask

  task automatic set_drift(int ch, real ppm);
    generator[ch].drift_ppm = ppm;
    note_change(ch);
  endtask

  task automatic add_phase_hit(int ch, int symbol, real degrees);
    generator[ch].add_hit(symbol, degrees);
    note_change(ch);
  endtask

  task automatic add_dropout(int ch, int start, int length, bit zeros);
    generator[ch].add_dropout(start, length, zeros);
    note_change(ch);
  endtask

  task automatic set_level(int ch, real rms);
    generator[ch].level = rms;
    note_change(ch);
  endtask

  task automatic set_fill_unused(bit on);
    fill_unused = on;
  endtask

  // STREAM
  always @(posedge i_clk) begin
    int ch;
    int sample_i;
    int sample_q;
    bit present;
    bit next_valid;
    logic [31:0] word;

    if (!i_rst_n) begin
      o_tvalid <= 1'b0;
      o_tdata  <= '0;
      o_tuser  <= '0;
      slot_phase   = 0;
      slot_channel = 0;
      cycle        = -1;
    end else begin
      cycle++;

      // Transfer of the cycle that ends here
      if (o_tvalid) begin
        if (!i_tready) begin
          fail($sformatf("TREADY low out of reset, sample of channel %0d lost", o_tuser));
        end else begin
          delivered[o_tuser]++;
          if (sample_fd[o_tuser] != 0)
            $fdisplay(sample_fd[o_tuser], "%0d %0d %0d %0d", cycle, bus_index, bus_i, bus_q);
        end
      end

      // Slot of the next cycle
      next_valid = 1'b0;
      ch = slot_channel;
      slot_phase += NUM_CH * SAMPLE_KHZ;
      if (slot_phase >= CLOCK_KHZ) begin
        slot_phase -= CLOCK_KHZ;
        slot_channel = (slot_channel + 1) % NUM_CH;
        if (enabled[ch]) begin
          open_logs(ch);
          bus_index = generator[ch].sample_index;
          generator[ch].next_sample(sample_i, sample_q, present);
          bus_i = sample_i;
          bus_q = sample_q;
          next_valid = present;
        end
      end

      word = fill_unused ? 32'(junk_rng.next()) : '0;
      if (next_valid) begin
        word[ADC_W-1:0]     = ADC_W'(bus_i);
        word[16+ADC_W-1:16] = ADC_W'(bus_q);
      end
      o_tvalid <= next_valid;
      o_tdata  <= word;
      o_tuser  <= next_valid ? CH_W'(ch) : (fill_unused ? CH_W'(junk_rng.next()) : '0);
    end
  end

endmodule
