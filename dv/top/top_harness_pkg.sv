package top_harness_pkg;
  import sdm_pkg::*;
  import sdm_regs_pkg::*;
  import sdm_tb_pkg::*;

  localparam real TURN = 4294967296.0;  // carrier units per turn
  localparam real NOMINAL_LEVEL = 400.0;  // source RMS of a unit path, input LSBs
  localparam int STATUS_WORDS = 12;

  // CHANNEL CONFIGURATION
  // Register fields in engineering units. The words follow from the rate
  // and the modulation as the register map describes.
  typedef struct {
    bit enable;
    mod_e modulation;
    real symbol_rate;
    int profile;
    det_e acq_det;
    bit scurve;
    int scurve_det;
    int tau_acq;  // UQ6.10, 0 for the modulation's default
    int tau_narrow;
    logic [31:0] ring_w;
    real mer_lock_db;
    real mer_loss_db;
    int dwell;
    int settle;
    int timeout;  // first attempt, symbols
    int doublings;
    int attempts;  // failed attempts before a full restart
    real freq_step_hz;
    real freq_window_hz;
    real freq_limit_hz;
    int scurve_phase;
    int los_power;
    int los_timeout;  // 64-cycle units
    int occ_radius;  // UQ3.5 level spacings
    int occ_needed;  // UQ0.8
  } channel_cfg_t;

  // Settings of the stream the source sends on one channel
  typedef struct {
    longint unsigned seed;
    real esn0_db;
    real offset_hz;
    real drift_ppm;
    real rolloff;
  } stream_cfg_t;

  // STATUS OF ONE CHANNEL
  typedef struct {
    logic [31:0] word[STATUS_WORDS];
    logic [31:0] sticky;
  } channel_status_t;

  // WORD ARITHMETIC
  function automatic rate_plan_e rate_plan(real symbol_rate);
    if (symbol_rate > 3.5e6) return RATE_UP2;
    if (symbol_rate >= 1.75e6) return RATE_BYPASS;
    return RATE_DOWN2;
  endfunction

  function automatic logic [31:0] nco_inc(real symbol_rate);
    real samples_per_quarter;
    case (rate_plan(
        symbol_rate
    ))
      RATE_UP2: samples_per_quarter = 2.0 * SAMPLE_RATE / (4.0 * symbol_rate);
      RATE_BYPASS: samples_per_quarter = SAMPLE_RATE / (4.0 * symbol_rate);
      default: samples_per_quarter = SAMPLE_RATE / (8.0 * symbol_rate);
    endcase
    return 32'(longint'($floor(268435456.0 * samples_per_quarter + 0.5)));
  endfunction

  function automatic logic [31:0] carrier_units(real hz, real symbol_rate);
    return 32'(longint'($floor(TURN * hz / symbol_rate + 0.5)));
  endfunction

  // FREQ_LIMIT is in units of the input rate over 2^18, 16 bits
  function automatic logic [31:0] input_units(real hz);
    longint units;
    units = longint'($floor(262144.0 * hz / SAMPLE_RATE + 0.5));
    return 32'(units > 65535 ? 65535 : units);
  endfunction

  function automatic real carrier_hz(logic [31:0] value, real symbol_rate);
    return real'($signed(value)) * symbol_rate / TURN;
  endfunction

  function automatic logic [15:0] decibels(real db);
    return 16'(int'($floor(db * 256.0 + 0.5)));
  endfunction

  function automatic real mer_db(logic [31:0] value);
    return real'(value[15:0]) / 256.0;
  endfunction

  // RECOMMENDED SETTINGS
  function automatic int bits_per_symbol(mod_e modulation);
    return modulation == MOD_QPSK ? 2 : int'(modulation) + 3;
  endfunction

  function automatic real recommended_mer_lock(mod_e modulation);
    return 25.0 - 3.0 * real'(8 - bits_per_symbol(modulation));
  endfunction

  // LOS.POWER is 1/512 of the block power of a nominal-level channel. The
  // block power is the mean of I^2 + Q^2 shifted right by 8, and it never
  // drops to 0, which would turn LOS by power off.
  function automatic int recommended_los_power();
    int power;
    power = int'($floor(NOMINAL_LEVEL * NOMINAL_LEVEL / 256.0 / 512.0 + 0.5));
    return power < 1 ? 1 : power;
  endfunction

  function automatic channel_cfg_t recommended_cfg(mod_e modulation, real symbol_rate,
                                                   det_e acq_det = DET_PD);
    channel_cfg_t cfg;
    cfg.enable         = 1'b1;
    cfg.modulation     = modulation;
    cfg.symbol_rate    = symbol_rate;
    cfg.profile        = acq_det == DET_CPD ? 1 : 0;
    cfg.acq_det        = acq_det;
    cfg.scurve         = 1'b0;
    cfg.scurve_det     = 0;
    cfg.tau_acq        = 0;
    cfg.tau_narrow     = 0;
    cfg.ring_w         = '0;
    cfg.mer_lock_db    = recommended_mer_lock(modulation);
    cfg.mer_loss_db    = cfg.mer_lock_db - 3.0;
    cfg.dwell          = 1024;
    cfg.settle         = 4096;
    cfg.timeout        = 40000;
    cfg.doublings      = 2;
    cfg.attempts       = 9;
    cfg.freq_step_hz   = symbol_rate / 64.0;
    cfg.freq_window_hz = symbol_rate / 32.0;
    cfg.freq_limit_hz  = 350.0e3;
    cfg.scurve_phase   = 0;
    cfg.los_power      = recommended_los_power();
    cfg.los_timeout    = 16;
    cfg.occ_radius     = 16;
    cfg.occ_needed     = 0;
    return cfg;
  endfunction

  function automatic stream_cfg_t default_stream(longint unsigned seed);
    stream_cfg_t stream;
    stream.seed      = seed;
    stream.esn0_db   = 30.0;
    stream.offset_hz = 0.0;
    stream.drift_ppm = 0.0;
    stream.rolloff   = 0.15;
    return stream;
  endfunction

  // Pending words of a configuration, indexed by offset / 4
  function automatic void channel_words(channel_cfg_t cfg, output logic [31:0] words[13]);
    foreach (words[n]) words[n] = '0;
    words[CFG_CFG/4] = (32'(cfg.enable) << CFG_ENABLE_BIT) | (32'(cfg.modulation) << CFG_MOD_LSB)
        | (32'(rate_plan(cfg.symbol_rate)) << CFG_RATE_PLAN_LSB) |
        (32'(cfg.profile & 3) << CFG_PROFILE_LSB) | (32'(cfg.acq_det) << CFG_ACQ_DET_LSB) |
        (32'(cfg.scurve) << CFG_SCURVE_BIT) | (32'(cfg.scurve_det & 3) << CFG_SCURVE_DET_LSB);
    words[CFG_NCO_INC/4] = nco_inc(cfg.symbol_rate);
    words[CFG_TAU/4] = {16'(cfg.tau_narrow), 16'(cfg.tau_acq)};
    words[CFG_RING_W/4] = cfg.ring_w;
    words[CFG_MER_THR/4] = {decibels(cfg.mer_loss_db), decibels(cfg.mer_lock_db)};
    words[CFG_DWELL/4] = {16'(cfg.settle), 16'(cfg.dwell)};
    words[CFG_TIMEOUT/4] = {4'(cfg.attempts), 4'(cfg.doublings), 4'd0, 20'(cfg.timeout)};
    words[CFG_FREQ_STEP/4] = carrier_units(cfg.freq_step_hz, cfg.symbol_rate);
    words[CFG_FREQ_WINDOW/4] = carrier_units(cfg.freq_window_hz, cfg.symbol_rate);
    words[CFG_FREQ_LIMIT/4] = input_units(cfg.freq_limit_hz);
    words[CFG_SCURVE_PHASE/4] = 32'(cfg.scurve_phase & 16'hFFFF);
    words[CFG_LOS/4] = {16'(cfg.los_timeout), 16'(cfg.los_power)};
    words[CFG_OCC/4] = {16'd0, 8'(cfg.occ_needed), 8'(cfg.occ_radius)};
  endfunction

  function automatic string state_name(logic [2:0] code);
    case (code)
      3'd0: return "INIT";
      3'd1: return "SETTLE";
      3'd2: return "ACQ";
      3'd3: return "NARROW";
      3'd4: return "TRACK";
      3'd5: return "HOLD";
      3'd6: return "RESTART";
      default: return "INIT(7)";
    endcase
  endfunction

  // SYMBOL GEOMETRY
  // Counter-clockwise by quarter turns
  function automatic void rotate(int level_i, int level_q, int quarters, output int out_i,
                                 output int out_q);
    case (quarters & 3)
      0: begin
        out_i = level_i;
        out_q = level_q;
      end
      1: begin
        out_i = -level_q;
        out_q = level_i;
      end
      2: begin
        out_i = -level_i;
        out_q = -level_q;
      end
      default: begin
        out_i = level_q;
        out_q = -level_i;
      end
    endcase
  endfunction

  function automatic bit neighbour(int a_i, int a_q, int b_i, int b_q);
    return a_i - b_i <= 2 && b_i - a_i <= 2 && a_q - b_q <= 2 && b_q - a_q <= 2;
  endfunction

  // SYMBOL ERROR RATE IN AWGN
  // A decision check allows the wrong valid records that noise gives at the
  // channel's programmed Es/N0 less the tracking loss, up to the Poisson
  // quantile of that mean at ALLOWANCE_TAIL. The measured error never enters.
  localparam real IMPLEMENTATION_LOSS_DB = 1.0;
  localparam real ALLOWANCE_TAIL = 1.0e-6;
  localparam real NOISE_FREE_DB = 300.0;  // Es/N0 of a channel sent without noise
  localparam int SIMPSON_STEPS = 400;  // even
  localparam real FAR_BOUND = 1.0e9;  // open end of an outer decision interval

  // Chebyshev fit of Numerical Recipes (erfcc), fractional error below 1.2e-7
  function automatic real erfc(real x);
    real z, t, value;
    z = x < 0.0 ? -x : x;
    t = 1.0 / (1.0 + 0.5 * z);
    value = t * $exp(-z * z - 1.26551223 + t * (1.00002368 + t * (0.37409196 + t * (0.09678418 + t * (
        -0.18628806 + t * (0.27886807 + t * (-1.13520398 + t * (1.48851587 + t * (
        -0.82215223 + t * 0.17087277)))))))));
    return x < 0.0 ? 2.0 - value : value;
  endfunction

  // Probability that a unit normal variable exceeds x
  function automatic real normal_tail(real x);
    return 0.5 * erfc(x / $sqrt(2.0));
  endfunction

  // Decision interval of a level on the full square grid, in level units
  function automatic void level_interval(int level, int outer, output real low, output real high);
    low  = level == -outer ? -FAR_BOUND : real'(level - 1);
    high = level == outer ? FAR_BOUND : real'(level + 1);
  endfunction

  // Probability that noise of deviation sigma about center leaves the interval
  function automatic real outside(real low, real high, real center, real sigma);
    return normal_tail((center - low) / sigma) + normal_tail((high - center) / sigma);
  endfunction

  // Probability of u in (u_low, u_high), v in (v_low, v_high) and u < v, for
  // noise of deviation sigma about (u_center, v_center). Simpson's rule runs
  // over v, with the kink at v = u_high as a node.
  function automatic real below_diagonal(real u_low, real u_high, real v_low, real v_high,
                                         real u_center, real v_center, real sigma);
    real first, last, width, v, weight, across, piece_sum, total;
    real node[3];
    first = v_low > u_low ? v_low : u_low;
    if (first < v_center - 12.0 * sigma) first = v_center - 12.0 * sigma;
    last = v_high < v_center + 12.0 * sigma ? v_high : v_center + 12.0 * sigma;
    if (last <= first) return 0.0;
    node[0] = first;
    node[1] = u_high > first && u_high < last ? u_high : first;
    node[2] = last;
    total   = 0.0;
    for (int piece = 0; piece < 2; piece++) begin
      width = (node[piece+1] - node[piece]) / real'(SIMPSON_STEPS);
      if (width <= 0.0) continue;
      piece_sum = 0.0;
      for (int n = 0; n <= SIMPSON_STEPS; n++) begin
        v = node[piece] + width * real'(n);
        weight = n == 0 || n == SIMPSON_STEPS ? 1.0 : (n % 2 == 1 ? 4.0 : 2.0);
        across = normal_tail((u_low - u_center) / sigma) -
            normal_tail(((v < u_high ? v : u_high) - u_center) / sigma);
        if (across > 0.0) piece_sum += weight * across * $exp(-0.5 * ((v - v_center) / sigma) ** 2);
      end
      total += piece_sum * width / 3.0;
    end
    return total / (sigma * $sqrt(2.0 * PI));
  endfunction

  // Error probability of one point under minimum-distance decisions. On a
  // cross constellation a removed corner cell goes to the point that moves
  // I when |I| < |Q| and to the one that moves Q otherwise.
  function automatic real point_error(mod_e modulation, int level_i, int level_q, real sigma);
    int outer, limit, i, q;
    real i_low, i_high, q_low, q_high, low, high, miss_i, miss_q, error;
    outer = levels_per_axis(modulation) - 1;
    limit = corner_limit(modulation);
    i = level_i < 0 ? -level_i : level_i;
    q = level_q < 0 ? -level_q : level_q;
    level_interval(i, outer, i_low, i_high);
    level_interval(q, outer, q_low, q_high);
    miss_i = outside(i_low, i_high, real'(i), sigma);
    miss_q = outside(q_low, q_high, real'(q), sigma);
    error  = miss_i + miss_q - miss_i * miss_q;

    // Shares of the removed corner cells
    if (limit < outer) begin
      for (int a = limit + 2; a <= outer; a += 2) begin
        level_interval(a, outer, low, high);
        if (i == limit && q > limit)
          error -= below_diagonal(low, high, q_low, q_high, real'(i), real'(q), sigma);
        if (q == limit && i > limit)
          error -= below_diagonal(low, high, i_low, i_high, real'(q), real'(i), sigma);
      end
    end
    return error;
  endfunction

  function automatic real noise_sigma(mod_e modulation, real esn0_db);
    return $sqrt(symbol_energy(modulation) / (10.0 ** (esn0_db / 10.0)) / 2.0);
  endfunction

  // Symbol error rate of equiprobable points in AWGN at Es/N0
  function automatic real symbol_error_rate(mod_e modulation, real esn0_db);
    int outer, count;
    real sigma, total;
    outer = levels_per_axis(modulation) - 1;
    sigma = noise_sigma(modulation, esn0_db);
    total = 0.0;
    count = 0;
    for (int i = -outer; i <= outer; i += 2) begin
      for (int q = -outer; q <= outer; q += 2) begin
        if (!on_constellation(modulation, i, q)) continue;
        total += point_error(modulation, i, q, sigma);
        count++;
      end
    end
    return total / real'(count);
  endfunction

  // Smallest k with P(X > k) at most tail, X of Poisson law with the mean
  function automatic longint poisson_quantile(real mean, real tail);
    real log_mean, log_mass, below;
    if (mean <= 0.0) return 0;
    log_mean = $ln(mean);
    log_mass = -mean;
    below = 0.0;
    for (longint k = 0; k < longint'(mean * 10.0) + 1000; k++) begin
      if (k > 0) log_mass += log_mean - $ln(real'(k));
      below += $exp(log_mass);
      if (1.0 - below <= tail) return k;
    end
    return longint'(mean * 10.0) + 1000;
  endfunction

  // Mean wrong decisions over the checked records at the tracking loss, and
  // the count allowed
  function automatic real expected_wrong(mod_e modulation, real esn0_db, longint checked);
    return real'(checked) * symbol_error_rate(modulation, esn0_db - IMPLEMENTATION_LOSS_DB);
  endfunction

  function automatic longint wrong_allowance(mod_e modulation, real esn0_db, longint checked);
    return poisson_quantile(expected_wrong(modulation, esn0_db, checked), ALLOWANCE_TAIL);
  endfunction

  // IDEAL RECEIVER OF THE SENT CHANNEL
  // An echo changes the SNR that any receiver can reach, so the allowance
  // takes the SNR of the unconstrained MMSE-DFE of the programmed paths. The
  // folded spectrum is that of the source's root-raised-cosine pulse through
  // the paths, with every path at its programmed delay and gain.
  localparam int FOLD_STEPS = 2048;  // midpoint nodes over one symbol-rate period

  // Raised-cosine power at f symbol rates, 1 in the passband
  function automatic real pulse_power(real f, real rolloff);
    real x, corner;
    x = f < 0.0 ? -f : f;
    corner = (1.0 - rolloff) / 2.0;
    if (x <= corner) return 1.0;
    if (x >= (1.0 + rolloff) / 2.0) return 0.0;
    return 0.5 * (1.0 + $cos(PI / rolloff * (x - corner)));
  endfunction

  function automatic real path_power(real f, real delay[$], real gain_re[$], real gain_im[$]);
    real sum_re, sum_im, angle;
    sum_re = 0.0;
    sum_im = 0.0;
    foreach (delay[m]) begin
      angle = -2.0 * PI * f * delay[m];
      sum_re += gain_re[m] * $cos(angle) - gain_im[m] * $sin(angle);
      sum_im += gain_re[m] * $sin(angle) + gain_im[m] * $cos(angle);
    end
    return sum_re * sum_re + sum_im * sum_im;
  endfunction

  // exp(mean of ln(1 + Es/N0 S(f)) over one period) - 1, in dB. A lone unit
  // path returns the programmed value exactly, so a channel without an echo
  // keeps its allowance to the last bit.
  function automatic real ideal_esn0_db(real esn0_db, real rolloff, real delay[$], real gain_re[$],
                                        real gain_im[$]);
    real snr, f, fold, total;
    int live, unit;
    if (esn0_db >= NOISE_FREE_DB) return esn0_db;
    live = 0;
    unit = 0;
    foreach (delay[m]) begin
      if (gain_re[m] == 0.0 && gain_im[m] == 0.0) continue;
      live++;
      if (delay[m] == 0.0 && gain_re[m] == 1.0 && gain_im[m] == 0.0) unit++;
    end
    if (live == 1 && unit == 1) return esn0_db;

    snr   = 10.0 ** (esn0_db / 10.0);
    total = 0.0;
    for (int n = 0; n < FOLD_STEPS; n++) begin
      f = -0.5 + (real'(n) + 0.5) / real'(FOLD_STEPS);
      fold = 0.0;
      for (int image = -1; image <= 1; image++)
        fold += pulse_power(f + real'(image), rolloff) *
            path_power(f + real'(image), delay, gain_re, gain_im);
      total += $ln(1.0 + snr * fold);
    end
    return 10.0 * $log10($exp(total / real'(FOLD_STEPS)) - 1.0);
  endfunction

  // Error power and record counts over a window of a channel's records
  class record_window;
    longint first;  // -1 until the window is placed
    longint length;
    longint valid;
    longint invalid;
    longint checked;
    longint wrong;  // wrong decisions, and valid records of a run that fits no alignment
    real error;
    real decision_error;  // the record's own error field

    function new();
      first = -1;
      length = 0;
      valid = 0;
      invalid = 0;
      checked = 0;
      wrong = 0;
      error = 0.0;
      decision_error = 0.0;
    endfunction

    function void place(longint start, longint count);
      first  = start;
      length = count;
    endfunction

    function bit holds(longint index);
      return first >= 0 && index >= first && index < first + length;
    endfunction

    function bit done(longint records);
      return first >= 0 && records >= first + length;
    endfunction

    // MER against the transmitted symbols, and from the error fields
    function real mer(mod_e modulation);
      return 10.0 * $log10(symbol_energy(modulation) * real'(LEVEL_STEP) ** 2 * real'(valid) / error);
    endfunction

    function real decision_mer(mod_e modulation);
      return 10.0 * $log10(
          symbol_energy(modulation) * real'(LEVEL_STEP) ** 2 * real'(valid) / decision_error);
    endfunction
  endclass

  // DECISIONS AGAINST THE TRANSMITTED SYMBOLS
  // One per channel, fed with the channel's records in the order they leave.
  // Record r carries symbol r + delay. The delay and the lock's quarter-turn
  // rotation are searched on the first valid records of every run of valid
  // records, so a new lock may bring a new rotation. The transmitted symbols
  // are drawn again from the stream seed in the source's order.
  class decision_check;
    localparam int SEARCH = 256;  // valid records that fix a run's alignment
    localparam int NEAR_SPAN = 16;  // delay search around the last alignment
    localparam int SHORTEST = 64;  // fewest valid records that can fix an alignment

    int ch;
    mod_e modulation;
    real esn0_db;  // programmed, NOISE_FREE_DB without noise
    tb_rng rng;
    int sent_i[$];
    int sent_q[$];
    longint sent_base;
    longint delay_low;
    longint delay_high;

    // Alignment
    bit aligned;
    longint delay;
    int quarters;
    record_t pending[$];
    longint pending_index[$];
    bit in_run;
    bit run_fitted;

    // Counts
    longint records;
    longint valid;
    longint checked;
    longint wrong;
    longint far;
    longint unchecked;
    int runs;
    int delay_changes;
    int unaligned_runs;
    longint first_valid;
    string problems[$];

    // Error power over windows of records
    longint window_auto;  // window length that starts at the first valid record
    record_window window;
    record_window late;  // a second window, placed by the test
    real total_error;  // every checked record against its rotated symbol

    // Channel as sent, from the first symbol sent under each setting
    typedef struct {
      longint symbol;
      real programmed_db;
      real ideal_db;
      real rate;  // symbol error rate at the ideal Es/N0 less the loss, -1 until needed
      longint checked;
    } regime_t;
    regime_t regime[$];

    function new(int channel, mod_e channel_modulation, real channel_esn0_db, longint unsigned seed,
                 longint symbols_before_add);
      ch = channel;
      modulation = channel_modulation;
      esn0_db = channel_esn0_db;
      rng = new(seed);
      sent_base = 0;
      delay_low = symbols_before_add - 64;
      delay_high = symbols_before_add + 512;
      aligned = 1'b0;
      in_run = 1'b0;
      run_fitted = 1'b0;
      records = 0;
      valid = 0;
      checked = 0;
      wrong = 0;
      far = 0;
      unchecked = 0;
      runs = 0;
      delay_changes = 0;
      unaligned_runs = 0;
      first_valid = -1;
      window_auto = 0;
      window = new();
      late = new();
      total_error = 0.0;
      set_channel(-longint'(1) << 62, channel_esn0_db, channel_esn0_db);
    endfunction

    // A setting that starts at or before the last one replaces it, as after
    // a restart of the source
    function void set_channel(longint first_symbol, real programmed_db, real ideal_db);
      regime_t setting;
      while (regime.size() > 0 && regime[$].symbol >= first_symbol) void'(regime.pop_back());
      setting.symbol = first_symbol;
      setting.programmed_db = programmed_db;
      setting.ideal_db = ideal_db;
      setting.rate = -1.0;
      setting.checked = 0;
      regime.push_back(setting);
    endfunction

    // Setting in force when symbol k was sent
    function int regime_of(longint k);
      int low, high, middle;
      low  = 0;
      high = regime.size() - 1;
      while (low < high) begin
        middle = (low + high + 1) / 2;
        if (regime[middle].symbol <= k) low = middle;
        else high = middle - 1;
      end
      return low;
    endfunction

    // Symbol error rate that the ideal receiver less the tracking loss
    // gives on symbol k
    function real wrong_rate(longint k);
      int n;
      n = regime_of(k);
      if (regime[n].rate < 0.0)
        regime[n].rate = symbol_error_rate(modulation, regime[n].ideal_db - IMPLEMENTATION_LOSS_DB);
      return regime[n].rate;
    endfunction

    function void note(string text);
      if (problems.size() < 20) problems.push_back($sformatf("channel %0d: %s", ch, text));
    endfunction

    function void sent(longint k, output int level_i, output int level_q);
      int draw_i, draw_q;
      level_i = 0;
      level_q = 0;
      if (k < sent_base) return;
      while (sent_base + sent_i.size() <= k) begin
        draw_symbol(rng, modulation, draw_i, draw_q);
        sent_i.push_back(draw_i);
        sent_q.push_back(draw_q);
      end
      level_i = sent_i[k-sent_base];
      level_q = sent_q[k-sent_base];
    endfunction

    // Symbols older than the lowest delay still searched are dropped
    function void trim(longint oldest);
      while (sent_i.size() > 0 && sent_base < oldest) begin
        void'(sent_i.pop_front());
        void'(sent_q.pop_front());
        sent_base++;
      end
    endfunction

    function bit window_done();
      return window.done(records);
    endfunction

    function int hits_at(longint try_delay, int try_quarters);
      int hits, level_i, level_q, want_i, want_q;
      hits = 0;
      foreach (pending[n]) begin
        sent(pending_index[n] + try_delay, level_i, level_q);
        rotate(level_i, level_q, try_quarters, want_i, want_q);
        if (want_i == pending[n].dec_i && want_q == pending[n].dec_q) hits++;
      end
      return hits;
    endfunction

    // Best delay and rotation over a range, and the hits of the runner-up
    function void search(longint low, longint high, output longint best_delay,
                         output int best_quarters, output int best_hits, output int second_hits);
      int hits;
      best_hits = -1;
      second_hits = -1;
      best_delay = low;
      best_quarters = 0;
      for (longint d = low; d <= high; d++) begin
        for (int r = 0; r < 4; r++) begin
          hits = hits_at(d, r);
          if (hits > best_hits) begin
            second_hits = best_hits;
            best_hits = hits;
            best_delay = d;
            best_quarters = r;
          end else if (hits > second_hits) begin
            second_hits = hits;
          end
        end
      end
    endfunction

    // A wrong delay still matches one symbol in M by chance. For QPSK to
    // 32-QAM that count comes near a tenth of the records, so the runner-up
    // may also reach eight standard deviations above it.
    function bit clear_fit(int best_hits, int second_hits, int searched);
      real chance, limit;
      chance = real'(searched) / real'(1 << bits_per_symbol(modulation));
      limit  = chance + 8.0 * $sqrt(chance);
      if (limit < real'(searched / 10)) limit = real'(searched / 10);
      return best_hits >= searched / 2 && real'(second_hits) <= limit;
    endfunction

    // Alignment of a run from its first valid records
    function void align();
      longint best_delay;
      int best_quarters, best_hits, second_hits, searched;
      bit found;
      searched = pending.size();
      found = 1'b0;
      if (searched == 0) return;
      if (aligned) begin
        search(delay - NEAR_SPAN, delay + NEAR_SPAN, best_delay, best_quarters, best_hits,
               second_hits);
        found = clear_fit(best_hits, second_hits, searched);
      end
      if (!found && aligned && searched < SHORTEST) begin
        found = 1'b1;
        best_delay = delay;
        best_quarters = quarters;
      end
      if (!found) begin
        search(delay_low, delay_high, best_delay, best_quarters, best_hits, second_hits);
        found = clear_fit(best_hits, second_hits, searched);
      end
      runs++;
      run_fitted = found;
      if (!found) begin
        unaligned_runs++;
        note($sformatf(
             "no delay and rotation fit the %0d valid records from record %0d (best %0d, next %0d)",
             searched,
             pending_index[0],
             best_hits,
             second_hits
             ));
      end else begin
        if (aligned && best_delay != delay) begin
          delay_changes++;
          note($sformatf(
               "record %0d: delay changes from %0d to %0d", pending_index[0], delay, best_delay));
        end
        aligned  = 1'b1;
        delay    = best_delay;
        quarters = best_quarters;
      end
      foreach (pending[n]) judge(pending[n], pending_index[n], found);
      pending.delete();
      pending_index.delete();
      if (aligned) trim(delay - NEAR_SPAN - 1);
    endfunction

    function void judge(record_t record, longint index, bit fitted);
      int level_i, level_q, want_i, want_q;
      bit in_window, in_late;
      real error;
      in_window = window.holds(index);
      in_late = late.holds(index);
      if (!fitted) begin
        if (in_window) window.wrong++;
        if (in_late) late.wrong++;
        return;
      end
      checked++;
      regime[regime_of(index + delay)].checked++;
      if (in_window) window.checked++;
      if (in_late) late.checked++;
      sent(index + delay, level_i, level_q);
      rotate(level_i, level_q, quarters, want_i, want_q);
      if (want_i != record.dec_i || want_q != record.dec_q) begin
        wrong++;
        if (in_window) window.wrong++;
        if (in_late) late.wrong++;
        $display(
            "wrong valid record: channel %0d record %0d symbol %0d expected %0d %0d seen %0d %0d",
            ch, index, index + delay, want_i, want_q, record.dec_i, record.dec_q);
        if (!neighbour(want_i, want_q, record.dec_i, record.dec_q)) begin
          far++;
          note($sformatf(
               "record %0d: decision %0d %0d, sent %0d %0d rotated",
               index,
               record.dec_i,
               record.dec_q,
               want_i,
               want_q
               ));
        end
      end
      error = real'(record.eq_i - want_i * LEVEL_STEP) ** 2 +
          real'(record.eq_q - want_q * LEVEL_STEP) ** 2;
      total_error += error;
      if (in_window) begin
        window.error += error;
        window.decision_error += real'(record.err_i) ** 2 + real'(record.err_q) ** 2;
      end
      if (in_late) begin
        late.error += error;
        late.decision_error += real'(record.err_i) ** 2 + real'(record.err_q) ** 2;
      end
    endfunction

    function void push(record_t record);
      longint index;
      bit in_window, in_late;
      index = records;
      records++;
      if (record.valid && first_valid < 0) begin
        first_valid = index;
        if (window_auto > 0 && window.first < 0) window.place(index, window_auto);
      end
      in_window = window.holds(index);
      in_late = late.holds(index);
      if (record.valid) begin
        valid++;
        if (in_window) window.valid++;
        if (in_late) late.valid++;
        if (!in_run || pending.size() > 0) begin
          in_run = 1'b1;
          pending.push_back(record);
          pending_index.push_back(index);
          if (pending.size() >= SEARCH) align();
        end else begin
          judge(record, index, run_fitted);
        end
      end else begin
        if (in_window) window.invalid++;
        if (in_late) late.invalid++;
        if (in_run && pending.size() > 0) close_run();
        in_run = 1'b0;
      end
    endfunction

    // A run too short to fix its alignment of its own is judged at the
    // alignment of the run before, and left unchecked only before the first
    // alignment
    function void close_run();
      if (pending.size() >= SHORTEST || (aligned && pending.size() > 0)) begin
        align();
      end else begin
        unchecked += pending.size();
        pending.delete();
        pending_index.delete();
      end
    endfunction

    // Closes a run cut short by the end of the test
    function void flush();
      close_run();
    endfunction

    // Wrong decisions that the noise explains behind the ideal receiver of
    // the channel as sent, each record at the setting of its symbol
    function real wrong_expected();
      real mean;
      mean = 0.0;
      foreach (regime[n])
        if (regime[n].checked > 0) mean += real'(regime[n].checked) * wrong_rate(regime[n].symbol);
      return mean;
    endfunction

    function real wrong_allowed();
      return real'(poisson_quantile(wrong_expected(), ALLOWANCE_TAIL));
    endfunction

    // The same at the programmed Es/N0 of each setting, for comparison only
    function real programmed_allowed();
      real mean;
      mean = 0.0;
      foreach (regime[n])
        if (regime[n].checked > 0)
          mean += expected_wrong(modulation, regime[n].programmed_db, regime[n].checked);
      return real'(poisson_quantile(mean, ALLOWANCE_TAIL));
    endfunction

    // Ideal-receiver Es/N0 of the checked records, or its span over settings
    function string ideal_text();
      real low, high;
      bit seen;
      seen = 1'b0;
      low  = 0.0;
      high = 0.0;
      foreach (regime[n]) begin
        if (regime[n].checked == 0) continue;
        if (!seen || regime[n].ideal_db < low) low = regime[n].ideal_db;
        if (!seen || regime[n].ideal_db > high) high = regime[n].ideal_db;
        seen = 1'b1;
      end
      if (!seen) return $sformatf("%0.2f", regime[$].ideal_db);
      if (high - low < 0.005) return $sformatf("%0.2f", low);
      return $sformatf("%0.2f to %0.2f", low, high);
    endfunction

    function real checked_mer();
      return 10.0 * $log10(
          symbol_energy(
              modulation
          ) * real'(LEVEL_STEP) ** 2 * real'(checked) / (total_error + 1.0e-9)
      );
    endfunction

    function real window_mer();
      return window.mer(modulation);
    endfunction

    function string summary();
      return $sformatf(
          "channel %0d: %0d records, %0d valid from record %0d, %0d checked, %0d wrong, %0d not neighbours, %0d runs, delay %0d, rotation %0d degrees",
          ch,
          records,
          valid,
          first_valid,
          checked,
          wrong,
          far,
          runs,
          delay,
          90 * quarters
      );
    endfunction
  endclass

endpackage
