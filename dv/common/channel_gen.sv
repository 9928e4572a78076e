package channel_gen_pkg;
  import sdm_pkg::*;
  import sdm_tb_pkg::*;

  localparam int PULSE_SPAN = 16;  // symbols either side of the peak
  localparam int PULSE_PHASES = 256;  // table points per symbol

  // Root-raised-cosine, unit energy per symbol, tau in symbols
  function automatic real rrc(real tau, real beta);
    real corner, numerator, denominator;
    if (tau < 1.0e-9 && tau > -1.0e-9) return 1.0 - beta + 4.0 * beta / PI;
    corner = 1.0 / (4.0 * beta);
    if ((tau - corner) < 1.0e-9 && (tau - corner) > -1.0e-9 ||
        (tau + corner) < 1.0e-9 && (tau + corner) > -1.0e-9)
      return beta / $sqrt(
          2.0
      ) * ((1.0 + 2.0 / PI) * $sin(
          PI / (4.0 * beta)
      ) + (1.0 - 2.0 / PI) * $cos(
          PI / (4.0 * beta)
      ));
    numerator   = $sin(PI * tau * (1.0 - beta)) + 4.0 * beta * tau * $cos(PI * tau * (1.0 + beta));
    denominator = PI * tau * (1.0 - (4.0 * beta * tau) * (4.0 * beta * tau));
    return numerator / denominator;
  endfunction

  class channel_gen;
    // SETTINGS
    mod_e modulation = MOD_QAM256;
    real symbol_rate = 5.0e6;
    real rolloff = 0.15;
    real path_delay[$];  // symbols, not negative
    real path_re[$];
    real path_im[$];
    bit noise_on = 1'b0;
    real esn0_db = 40.0;  // against the symbol energy of a unit path
    real carrier_hz = 0.0;
    real phase_noise_var = 0.0;  // rad^2 per symbol
    real drift_ppm = 0.0;
    real level = 400.0;  // RMS of a unit path in input LSBs
    int hit_symbol[$];
    real hit_radians[$];
    int drop_start[$];
    int drop_length[$];
    bit drop_zeros[$];
    longint unsigned seed;

    // STATE
    longint sample_index;
    tb_rng symbol_rng;
    tb_rng noise_rng;
    tb_rng phase_rng;
    int symbol_i[$];
    int symbol_q[$];
    longint symbol_base;  // index of symbol_i[0]
    real walk_phase;
    real pulse_table[];
    real table_rolloff;
    int symbol_fd;
    int clipped;
    real energy;
    mod_e energy_modulation;

    function new(longint unsigned channel_seed);
      seed = channel_seed;
      symbol_rng = new(seed);
      noise_rng = new(seed ^ 64'h5A5A_0000_0000_0001);
      phase_rng = new(seed ^ 64'hA5A5_0000_0000_0002);
      path_delay.push_back(0.0);
      path_re.push_back(1.0);
      path_im.push_back(0.0);
      table_rolloff = -1.0;
      energy_modulation = modulation;
      energy = symbol_energy(modulation);
      symbol_fd = 0;
      restart();
    endfunction

    // Back to sample 0 with the generators at their seed
    function void restart();
      symbol_rng.reseed(seed);
      noise_rng.reseed(seed ^ 64'h5A5A_0000_0000_0001);
      phase_rng.reseed(seed ^ 64'hA5A5_0000_0000_0002);
      sample_index = 0;
      symbol_i.delete();
      symbol_q.delete();
      symbol_base = 0;
      walk_phase = 0.0;
      clipped = 0;
    endfunction

    function void clear_paths();
      path_delay.delete();
      path_re.delete();
      path_im.delete();
    endfunction

    function void add_path(real delay, real gain_re, real gain_im);
      path_delay.push_back(delay);
      path_re.push_back(gain_re);
      path_im.push_back(gain_im);
    endfunction

    function void add_hit(int symbol, real degrees);
      hit_symbol.push_back(symbol);
      hit_radians.push_back(degrees * PI / 180.0);
    endfunction

    function void add_dropout(int start, int length, bit zeros);
      drop_start.push_back(start);
      drop_length.push_back(length);
      drop_zeros.push_back(zeros);
    endfunction

    function string settings_text();
      string text;
      text = $sformatf(
          "mod %0d symbol_rate %0.3f rolloff %0.4f noise %0d esn0 %0.3f carrier %0.3f phase_noise %g drift %0.4f level %0.3f seed %0d",
          int'(modulation),
          symbol_rate,
          rolloff,
          noise_on,
          esn0_db,
          carrier_hz,
          phase_noise_var,
          drift_ppm,
          level,
          seed
      );
      foreach (path_delay[m])
      text = {text, $sformatf(" path %0.6f %0.6f %0.6f", path_delay[m], path_re[m], path_im[m])};
      foreach (hit_symbol[h])
      text = {text, $sformatf(" hit %0d %0.6f", hit_symbol[h], hit_radians[h])};
      foreach (drop_start[d])
      text = {
        text, $sformatf(" dropout %0d %0d %0d", drop_start[d], drop_length[d], drop_zeros[d])
      };
      return text;
    endfunction

    // PULSE TABLE
    function void build_table();
      int points;
      points = 2 * PULSE_SPAN * PULSE_PHASES + 2;
      pulse_table = new[points];
      for (int j = 0; j < points; j++)
      pulse_table[j] = rrc(real'(j) / PULSE_PHASES - PULSE_SPAN, rolloff);
      table_rolloff = rolloff;
    endfunction

    // Linear interpolation between table points. The error is below -90 dB.
    function real pulse(real tau);
      real position, fraction;
      int index;
      if (tau <= -PULSE_SPAN || tau >= PULSE_SPAN) return 0.0;
      position = (tau + PULSE_SPAN) * PULSE_PHASES;
      index = int'($floor(position));
      fraction = position - real'(index);
      return pulse_table[index] * (1.0 - fraction) + pulse_table[index+1] * fraction;
    endfunction

    // SYMBOLS
    // Symbols are drawn in order as the pulse reaches them and logged as drawn.
    // The transmitter starts at symbol 0, so earlier symbols are zero.
    function void symbol_at(longint k, output int level_i, output int level_q);
      int draw_i, draw_q;
      if (k < 0) begin
        level_i = 0;
        level_q = 0;
        return;
      end
      while (symbol_base + symbol_i.size() <= k) begin
        draw_symbol(symbol_rng, modulation, draw_i, draw_q);
        if (symbol_fd != 0)
          $fdisplay(symbol_fd, "%0d %0d %0d", symbol_base + symbol_i.size(), draw_i, draw_q);
        symbol_i.push_back(draw_i);
        symbol_q.push_back(draw_q);
      end
      level_i = symbol_i[k-symbol_base];
      level_q = symbol_q[k-symbol_base];
    endfunction

    function void drop_symbols_before(longint k);
      while (symbol_i.size() > 0 && symbol_base < k) begin
        void'(symbol_i.pop_front());
        void'(symbol_q.pop_front());
        symbol_base++;
      end
    endfunction

    // SAMPLES
    // One sample of the channel at its next sample instant. present is 0 in
    // a dropout without samples.
    function void next_sample(output int sample_i, output int sample_q, output bit present);
      real t, center, tau, scale, sigma, phase, turns, wrapped;
      real sum_re, sum_im, path_sum_re, path_sum_im, out_re, out_im, rot_cos, rot_sin;
      longint first_k, last_k, oldest;
      int level_i, level_q;
      bit zeros;

      if (table_rolloff != rolloff) build_table();
      if (energy_modulation != modulation) begin
        energy = symbol_energy(modulation);
        energy_modulation = modulation;
      end
      t = real'(sample_index) * symbol_rate * (1.0 + drift_ppm * 1.0e-6) / SAMPLE_RATE;
      sample_index++;

      // Phase noise walks on every sample, dropouts included
      if (phase_noise_var > 0.0)
        walk_phase += $sqrt(phase_noise_var * symbol_rate / SAMPLE_RATE) * phase_rng.gaussian();

      // Dropouts
      present = 1'b1;
      zeros   = 1'b0;
      foreach (drop_start[d]) begin
        if (t >= real'(drop_start[d]) && t < real'(drop_start[d] + drop_length[d])) begin
          present = drop_zeros[d];
          zeros   = 1'b1;
        end
      end

      // Multipath sum of shaped symbols
      sum_re = 0.0;
      sum_im = 0.0;
      oldest = longint'($floor(t)) + PULSE_SPAN;
      foreach (path_delay[m]) begin
        center  = t - path_delay[m];
        first_k = longint'($floor(center)) - PULSE_SPAN + 1;
        last_k  = longint'($floor(center)) + PULSE_SPAN;
        if (first_k < oldest) oldest = first_k;
        path_sum_re = 0.0;
        path_sum_im = 0.0;
        for (longint k = first_k; k <= last_k; k++) begin
          symbol_at(k, level_i, level_q);
          tau = center - real'(k);
          path_sum_re += real'(level_i) * pulse(tau);
          path_sum_im += real'(level_q) * pulse(tau);
        end
        sum_re += path_re[m] * path_sum_re - path_im[m] * path_sum_im;
        sum_im += path_re[m] * path_sum_im + path_im[m] * path_sum_re;
      end
      drop_symbols_before(oldest - 1);

      // Carrier offset, phase noise and hits
      turns   = carrier_hz * real'(sample_index - 1) / SAMPLE_RATE;
      wrapped = turns - $floor(turns);
      phase   = 2.0 * PI * wrapped + walk_phase;
      foreach (hit_symbol[h]) if (t >= real'(hit_symbol[h])) phase += hit_radians[h];
      rot_cos = $cos(phase);
      rot_sin = $sin(phase);
      out_re  = sum_re * rot_cos - sum_im * rot_sin;
      out_im  = sum_re * rot_sin + sum_im * rot_cos;

      // Noise at Es/N0 over the sample bandwidth
      if (noise_on) begin
        sigma = $sqrt(energy * SAMPLE_RATE / symbol_rate / (10.0 ** (esn0_db / 10.0)) / 2.0);
        out_re += sigma * noise_rng.gaussian();
        out_im += sigma * noise_rng.gaussian();
      end

      // Level and 12-bit rounding
      scale = level / $sqrt(energy);
      sample_i = quantize(out_re * scale);
      sample_q = quantize(out_im * scale);
      if (zeros) begin
        sample_i = 0;
        sample_q = 0;
      end
    endfunction

    function int quantize(real value);
      longint rounded;
      rounded = longint'($floor(value + 0.5));
      if (rounded > 2047 || rounded < -2048) clipped++;
      return saturate(rounded, ADC_W);
    endfunction
  endclass

endpackage
