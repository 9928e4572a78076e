package sdm_tb_pkg;
  import sdm_pkg::*;

  // STREAM RATES
  localparam int CLOCK_KHZ = 575000;
  localparam int SAMPLE_KHZ = 14000;  // per channel
  localparam real SAMPLE_RATE = 14.0e6;
  localparam real PI = 3.14159265358979323846;

  // RECORD FIELD LIMITS
  localparam int LEVEL_STEP = 1 << LEVEL_SHIFT;
  localparam int MAX_LEVEL = 31;

  // SEEDED GENERATOR
  // xorshift64* with a splitmix64 seed expander, so two channels with nearby
  // seeds still get unrelated streams.
  class tb_rng;
    longint unsigned state;
    bit              have_spare;
    real             spare;

    function new(longint unsigned seed = 1);
      reseed(seed);
    endfunction

    function void reseed(longint unsigned seed);
      longint unsigned z;
      z = seed + 64'h9E3779B97F4A7C15;
      z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
      z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
      z = z ^ (z >> 31);
      state = (z == 0) ? 64'h1 : z;
      have_spare = 1'b0;
    endfunction

    function longint unsigned next();
      longint unsigned x;
      x = state;
      x ^= x >> 12;
      x ^= x << 25;
      x ^= x >> 27;
      state = x;
      return x * 64'h2545F4914F6CDD1D;
    endfunction

    // Uniform in [0, 1) with 53 bits
    function real uniform();
      longint unsigned bits;
      bits = next() >> 11;
      return real'(bits) / 9007199254740992.0;
    endfunction

    // Uniform integer in [0, count)
    function int unsigned below(int unsigned count);
      longint unsigned wide;
      wide = (next() >> 32) * longint'(count);
      return int'(wide >> 32);
    endfunction

    // Unit-variance normal, Box-Muller
    function real gaussian();
      real u1, u2, radius;
      if (have_spare) begin
        have_spare = 1'b0;
        return spare;
      end
      u1 = 1.0 - uniform();
      u2 = uniform();
      radius = $sqrt(-2.0 * $ln(u1));
      spare = radius * $sin(2.0 * PI * u2);
      have_spare = 1'b1;
      return radius * $cos(2.0 * PI * u2);
    endfunction
  endclass

  // CONSTELLATIONS ON THE COMMON GRID
  function automatic int levels_per_axis(mod_e modulation);
    case (modulation)
      MOD_QPSK: return 2;
      MOD_QAM16: return 4;
      MOD_QAM32: return 6;
      MOD_QAM64: return 8;
      MOD_QAM128: return 12;
      MOD_QAM256: return 16;
      MOD_QAM512: return 24;
      default: return 32;
    endcase
  endfunction

  // Cross constellations drop the points with both |I| and |Q| above this
  function automatic int corner_limit(mod_e modulation);
    case (modulation)
      MOD_QAM32: return 3;
      MOD_QAM128: return 7;
      MOD_QAM512: return 15;
      default: return MAX_LEVEL;
    endcase
  endfunction

  function automatic bit on_constellation(mod_e modulation, int level_i, int level_q);
    int outer, limit;
    outer = levels_per_axis(modulation) - 1;
    limit = corner_limit(modulation);
    if (level_i % 2 == 0 || level_q % 2 == 0) return 1'b0;
    if (level_i > outer || level_i < -outer || level_q > outer || level_q < -outer) return 1'b0;
    return !((level_i > limit || level_i < -limit) && (level_q > limit || level_q < -limit));
  endfunction

  // Mean of I^2 + Q^2 over the points, in odd-level units
  function automatic real symbol_energy(mod_e modulation);
    int outer, count;
    real total;
    outer = levels_per_axis(modulation) - 1;
    total = 0.0;
    count = 0;
    for (int i = -outer; i <= outer; i += 2) begin
      for (int q = -outer; q <= outer; q += 2) begin
        if (on_constellation(modulation, i, q)) begin
          total += real'(i * i + q * q);
          count++;
        end
      end
    end
    return total / real'(count);
  endfunction

  // One point drawn uniformly. Rejection keeps the cross constellations uniform.
  function automatic void draw_symbol(tb_rng rng, mod_e modulation, output int level_i,
                                      output int level_q);
    int levels;
    levels = levels_per_axis(modulation);
    do begin
      level_i = 2 * int'(rng.below(levels)) - (levels - 1);
      level_q = 2 * int'(rng.below(levels)) - (levels - 1);
    end while (!on_constellation(
        modulation, level_i, level_q
    ));
  endfunction

  // OUTPUT RECORD
  // Decoded from the bit positions of the interface specification, not from
  // the RTL package, so a packing error in either one shows up.
  typedef struct {
    int     eq_i;
    int     eq_q;
    int     dec_i;
    int     dec_q;
    int     err_i;
    int     err_q;
    int     ch;
    bit     valid;
    bit     carrier_lock;
    bit     timing_lock;
    bit     eq_dd;
    bit     gap;
    bit     cycle_slip;
    bit     quad_jump;
    int     reserved;
    longint cycle;         // accepting edge, 0 at the first edge out of reset
  } record_t;

  function automatic record_t decode_record(logic [OUT_TDATA_W-1:0] data);
    record_t record;
    record.eq_i         = int'(signed'(data[15:0]));
    record.eq_q         = int'(signed'(data[31:16]));
    record.dec_i        = int'(signed'(data[37:32]));
    record.dec_q        = int'(signed'(data[43:38]));
    record.err_i        = int'(signed'(data[59:44]));
    record.err_q        = int'(signed'(data[75:60]));
    record.ch           = int'(data[80:76]);
    record.valid        = data[81];
    record.carrier_lock = data[82];
    record.timing_lock  = data[83];
    record.eq_dd        = data[84];
    record.gap          = data[85];
    record.cycle_slip   = data[86];
    record.quad_jump    = data[87];
    record.reserved     = int'(data[95:88]);
    record.cycle        = 0;
    return record;
  endfunction

  function automatic logic [OUT_TDATA_W-1:0] encode_record(record_t record);
    logic [OUT_TDATA_W-1:0] data;
    data[15:0]  = 16'(record.eq_i);
    data[31:16] = 16'(record.eq_q);
    data[37:32] = 6'(record.dec_i);
    data[43:38] = 6'(record.dec_q);
    data[59:44] = 16'(record.err_i);
    data[75:60] = 16'(record.err_q);
    data[80:76] = 5'(record.ch);
    data[81]    = record.valid;
    data[82]    = record.carrier_lock;
    data[83]    = record.timing_lock;
    data[84]    = record.eq_dd;
    data[85]    = record.gap;
    data[86]    = record.cycle_slip;
    data[87]    = record.quad_jump;
    data[95:88] = 8'(record.reserved);
    return data;
  endfunction

  function automatic int saturate(longint value, int width);
    longint top, bottom;
    top = (longint'(1) <<< (width - 1)) - 1;
    bottom = -(longint'(1) <<< (width - 1));
    if (value > top) return int'(top);
    if (value < bottom) return int'(bottom);
    return int'(value);
  endfunction

  // Field rules every record must meet, an empty string when it does
  function automatic string record_problem(record_t record);
    if (record.dec_i % 2 == 0 || record.dec_q % 2 == 0)
      return $sformatf("decision %0d %0d is not an odd level", record.dec_i, record.dec_q);
    if (record.err_i != saturate(
            longint'(record.eq_i) - record.dec_i * LEVEL_STEP, ERR_W
        ) || record.err_q != saturate(
            longint'(record.eq_q) - record.dec_q * LEVEL_STEP, ERR_W
        ))
      return "error fields differ from EQ - DEC x 512";
    if (record.valid && !record.carrier_lock) return "VALID without CARRIER_LOCK";
    if (record.valid && (record.gap || record.cycle_slip || record.quad_jump))
      return "VALID on a record that flags an event";
    return "";
  endfunction

  function automatic string record_text(record_t record);
    return $sformatf(
        "ch %0d eq %0d %0d dec %0d %0d err %0d %0d valid %0d clock %0d tlock %0d dd %0d gap %0d slip %0d jump %0d",
        record.ch,
        record.eq_i,
        record.eq_q,
        record.dec_i,
        record.dec_q,
        record.err_i,
        record.err_q,
        record.valid,
        record.carrier_lock,
        record.timing_lock,
        record.eq_dd,
        record.gap,
        record.cycle_slip,
        record.quad_jump
    );
  endfunction

  // BACKPRESSURE PROFILES
  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,  // low with a given probability each cycle
    READY_STALLS,  // low for a given length once per period
    READY_BURSTS   // random ready and stalled runs up to given lengths
  } backpressure_e;

endpackage
