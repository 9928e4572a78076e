// Register unit against a cycle model of the register, apply, sticky and mirror rules.
module tb_regs;
  import sdm_pkg::*;
  import sdm_regs_pkg::*;

  localparam int WATCHDOG = 1_000_000;
  localparam int NUM_PROFILES = 4;
  localparam int NUM_CFG_WORDS = int'(CFG_OCC) / 4 + 1;
  localparam int NUM_STAT_WORDS = int'(STAT_OCCUPANCY) / 4 + 1;
  localparam int NUM_GLOBAL_WORDS = int'(REG_EQ_PHASE) / 4 + 1;
  localparam logic [3:0] MIRROR_RAM = 4'd10;
  localparam logic [31:0] EVT_MASK = (32'd1 << NUM_EVT) - 1;

  // Global register word indices
  localparam int W_ID = int'(REG_ID) / 4;
  localparam int W_CTRL = int'(REG_CTRL) / 4;
  localparam int W_CH_ACTIVE = int'(REG_CH_ACTIVE) / 4;
  localparam int W_APPLY = int'(REG_APPLY) / 4;
  localparam int W_APPLY_PENDING = int'(REG_APPLY_PENDING) / 4;
  localparam int W_IRQ_SUMMARY = int'(REG_IRQ_SUMMARY) / 4;
  localparam int W_IRQ_CH_EN = int'(REG_IRQ_CH_EN) / 4;
  localparam int W_IRQ_EVENT_EN = int'(REG_IRQ_EVENT_EN) / 4;
  localparam int W_INJECT = int'(REG_PARITY_INJECT) / 4;
  localparam int W_STATS = int'(REG_STATS_WINDOW) / 4;
  localparam int W_TIMING_LOOP = int'(REG_TIMING_LOOP) / 4;
  localparam int W_EQ_STEP = int'(REG_EQ_STEP) / 4;
  localparam int W_EQ_DIVERGE = int'(REG_EQ_DIVERGE) / 4;
  localparam int W_AGC = int'(REG_AGC_LOOP) / 4;
  localparam int W_HIT = int'(REG_HIT_DETECT) / 4;
  localparam int W_AGC_TRACK = int'(REG_AGC_TRACK) / 4;
  localparam int W_PROFILE0 = int'(REG_PROFILE0) / 4;
  localparam int W_EQ_ANCHOR = int'(REG_EQ_ANCHOR) / 4;
  localparam int W_LEVEL_STEP = int'(REG_LEVEL_STEP) / 4;
  localparam int W_EQ_PHASE = int'(REG_EQ_PHASE) / 4;

  // STATE status word bits
  localparam int STATE_CARRIER_LOCK_BIT = 3;
  localparam int STATE_TIMING_LOCK_BIT = 4;
  localparam int STATE_VALID_BIT = 6;
  localparam int STATE_LOS_BIT = 7;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  apb_bfm #(
      .ADDR_W     (ADDR_W),
      .WAIT_STATES(2)
  ) apb (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  logic                        irq;
  ch_cfg_t                     cfg                [      NUM_CH];
  logic          [ NUM_CH-1:0] active;
  gain_profile_t               profile            [NUM_PROFILES];
  logic          [       23:0] stats_window;
  logic          [       31:0] timing_loop;
  logic          [       31:0] eq_step;
  logic          [       31:0] eq_diverge;
  logic          [       18:0] agc_loop;
  logic          [       19:0] hit_detect;
  logic          [       19:0] agc_track;
  logic          [        4:0] eq_anchor;
  logic          [       19:0] level_step;
  logic                        eq_spike;
  eq_phase_t                   eq_phase;
  logic          [ NUM_CH-1:0] hold;
  logic          [ NUM_CH-1:0] busy = '0;
  logic          [ NUM_CH-1:0] add;
  logic          [ NUM_CH-1:0] remove;
  logic          [ NUM_CH-1:0] restart_hold;
  logic                        inject_arm;
  logic          [   CH_W-1:0] inject_ch;
  logic          [        3:0] inject_ram;
  logic                        inject_done = 1'b0;
  logic          [ NUM_CH-1:0] overflow_evt = '0;
  logic          [ NUM_CH-1:0] los_evt = '0;
  logic          [ NUM_CH-1:0] los_status = '0;
  logic                        evt_valid = 1'b0;
  logic          [   CH_W-1:0] evt_ch = '0;
  logic          [NUM_EVT-1:0] evt = '0;
  logic                        mirror_we = 1'b0;
  logic          [   CH_W-1:0] mirror_ch = '0;
  status_t                     mirror = '0;

  sdm_regs dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_apb_psel    (apb.psel),
      .i_apb_penable (apb.penable),
      .i_apb_pwrite  (apb.pwrite),
      .i_apb_paddr   (apb.paddr),
      .i_apb_pwdata  (apb.pwdata),
      .i_apb_pstrb   (apb.pstrb),
      .i_apb_pprot   (apb.pprot),
      .o_apb_pready  (apb.pready),
      .o_apb_prdata  (apb.prdata),
      .o_apb_pslverr (apb.pslverr),
      .o_irq         (irq),
      .o_cfg         (cfg),
      .o_active      (active),
      .o_profile     (profile),
      .o_stats_window(stats_window),
      .o_timing_loop (timing_loop),
      .o_eq_step     (eq_step),
      .o_eq_diverge  (eq_diverge),
      .o_agc_loop    (agc_loop),
      .o_hit_detect  (hit_detect),
      .o_agc_track   (agc_track),
      .o_eq_anchor   (eq_anchor),
      .o_level_step  (level_step),
      .o_eq_spike    (eq_spike),
      .o_eq_phase    (eq_phase),
      .o_hold        (hold),
      .i_busy        (busy),
      .o_add         (add),
      .o_remove      (remove),
      .o_restart_hold(restart_hold),
      .o_inject_arm  (inject_arm),
      .o_inject_ch   (inject_ch),
      .o_inject_ram  (inject_ram),
      .i_inject_done (inject_done),
      .i_overflow_evt(overflow_evt),
      .i_los_evt     (los_evt),
      .i_los_status  (los_status),
      .i_evt_valid   (evt_valid),
      .i_evt_ch      (evt_ch),
      .i_evt         (evt),
      .i_mirror_we   (mirror_we),
      .i_mirror_ch   (mirror_ch),
      .i_mirror      (mirror)
  );

  // ERRORS
  int errors = 0;
  int max_prints = 20;
  longint cycle = 0;

  initial void'($value$plusargs("max_prints=%d", max_prints));

  function automatic void fail(string text);
    errors++;
    if (errors <= max_prints) $display("FAIL: cycle %0d: %s", cycle, text);
  endfunction

  // REGISTER MAP
  typedef enum {
    AREA_UNMAPPED,
    AREA_GLOBAL,
    AREA_STICKY,
    AREA_CFG,
    AREA_STATUS
  } area_e;

  typedef struct {
    area_e area;
    int    ch;
    int    word;
  } place_t;

  function automatic place_t decode(logic [ADDR_W-1:0] addr);
    place_t place;
    int byte_addr;
    int offset;
    byte_addr  = int'(addr) & ~3;
    place.area = AREA_UNMAPPED;
    place.ch   = 0;
    place.word = 0;
    if (byte_addr <= int'(REG_EQ_PHASE)) begin
      if (byte_addr <= int'(REG_AGC_TRACK) || byte_addr >= int'(REG_PROFILE0)) begin
        place.area = AREA_GLOBAL;
        place.word = byte_addr / 4;
      end
    end else if (byte_addr >= int'(REG_STICKY0) && byte_addr < int'(REG_STICKY0) + 4 * NUM_CH) begin
      place.area = AREA_STICKY;
      place.ch   = (byte_addr - int'(REG_STICKY0)) / 4;
    end else if (byte_addr >= int'(REG_CH_CFG0) &&
                 byte_addr < int'(REG_CH_CFG0) + CH_STRIDE * NUM_CH) begin
      offset = (byte_addr - int'(REG_CH_CFG0)) % CH_STRIDE;
      if (offset <= int'(CFG_OCC)) begin
        place.area = AREA_CFG;
        place.ch   = (byte_addr - int'(REG_CH_CFG0)) / CH_STRIDE;
        place.word = offset / 4;
      end
    end else if (byte_addr >= int'(REG_CH_STATUS0) &&
                 byte_addr < int'(REG_CH_STATUS0) + CH_STRIDE * NUM_CH) begin
      offset = (byte_addr - int'(REG_CH_STATUS0)) % CH_STRIDE;
      if (offset <= int'(STAT_OCCUPANCY)) begin
        place.area = AREA_STATUS;
        place.ch   = (byte_addr - int'(REG_CH_STATUS0)) / CH_STRIDE;
        place.word = offset / 4;
      end
    end
    return place;
  endfunction

  function automatic logic [ADDR_W-1:0] global_addr(int word);
    return ADDR_W'(4 * word);
  endfunction

  function automatic logic [ADDR_W-1:0] sticky_addr(int ch);
    return REG_STICKY0 + ADDR_W'(4 * ch);
  endfunction

  function automatic logic [ADDR_W-1:0] cfg_addr(int ch, int word);
    return REG_CH_CFG0 + ADDR_W'(CH_STRIDE * ch + 4 * word);
  endfunction

  function automatic logic [ADDR_W-1:0] status_addr(int ch, int word);
    return REG_CH_STATUS0 + ADDR_W'(CH_STRIDE * ch + 4 * word);
  endfunction

  // Implemented bits of the RW global registers, zero for every other word
  function automatic logic [31:0] global_mask(int word);
    if (word >= W_PROFILE0 && word < W_PROFILE0 + NUM_PROFILES) return 32'h3FFF_FFFF;
    case (word)
      W_CTRL:         return 32'h0000_0001;
      W_IRQ_CH_EN:    return 32'hFFFF_FFFF;
      W_IRQ_EVENT_EN: return EVT_MASK;
      W_INJECT:       return 32'h0001_0F1F;
      W_STATS:        return 32'h00FF_FFFF;
      W_TIMING_LOOP:  return 32'hFFFF_FFFF;
      W_EQ_STEP:      return 32'hFFFF_FFFF;
      W_EQ_DIVERGE:   return 32'hFFFF_FFFF;
      W_AGC:          return 32'h0007_FFFF;
      W_HIT:          return 32'h000F_FFFF;
      W_AGC_TRACK:    return 32'h1F1F_1F1F;
      W_EQ_ANCHOR:    return 32'h0000_011F;
      W_LEVEL_STEP:   return 32'h000F_FFFF;
      W_EQ_PHASE:     return 32'hFFFF_FFFF;
      default:        return 32'h0;
    endcase
  endfunction

  function automatic bit global_rw(int word);
    return global_mask(word) != 0;
  endfunction

  function automatic logic [31:0] global_reset(int word);
    if (word == W_PROFILE0 + 1) return PROFILE1_RESET;
    if (word >= W_PROFILE0 && word < W_PROFILE0 + NUM_PROFILES) return PROFILE_RESET;
    case (word)
      W_ID:          return ID_VALUE;
      W_STATS:       return STATS_WINDOW_RESET;
      W_TIMING_LOOP: return TIMING_LOOP_RESET;
      W_EQ_STEP:     return EQ_STEP_RESET;
      W_EQ_DIVERGE:  return EQ_DIVERGE_RESET;
      W_AGC:         return AGC_LOOP_RESET;
      W_HIT:         return HIT_DETECT_RESET;
      W_AGC_TRACK:   return AGC_TRACK_RESET;
      W_EQ_ANCHOR:   return EQ_ANCHOR_RESET;
      W_LEVEL_STEP:  return LEVEL_STEP_RESET;
      W_EQ_PHASE:    return EQ_PHASE_RESET;
      default:       return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] cfg_reset(int word);
    case (6'(4 * word))
      CFG_MER_THR:     return MER_THR_RESET;
      CFG_DWELL:       return DWELL_RESET;
      CFG_TIMEOUT:     return TIMEOUT_RESET;
      CFG_FREQ_STEP:   return FREQ_STEP_RESET;
      CFG_FREQ_WINDOW: return FREQ_WINDOW_RESET;
      CFG_FREQ_LIMIT:  return FREQ_LIMIT_RESET;
      CFG_LOS:         return LOS_RESET;
      CFG_OCC:         return OCC_RESET;
      default:         return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] cfg_mask(int word);
    case (6'(4 * word))
      CFG_CFG:          return 32'h0000_1FFF;
      CFG_TIMEOUT:      return 32'hFF0F_FFFF;
      CFG_SCURVE_PHASE: return 32'h0000_FFFF;
      CFG_FREQ_LIMIT:   return 32'h0000_FFFF;
      CFG_OCC:          return 32'h0000_FFFF;
      default:          return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] result;
    result = old;
    for (int lane = 0; lane < 4; lane++) if (strb[lane]) result[8*lane+:8] = data[8*lane+:8];
    return result;
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // SPECIFIED VIEWS
  function automatic gain_profile_t profile_of(logic [31:0] word);
    gain_profile_t gains;
    gains.acq_kp    = word[4:0];
    gains.acq_ki    = word[9:5];
    gains.narrow_kp = word[14:10];
    gains.narrow_ki = word[19:15];
    gains.track_kp  = word[24:20];
    gains.track_ki  = word[29:25];
    return gains;
  endfunction

  logic [31:0] m_pending[NUM_CH][NUM_CFG_WORDS];

  // FREQ_LIMIT in carrier units: min(2^32 - 1, FREQ_LIMIT x B x 2^(p+1)), B the increment
  // over 2^14 or 65535 from 2^30 on, p the rate plan with 3 taken as 1
  function automatic logic [31:0] limit_carrier(logic [31:0] limit, logic [31:0] increment,
                                                logic [1:0] plan);
    longint unsigned ratio, value;
    int p;
    ratio = (increment >= 32'h4000_0000) ? 65535 : longint'(increment >> 14);
    p = (plan == 2'd3) ? 1 : int'(plan);
    value = longint'(limit[15:0]) * ratio * (longint'(1) << (p + 1));
    return (value > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(value);
  endfunction

  // Active configuration that a copy of channel ch's pending words gives
  function automatic ch_cfg_t cfg_of(int ch);
    ch_cfg_t c;
    logic [31:0] word;
    int bits;  // log2 M
    c = '0;
    word = m_pending[ch][CFG_CFG/4];
    c.enable = word[CFG_ENABLE_BIT];
    c.modulation = mod_e'(word[CFG_MOD_LSB+:3]);
    c.rate_plan = (word[CFG_RATE_PLAN_LSB+:2] == 2'd3) ? RATE_BYPASS :
        rate_plan_e'(word[CFG_RATE_PLAN_LSB+:2]);
    c.profile = word[CFG_PROFILE_LSB+:2];
    c.acq_det = (word[CFG_ACQ_DET_LSB+:2] == 2'd3) ? DET_PD : det_e'(word[CFG_ACQ_DET_LSB+:2]);
    c.scurve = word[CFG_SCURVE_BIT];
    c.scurve_det = (word[CFG_SCURVE_DET_LSB+:2] == 2'd3) ? DET_PD :
        det_e'(word[CFG_SCURVE_DET_LSB+:2]);
    c.nco_inc = m_pending[ch][CFG_NCO_INC/4];
    word = m_pending[ch][CFG_TAU/4];
    c.tau_acq = word[15:0];
    c.tau_narrow = word[31:16];
    word = m_pending[ch][CFG_RING_W/4];
    for (int k = 0; k < 8; k++) c.ring_weight[k] = word[4*k+:4];
    // A field of 0 is MER_LOCK = 25 - 3 (8 - log2 M) dB, MER_LOSS 3 dB lower
    word = m_pending[ch][CFG_MER_THR/4];
    bits = (c.modulation == MOD_QPSK) ? 2 : int'(c.modulation) + 3;
    c.mer_lock = (word[15:0] != 0) ? word[15:0] : 16'((25 - 3 * (8 - bits)) * 256);
    c.mer_loss = (word[31:16] != 0) ? word[31:16] : 16'((22 - 3 * (8 - bits)) * 256);
    word = m_pending[ch][CFG_DWELL/4];
    c.dwell = word[15:0];
    c.settle = word[31:16];
    word = m_pending[ch][CFG_TIMEOUT/4];
    c.timeout = word[19:0];
    c.max_doublings = word[27:24];
    c.max_failures = word[31:28];
    c.freq_step = m_pending[ch][CFG_FREQ_STEP/4];
    c.freq_window = m_pending[ch][CFG_FREQ_WINDOW/4];
    c.freq_limit = limit_carrier(m_pending[ch][CFG_FREQ_LIMIT/4], c.nco_inc,
                                 m_pending[ch][CFG_CFG/4][CFG_RATE_PLAN_LSB+:2]);
    c.scurve_phase = m_pending[ch][CFG_SCURVE_PHASE/4][15:0];
    word = m_pending[ch][CFG_LOS/4];
    c.los_power = word[15:0];
    c.los_timeout = word[31:16];
    word = m_pending[ch][CFG_OCC/4];
    c.occ_radius = word[7:0];
    c.occ_thresh = word[15:8];
    return c;
  endfunction

  // Status word as software reads it, with the LOS override of STATE
  function automatic logic [31:0] status_word(status_t s, int word, bit entry_valid, bit los);
    logic [31:0] value;
    value = '0;
    if (entry_valid) begin
      case (6'(4 * word))
        STAT_STATE: begin
          value[2:0] = s.state;
          value[3] = s.carrier_lock;
          value[4] = s.timing_lock;
          value[5] = s.eq_dd;
          value[6] = s.valid;
          value[7] = s.los;
          value[15:8] = s.attempts;
        end
        STAT_MER:          value[15:0] = s.mer;
        STAT_COARSE_FREQ:  value = s.coarse_freq;
        STAT_LOOP_FREQ:    value = s.loop_freq;
        STAT_DET_SYMBOLS:  value = s.det_symbols;
        STAT_DET_ACTIVE:   value = s.det_active;
        STAT_DET_SUM:      value = s.det_sum;
        STAT_DET_SUMSQ_LO: value = s.det_sumsq[31:0];
        STAT_DET_SUMSQ_HI: value = s.det_sumsq[63:32];
        STAT_SLIPS:        value = {s.quad_jumps, s.slips};
        STAT_RELOCKS:      value = {s.restarts, s.relocks};
        STAT_OCCUPANCY:    value[7:0] = s.occupancy;
        default:           value = '0;
      endcase
    end
    if (los && 6'(4 * word) == STAT_STATE) begin
      value[STATE_CARRIER_LOCK_BIT] = 1'b0;
      value[STATE_TIMING_LOCK_BIT]  = 1'b0;
      value[STATE_VALID_BIT]        = 1'b0;
      value[STATE_LOS_BIT]          = 1'b1;
    end
    return value;
  endfunction

  function automatic status_t random_status();
    logic [$bits(status_t)+31:0] bits;
    for (int lsb = 0; lsb < $bits(status_t); lsb += 32) bits[lsb+:32] = $urandom;
    return status_t'(bits[$bits(status_t)-1:0]);
  endfunction

  // MODEL STATE, AS IN THE CURRENT CYCLE
  bit m_ready = 1'b0;  // set by the first reset edge
  logic [31:0] m_global[NUM_GLOBAL_WORDS];
  logic [NUM_EVT-1:0] m_sticky[NUM_CH];
  logic [NUM_CH-1:0] m_summary;
  logic m_irq;
  ch_cfg_t m_active[NUM_CH];
  logic [NUM_CH-1:0] m_hold;
  logic [NUM_CH-1:0] m_restart;
  logic [NUM_CH-1:0] m_add;
  logic [NUM_CH-1:0] m_remove;
  logic [NUM_CH-1:0] m_add_open;  // restart of a channel disabled before and after
  status_t m_entry[NUM_CH];
  logic [NUM_CH-1:0] m_entry_valid;
  logic [NUM_CH-1:0] m_entry_valid_alt;  // as if the add or remove cleared it a cycle later
  logic [NUM_CH-1:0] m_entry_bad;
  int m_converting[NUM_CH];  // edges until a limit conversion lands

  // Coverage of the meeting cases
  int copies = 0;
  int adds_seen = 0;
  int removes_seen = 0;
  int copy_write_meets = 0;
  int w1c_event_meets = 0;
  int injections = 0;
  int reads_checked = 0;
  int read_errors_checked = 0;
  int open_restarts = 0;
  int open_restart_adds = 0;
  int restart_hold_cycles = 0;
  int plain_hold_cycles = 0;
  int add_count[NUM_CH];
  int remove_count[NUM_CH];

  function automatic logic [NUM_CH-1:0] active_vector();
    logic [NUM_CH-1:0] vector;
    for (int ch = 0; ch < NUM_CH; ch++) vector[ch] = m_active[ch].enable;
    return vector;
  endfunction

  function automatic void model_reset();
    for (int word = 0; word < NUM_GLOBAL_WORDS; word++) begin
      m_global[word] = global_rw(word) ? global_reset(word) : '0;
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      m_sticky[ch] = '0;
      m_active[ch] = '0;
      m_converting[ch] = 0;
      for (int word = 0; word < NUM_CFG_WORDS; word++) m_pending[ch][word] = cfg_reset(word);
    end
    m_summary = '0;
    m_irq = 1'b0;
    m_hold = '0;
    m_restart = '0;
    m_add = '0;
    m_remove = '0;
    m_add_open = '0;
    m_entry_valid = '0;
    m_entry_valid_alt = '0;
    m_entry_bad = '0;
  endfunction

  // READ CANDIDATES
  // The unit may sample a register in any cycle from setup to PREADY, so a
  // read is checked against the model in each of those cycles.
  typedef struct {
    bit          err;
    logic [31:0] data;
  } reply_t;

  reply_t candidates[$];

  function automatic void add_candidates(logic [ADDR_W-1:0] addr);
    place_t place;
    reply_t reply;
    place = decode(addr);
    reply.err = 1'b0;
    reply.data = '0;
    case (place.area)
      AREA_UNMAPPED: reply.err = 1'b1;
      AREA_GLOBAL:
      case (place.word)
        W_ID:            reply.data = ID_VALUE;
        W_CH_ACTIVE:     reply.data = active_vector();
        W_APPLY:         reply.err = 1'b1;
        W_APPLY_PENDING: reply.data = m_hold;
        W_IRQ_SUMMARY:   reply.data = m_summary;
        default:         reply.data = m_global[place.word];
      endcase
      AREA_STICKY: reply.data = 32'(m_sticky[place.ch]);
      AREA_CFG: reply.data = m_pending[place.ch][place.word];
      AREA_STATUS: begin
        reply.err = m_entry_valid[place.ch] && m_entry_bad[place.ch];
        reply.data = status_word(m_entry[place.ch], place.word, m_entry_valid[place.ch],
                                 los_status[place.ch]);
        if (m_entry_valid_alt[place.ch] != m_entry_valid[place.ch]) begin
          reply_t other;
          other.err = m_entry_valid_alt[place.ch] && m_entry_bad[place.ch];
          other.data = status_word(m_entry[place.ch], place.word, m_entry_valid_alt[place.ch],
                                   los_status[place.ch]);
          candidates.push_back(other);
        end
      end
      default: reply.err = 1'b1;
    endcase
    candidates.push_back(reply);
  endfunction

  function automatic bit write_allowed(place_t place);
    case (place.area)
      AREA_GLOBAL: return place.word == W_APPLY || global_rw(place.word);
      AREA_STICKY: return 1'b1;
      AREA_CFG:    return 1'b1;
      default:     return 1'b0;
    endcase
  endfunction

  // OUTPUT CHECKS
  // A wrong output usually stays wrong, so each one is printed once and
  // counted in every cycle
  bit reported[string];

  function automatic bit first_report(string name);
    errors++;
    if (reported.exists(name)) return 1'b0;
    reported[name] = 1'b1;
    return 1'b1;
  endfunction

  function automatic void check_outputs();
    logic [NUM_CH-1:0] add_checked;
    logic [31:0] inject;

    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (cfg[ch] !== m_active[ch] && first_report("o_cfg"))
        $display(
            "FAIL: cycle %0d: o_cfg[%0d] is 0x%0h, expected 0x%0h", cycle, ch, cfg[ch], m_active[ch]
        );
    end
    if (active !== active_vector() && first_report("o_active"))
      $display("FAIL: cycle %0d: o_active 0x%08h, expected 0x%08h", cycle, active, active_vector());
    for (int index = 0; index < NUM_PROFILES; index++) begin
      if (profile[index] !== profile_of(m_global[W_PROFILE0+index]) && first_report("o_profile"))
        $display("FAIL: cycle %0d: o_profile[%0d] differs from PROFILE%0d", cycle, index, index);
    end
    if (stats_window !== m_global[W_STATS][23:0] && first_report("o_stats_window"))
      $display("FAIL: cycle %0d: o_stats_window differs from STATS_WINDOW", cycle);
    if (timing_loop !== m_global[W_TIMING_LOOP] && first_report("o_timing_loop"))
      $display(
          "FAIL: cycle %0d: o_timing_loop 0x%08h, TIMING_LOOP 0x%08h",
          cycle,
          timing_loop,
          m_global[W_TIMING_LOOP]
      );
    if (eq_step !== m_global[W_EQ_STEP] && first_report("o_eq_step"))
      $display("FAIL: cycle %0d: o_eq_step differs from EQ_STEP", cycle);
    if (eq_diverge !== m_global[W_EQ_DIVERGE] && first_report("o_eq_diverge"))
      $display("FAIL: cycle %0d: o_eq_diverge differs from EQ_DIVERGE", cycle);
    if (agc_loop !== m_global[W_AGC][18:0] && first_report("o_agc_loop"))
      $display("FAIL: cycle %0d: o_agc_loop differs from AGC_LOOP", cycle);
    if (hit_detect !== m_global[W_HIT][19:0] && first_report("o_hit_detect"))
      $display("FAIL: cycle %0d: o_hit_detect differs from HIT_DETECT", cycle);
    if (agc_track !== {m_global[W_AGC_TRACK][28:24], m_global[W_AGC_TRACK][20:16],
                       m_global[W_AGC_TRACK][12:8], m_global[W_AGC_TRACK][4:0]}
        && first_report("o_agc_track"))
      $display("FAIL: cycle %0d: o_agc_track differs from AGC_TRACK", cycle);
    if (eq_anchor !== m_global[W_EQ_ANCHOR][4:0] && first_report("o_eq_anchor"))
      $display("FAIL: cycle %0d: o_eq_anchor differs from EQ_ANCHOR", cycle);
    if (level_step !== m_global[W_LEVEL_STEP][19:0] && first_report("o_level_step"))
      $display("FAIL: cycle %0d: o_level_step differs from LEVEL_STEP", cycle);
    if (eq_spike !== m_global[W_EQ_ANCHOR][EQ_ANCHOR_SPIKE_BIT] && first_report("o_eq_spike"))
      $display("FAIL: cycle %0d: o_eq_spike differs from EQ_ANCHOR.SPIKE", cycle);
    if (eq_phase !== m_global[W_EQ_PHASE][$bits(eq_phase_t)-1:0] && first_report("o_eq_phase"))
      $display("FAIL: cycle %0d: o_eq_phase differs from EQ_PHASE", cycle);
    if (hold !== m_hold && first_report("o_hold"))
      $display("FAIL: cycle %0d: o_hold 0x%08h, expected 0x%08h", cycle, hold, m_hold);
    add_checked = ~m_add_open;
    if ((add & add_checked) !== (m_add & add_checked) && first_report("o_add"))
      $display("FAIL: cycle %0d: o_add 0x%08h, expected 0x%08h", cycle, add, m_add);
    if (remove !== m_remove && first_report("o_remove"))
      $display("FAIL: cycle %0d: o_remove 0x%08h, expected 0x%08h", cycle, remove, m_remove);
    if (restart_hold !== (m_hold & m_restart) && first_report("o_restart_hold"))
      $display(
          "FAIL: cycle %0d: o_restart_hold 0x%08h, expected 0x%08h",
          cycle,
          restart_hold,
          m_hold & m_restart
      );
    if ((m_hold & m_restart) != '0) restart_hold_cycles++;
    if ((m_hold & ~m_restart) != '0) plain_hold_cycles++;
    inject = m_global[W_INJECT];
    if ((inject_arm !== inject[INJECT_ARM_BIT] || inject_ch !== inject[INJECT_CH_LSB+:CH_W] ||
         inject_ram !== inject[INJECT_RAM_LSB+:4]) && first_report(
            "o_inject"
        ))
      $display(
          "FAIL: cycle %0d: o_inject_arm, ch, ram %0b %0d %0d, PARITY_INJECT 0x%08h",
          cycle,
          inject_arm,
          inject_ch,
          inject_ram,
          inject
      );
    if (irq !== (m_irq && rst_n) && first_report("o_irq"))
      $display("FAIL: cycle %0d: o_irq %0b, expected %0b", cycle, irq, m_irq && rst_n);

    // An open restart leaves the entry as the pulse says
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (m_add_open[ch]) begin
        open_restarts++;
        if (add[ch]) begin
          open_restart_adds++;
          m_entry_valid[ch] = 1'b0;
          m_entry_valid_alt[ch] = 1'b0;
        end
      end
      if (add[ch]) add_count[ch]++;
      if (remove[ch]) remove_count[ch]++;
    end
  endfunction

  // MODEL STEP
  // Every update reads the current state only, so a copy takes the pending
  // words from before a write that lands at the same edge.
  bit            access_open = 1'b0;
  bit            write_done;
  place_t        write_place;
  logic   [31:0] write_data;
  logic   [ 3:0] write_strb;

  function automatic void model_step();
    logic [NUM_CH-1:0] summary_next;
    logic irq_next;
    logic [NUM_CH-1:0] add_next;
    logic [NUM_CH-1:0] remove_next;
    logic [NUM_CH-1:0] open_next;
    logic [NUM_CH-1:0] valid_before;
    logic [NUM_CH-1:0] cleared;
    logic [NUM_EVT-1:0] clear;
    logic [NUM_EVT-1:0] set;

    // Interrupt pipeline
    for (int ch = 0; ch < NUM_CH; ch++) begin
      summary_next[ch] = m_global[W_IRQ_CH_EN][ch] &&
            (m_sticky[ch] & m_global[W_IRQ_EVENT_EN][NUM_EVT-1:0]) != 0;
    end
    irq_next = m_global[W_CTRL][0] && m_summary != 0;

    // Apply copies
    add_next = '0;
    remove_next = '0;
    open_next = '0;
    cleared = '0;
    valid_before = m_entry_valid;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (m_hold[ch] && !busy[ch] && m_converting[ch] == 0) begin
        ch_cfg_t next_cfg;
        next_cfg = cfg_of(ch);
        if (next_cfg.enable && (!m_active[ch].enable || m_restart[ch])) add_next[ch] = 1'b1;
        if (m_active[ch].enable && !next_cfg.enable) remove_next[ch] = 1'b1;
        if (!m_active[ch].enable && !next_cfg.enable && m_restart[ch]) open_next[ch] = 1'b1;
        if (add_next[ch] || remove_next[ch]) cleared[ch] = 1'b1;
        if (write_done && write_place.area == AREA_CFG && write_place.ch == ch) copy_write_meets++;
        m_active[ch] = next_cfg;
        m_hold[ch] = 1'b0;
        m_restart[ch] = 1'b0;
        copies++;
        adds_seen += add_next[ch];
        removes_seen += remove_next[ch];
      end
    end
    m_entry_valid = m_entry_valid & ~cleared;
    for (int ch = 0; ch < NUM_CH; ch++) if (m_converting[ch] > 0) m_converting[ch]--;

    // Sticky bits
    for (int ch = 0; ch < NUM_CH; ch++) begin
      clear = '0;
      if (write_done && write_place.area == AREA_STICKY && write_place.ch == ch)
        clear = NUM_EVT'(write_data & strobe_mask(write_strb));
      set = '0;
      set[EVT_OVERFLOW] = overflow_evt[ch];
      set[EVT_LOS] = los_evt[ch];
      if (evt_valid && evt_ch == ch) set = set | evt;
      if ((clear & set) != 0) w1c_event_meets++;
      m_sticky[ch] = (m_sticky[ch] & ~clear) | set;
    end

    // Mirror write and parity injection
    if (mirror_we) begin
      bit injected;
      injected = m_global[W_INJECT][INJECT_ARM_BIT] &&
          m_global[W_INJECT][INJECT_RAM_LSB+:4] == MIRROR_RAM &&
          m_global[W_INJECT][INJECT_CH_LSB+:CH_W] == mirror_ch;
      m_entry[mirror_ch] = mirror;
      m_entry_valid[mirror_ch] = 1'b1;
      m_entry_bad[mirror_ch] = injected;
      if (injected) begin
        m_global[W_INJECT][INJECT_ARM_BIT] = 1'b0;
        injections++;
      end
    end
    if (inject_done) m_global[W_INJECT][INJECT_ARM_BIT] = 1'b0;

    // APB write
    if (write_done) begin
      case (write_place.area)
        AREA_GLOBAL:
        if (write_place.word == W_APPLY) begin
          m_hold[write_data[APPLY_CH_LSB+:CH_W]] = 1'b1;
          if (write_data[APPLY_RESTART_BIT]) m_restart[write_data[APPLY_CH_LSB+:CH_W]] = 1'b1;
        end else begin
          m_global[write_place.word] = merge(m_global[write_place.word], write_data, write_strb) &
              global_mask(write_place.word);
        end
        AREA_CFG: begin
          m_pending[write_place.ch][write_place.word] =
              merge(m_pending[write_place.ch][write_place.word], write_data, write_strb) &
              cfg_mask(write_place.word);
          if (6'(4 * write_place.word) inside {CFG_CFG, CFG_NCO_INC, CFG_FREQ_LIMIT})
            m_converting[write_place.ch] = 4;
        end
        default: ;
      endcase
    end

    m_summary = summary_next;
    m_irq = irq_next;
    m_add = add_next;
    m_remove = remove_next;
    m_add_open = open_next;
    m_entry_valid_alt = (m_entry_valid & ~cleared) | (valid_before & cleared);
  endfunction

  // APB MONITOR AND SCOREBOARD
  function automatic void track_apb();
    write_done = 1'b0;
    if (apb.psel && !apb.penable) begin
      access_open = 1'b1;
      candidates.delete();
      add_candidates(apb.paddr);
    end else if (apb.psel && apb.penable && access_open) begin
      add_candidates(apb.paddr);
      if (apb.pready) begin
        place_t place;
        access_open = 1'b0;
        place = decode(apb.paddr);
        if (apb.pwrite) begin
          if (apb.pslverr !== !write_allowed(place))
            fail($sformatf("write 0x%0h: PSLVERR %0b", apb.paddr, apb.pslverr));
          if (write_allowed(place)) begin
            write_done  = 1'b1;
            write_place = place;
            write_data  = apb.pwdata;
            write_strb  = apb.pstrb;
          end
        end else begin
          bit matched;
          matched = 1'b0;
          foreach (candidates[index]) begin
            if (apb.pslverr === candidates[index].err &&
                  (candidates[index].err || apb.prdata === candidates[index].data))
              matched = 1'b1;
          end
          if (!matched)
            fail($sformatf(
                 "read 0x%0h: 0x%08h PSLVERR %0b, expected 0x%08h PSLVERR %0b",
                 apb.paddr,
                 apb.prdata,
                 apb.pslverr,
                 candidates[candidates.size()-1].data,
                 candidates[candidates.size()-1].err
                 ));
          reads_checked++;
          if (apb.pslverr) read_errors_checked++;
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n && m_ready && irq === 1'b1) fail("o_irq high during reset");
    if (m_ready) check_outputs();
    if (!rst_n) begin
      model_reset();
      m_ready = 1'b1;
      access_open = 1'b0;
      write_done = 1'b0;
    end else if (m_ready) begin
      track_apb();
      model_step();
    end
  end

  // RANDOM STIMULUS
  bit auto_busy = 1'b0;
  bit auto_events = 1'b0;
  bit auto_mirror = 1'b0;
  bit auto_inject_done = 1'b0;
  logic [NUM_CH-1:0] busy_guard = '0;  // busy held high while an APPLY of the channel is on the bus
  bit inject_guard = 1'b0;  // no injection while PARITY_INJECT is on the bus
  int busy_run[NUM_CH];

  initial for (int ch = 0; ch < NUM_CH; ch++) busy_run[ch] = 0;

  // A channel becomes busy only when not held, as a job issues only then.
  // Mirror writes of a channel come only after three busy cycles, so they
  // never fall beside its copy.
  always @(posedge clk) begin
    logic [NUM_CH-1:0] busy_next;
    if (auto_busy) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (busy_guard[ch]) busy_next[ch] = 1'b1;
        else if (busy[ch]) busy_next[ch] = $urandom_range(0, 4) != 0;
        else busy_next[ch] = !hold[ch] && $urandom_range(0, 9) == 0;
        busy_run[ch] = busy_next[ch] ? busy_run[ch] + 1 : 0;
      end
      busy <= busy_next;
    end
    if (auto_mirror) begin
      int ch;
      ch = $urandom_range(0, NUM_CH - 1);
      if (!inject_guard && busy_run[ch] >= 3 && $urandom_range(0, 2) == 0) begin
        mirror_we <= 1'b1;
        mirror_ch <= CH_W'(ch);
        mirror    <= random_status();
      end else begin
        mirror_we <= 1'b0;
      end
    end
    if (auto_events) begin
      logic [NUM_CH-1:0] overflow_next;
      logic [NUM_CH-1:0] los_next;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        overflow_next[ch] = $urandom_range(0, 299) == 0;
        los_next[ch] = $urandom_range(0, 299) == 0;
        if ($urandom_range(0, 999) == 0) los_status[ch] <= !los_status[ch];
      end
      overflow_evt <= overflow_next;
      los_evt <= los_next;
      evt_valid <= $urandom_range(0, 5) == 0;
      evt_ch <= CH_W'($urandom);
      evt <= NUM_EVT'($urandom & $urandom & $urandom);
    end
    if (auto_inject_done)
      inject_done <= !inject_guard && inject_arm && inject_ram != MIRROR_RAM && $urandom_range(
          0, 15
      ) == 0;
  end

  task automatic start_auto(bit with_busy, bit with_events, bit with_mirror, bit with_done);
    auto_busy = with_busy;
    auto_events = with_events;
    auto_mirror = with_mirror;
    auto_inject_done = with_done;
    @(posedge clk);
  endtask

  // Stops the random drivers a cycle ahead of driving idle values, so the
  // two never assign in the same time step
  task automatic stop_auto();
    auto_busy = 1'b0;
    auto_events = 1'b0;
    auto_mirror = 1'b0;
    auto_inject_done = 1'b0;
    @(posedge clk);
    busy <= '0;
    mirror_we <= 1'b0;
    overflow_evt <= '0;
    los_evt <= '0;
    los_status <= '0;
    evt_valid <= 1'b0;
    inject_done <= 1'b0;
    @(posedge clk);
  endtask

  // Any address, mapped or not, with random byte-lane bits
  function automatic logic [ADDR_W-1:0] random_address();
    int ch;
    int pick;
    logic [1:0] lane;
    ch   = $urandom_range(0, NUM_CH - 1);
    lane = 2'($urandom);
    pick = $urandom_range(0, 99);
    if (pick < 20) return global_addr($urandom_range(0, NUM_GLOBAL_WORDS - 1)) | lane;
    if (pick < 35) return sticky_addr(ch) | lane;
    if (pick < 60) return REG_CH_CFG0 + ADDR_W'(CH_STRIDE * ch + 4 * $urandom_range(0, 15)) | lane;
    if (pick < 90)
      return REG_CH_STATUS0 + ADDR_W'(CH_STRIDE * ch + 4 * $urandom_range(0, 15)) | lane;
    return ADDR_W'($urandom);
  endfunction

  task automatic random_operation();
    int pick;
    int ch;
    logic [31:0] data;
    logic [3:0] strb;
    logic [31:0] read_data;
    logic read_err;
    pick = $urandom_range(0, 99);
    ch   = $urandom_range(0, NUM_CH - 1);
    data = $urandom;
    strb = ($urandom_range(0, 2) == 0) ? 4'($urandom) : 4'hF;
    if (pick < 20) begin
      apb.write(cfg_addr(ch, $urandom_range(0, NUM_CFG_WORDS - 1)) | 2'($urandom), data, strb);
    end else if (pick < 30) begin
      busy_guard[ch] = 1'b1;
      @(posedge clk);
      data = '0;
      data[APPLY_CH_LSB+:CH_W] = CH_W'(ch);
      data[APPLY_RESTART_BIT] = $urandom_range(0, 2) == 0;
      apb.write(REG_APPLY, data);
      busy_guard[ch] = 1'b0;
    end else if (pick < 38) begin
      int word;
      word = $urandom_range(0, NUM_GLOBAL_WORDS - 1);
      if (word == W_INJECT) begin
        data[INJECT_RAM_LSB+:4] = ($urandom_range(0, 1) == 0) ? MIRROR_RAM : 4'($urandom);
        inject_guard = 1'b1;
        @(posedge clk);
        apb.write(REG_PARITY_INJECT, data, strb);
        inject_guard = 1'b0;
      end else if (word != W_APPLY) begin
        apb.write(global_addr(word), data, strb);
      end
    end else if (pick < 46) begin
      apb.write(sticky_addr(ch), data & $urandom, strb);
    end else if (pick < 52) begin
      logic [ADDR_W-1:0] addr;
      place_t place;
      addr  = random_address();
      place = decode(addr);
      if (place.area == AREA_GLOBAL && (place.word == W_APPLY || place.word == W_INJECT))
        apb.read(addr, read_data, read_err);
      else apb.write(addr, data, strb);
    end else begin
      apb.read(random_address(), read_data, read_err);
    end
    if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 6)) @(posedge clk);
  endtask

  // DIRECTED HELPERS
  logic [31:0] scratch_data;  // reads checked by the scoreboard alone
  logic        scratch_err;

  task automatic expect_true(bit condition, string text);
    if (!condition) fail(text);
  endtask

  task automatic apply(int ch, bit restart);
    logic [31:0] data;
    data = '0;
    data[APPLY_CH_LSB+:CH_W] = CH_W'(ch);
    data[APPLY_RESTART_BIT] = restart;
    apb.write_check(REG_APPLY, data);
  endtask

  // Applies with busy low and waits for the copy
  task automatic apply_now(int ch, bit restart);
    apply(ch, restart);
    repeat (4) @(posedge clk);
    expect_true(!hold[ch], $sformatf("channel %0d still held with busy low", ch));
  endtask

  task automatic write_mirror(int ch, status_t value);
    mirror_we <= 1'b1;
    mirror_ch <= CH_W'(ch);
    mirror    <= value;
    @(posedge clk);
    mirror_we <= 1'b0;
    @(posedge clk);
  endtask

  task automatic check_status(int ch, status_t value, bit entry_valid, bit los, string label);
    int errors_before;
    errors_before = apb.errors;
    for (int word = 0; word < NUM_STAT_WORDS; word++)
      apb.read_check(status_addr(ch, word), status_word(value, word, entry_valid, los));
    if (apb.errors > errors_before) fail($sformatf("status of channel %0d, %s", ch, label));
  endtask

  task automatic check_reset_values();
    for (int word = 0; word < NUM_GLOBAL_WORDS; word++) begin
      place_t place;
      place = decode(global_addr(word));
      if (place.area == AREA_GLOBAL && word != W_APPLY)
        apb.read_check(global_addr(word), global_reset(word));
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      apb.read_check(sticky_addr(ch), '0);
      for (int word = 0; word < NUM_CFG_WORDS; word++)
        apb.read_check(cfg_addr(ch, word), cfg_reset(word));
    end
  endtask

  // Unmapped words, derived from the map
  logic [ADDR_W-1:0] unmapped[$];

  function automatic void fill_unmapped();
    unmapped.delete();
    unmapped.push_back(REG_EQ_PHASE + 4);
    unmapped.push_back(REG_STICKY0 - 4);
    unmapped.push_back(REG_STICKY0 + ADDR_W'(4 * NUM_CH));
    unmapped.push_back(REG_CH_CFG0 - 4);
    for (int ch = 0; ch < NUM_CH; ch += 7) begin
      for (int offset = int'(CFG_OCC) + 4; offset < CH_STRIDE; offset += 4) begin
        unmapped.push_back(REG_CH_CFG0 + ADDR_W'(CH_STRIDE * ch + offset));
      end
      for (int offset = int'(STAT_OCCUPANCY) + 4; offset < CH_STRIDE; offset += 4) begin
        unmapped.push_back(REG_CH_STATUS0 + ADDR_W'(CH_STRIDE * ch + offset));
      end
    end
    unmapped.push_back(REG_CH_CFG0 + ADDR_W'(CH_STRIDE * NUM_CH - 4));
    unmapped.push_back(REG_CH_STATUS0 + ADDR_W'(CH_STRIDE * NUM_CH));
    unmapped.push_back(REG_CH_STATUS0 + ADDR_W'(CH_STRIDE * NUM_CH + 4));
    unmapped.push_back(14'h2000);
    unmapped.push_back(14'h3FFC);
    for (
        int word = int'(REG_EQ_PHASE) / 4 + 1; word < int'(REG_STICKY0) / 4; word += 9
    ) begin
      unmapped.push_back(ADDR_W'(4 * word));
    end
  endfunction

  // TEST: ACCESS
  task automatic test_access();
    logic [31:0] expected_global[NUM_GLOBAL_WORDS];
    logic [31:0] expected_cfg[NUM_CH][NUM_CFG_WORDS];
    logic [31:0] data;
    logic [3:0] strb;

    // Reset with a request on the bus, then a read in the first cycle out
    apb.hold_request(REG_ID, 4);
    rst_n <= 1'b1;
    apb.read_check(REG_ID, ID_VALUE);

    // Reset values, status from random RAM included
    check_reset_values();
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int word = 0; word < NUM_STAT_WORDS; word++) apb.read_check(status_addr(ch, word), '0);

    // Read-write with strobes, then all ones and all zeros for the reserved bits
    for (int word = 0; word < NUM_GLOBAL_WORDS; word++) expected_global[word] = global_reset(word);
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int word = 0; word < NUM_CFG_WORDS; word++) expected_cfg[ch][word] = cfg_reset(word);
    for (int round = 0; round < 5; round++) begin
      for (int word = 0; word < NUM_GLOBAL_WORDS; word++) begin
        if (!global_rw(word)) continue;
        data = (round == 2) ? '1 : (round == 3) ? '0 : $urandom;
        strb = (round == 2 || round == 3) ? 4'hF : 4'($urandom);
        apb.write_check(global_addr(word), data, strb);
        expected_global[word] = merge(expected_global[word], data, strb) & global_mask(word);
        apb.read_check(global_addr(word), expected_global[word]);
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        for (int word = 0; word < NUM_CFG_WORDS; word++) begin
          data = (round == 2) ? '1 : (round == 3) ? '0 : $urandom;
          strb = (round == 2 || round == 3) ? 4'hF : 4'($urandom);
          apb.write_check(cfg_addr(ch, word), data, strb);
          expected_cfg[ch][word] = merge(expected_cfg[ch][word], data, strb) & cfg_mask(word);
          apb.read_check(cfg_addr(ch, word), expected_cfg[ch][word]);
        end
      end
    end

    // Byte-lane address bits are ignored, an empty strobe writes nothing
    apb.write_check(REG_STATS_WINDOW | 2'd3, 32'h00AB_CDEF);
    expected_global[W_STATS] = 32'h00AB_CDEF;
    apb.read_check(REG_STATS_WINDOW | 2'd1, expected_global[W_STATS]);
    apb.write_check(REG_STATS_WINDOW, 32'h0012_3456, 4'b0000);
    apb.read_check(REG_STATS_WINDOW | 2'd2, expected_global[W_STATS]);

    // Errors: writes to read-only words, a read of APPLY, unmapped words
    apb.write_check(REG_ID, '1, 4'hF, 1'b1);
    apb.write_check(REG_CH_ACTIVE, '1, 4'hF, 1'b1);
    apb.write_check(REG_APPLY_PENDING, '1, 4'hF, 1'b1);
    apb.write_check(REG_IRQ_SUMMARY, '1, 4'hF, 1'b1);
    for (int ch = 0; ch < NUM_CH; ch += 5)
      for (int word = 0; word < NUM_STAT_WORDS; word += 3)
        apb.write_check(status_addr(ch, word), $urandom, 4'hF, 1'b1);
    apb.read_check(REG_APPLY, '0, '0, 1'b1);
    fill_unmapped();
    foreach (unmapped[index]) begin
      apb.write_check(unmapped[index], $urandom, 4'($urandom), 1'b1);
      apb.read_check(unmapped[index], '0, '0, 1'b1);
      apb.write_check(unmapped[index] | 2'($urandom), '1, 4'hF, 1'b1);
    end
    for (int count = 0; count < 300; count++) begin
      logic [ADDR_W-1:0] addr;
      addr = ADDR_W'($urandom);
      if (decode(addr).area == AREA_UNMAPPED) begin
        apb.write_check(addr, $urandom, 4'hF, 1'b1);
        apb.read_check(addr, '0, '0, 1'b1);
      end
    end

    // Nothing changed
    for (int word = 0; word < NUM_GLOBAL_WORDS; word++)
      if (global_rw(word)) apb.read_check(global_addr(word), expected_global[word]);
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int word = 0; word < NUM_CFG_WORDS; word++)
        apb.read_check(cfg_addr(ch, word), expected_cfg[ch][word]);
    apb.read_check(REG_CH_ACTIVE, '0);
    apb.read_check(REG_APPLY_PENDING, '0);
    expect_true(hold == '0 && active == '0, "a failed write reached the apply logic");

    // Second reset, a write in the first cycle out
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    apb.write_check(REG_IRQ_CH_EN, 32'hA5A5_0F0F);
    apb.read_check(REG_IRQ_CH_EN, 32'hA5A5_0F0F);
    apb.write_check(REG_IRQ_CH_EN, '0);
    check_reset_values();
  endtask

  // TEST: APPLY
  task automatic test_apply();
    logic [31:0] word;
    logic [31:0] old_inc;
    logic [31:0] new_inc;
    int adds;
    int removes;
    localparam int CH = 5;

    rst_n <= 1'b1;
    @(posedge clk);

    // Pending words do nothing until applied
    word = '0;
    word[CFG_ENABLE_BIT] = 1'b1;
    word[CFG_MOD_LSB+:3] = MOD_QAM256;
    word[CFG_PROFILE_LSB+:2] = 2'd2;
    apb.write_check(cfg_addr(CH, CFG_CFG / 4), word);
    apb.write_check(cfg_addr(CH, CFG_NCO_INC / 4), 32'h1C00_0000);
    repeat (30) @(posedge clk);
    expect_true(cfg[CH] == '0 && active == '0, "pending words reached o_cfg without APPLY");
    apb.read_check(REG_CH_ACTIVE, '0);

    // The copy waits for busy to fall, then lands in the first free cycle
    busy[CH] <= 1'b1;
    @(posedge clk);
    apply(CH, 1'b0);
    @(posedge clk);
    expect_true(hold[CH], "o_hold not set in the cycle after the APPLY write");
    repeat (20) @(posedge clk);
    expect_true(hold[CH] && cfg[CH] == '0, "copy made while busy");
    apb.read_check(REG_APPLY_PENDING, 32'(1) << CH);
    apb.read_check(REG_CH_ACTIVE, '0);
    busy[CH] <= 1'b0;
    @(posedge clk);
    expect_true(hold[CH] && !add[CH], "copy before the first cycle not busy");
    @(posedge clk);
    expect_true(!hold[CH] && add[CH] && cfg[CH].enable && cfg[CH].nco_inc == 32'h1C00_0000,
                "no add pulse, o_hold fall and new o_cfg in the cycle after the copy");
    @(posedge clk);
    expect_true(add == '0 && remove == '0, "o_add longer than one cycle");
    apb.read_check(REG_APPLY_PENDING, '0);
    apb.read_check(REG_CH_ACTIVE, 32'(1) << CH);

    // Plain change, restart, remove
    adds = add_count[CH];
    removes = remove_count[CH];
    word[CFG_MOD_LSB+:3] = MOD_QAM1024;
    apb.write_check(cfg_addr(CH, CFG_CFG / 4), word);
    apply_now(CH, 1'b0);
    expect_true(
        cfg[CH].modulation == MOD_QAM1024 && add_count[CH] == adds && remove_count[CH] == removes,
        "plain change pulsed o_add or o_remove");
    apply_now(CH, 1'b1);
    expect_true(add_count[CH] == adds + 1 && remove_count[CH] == removes,
                "restart did not pulse o_add once");
    word[CFG_ENABLE_BIT] = 1'b0;
    apb.write_check(cfg_addr(CH, CFG_CFG / 4), word);
    apply_now(CH, 1'b1);
    expect_true(add_count[CH] == adds + 1 && remove_count[CH] == removes + 1 && !active[CH],
                "removal did not pulse o_remove alone");
    apb.read_check(REG_CH_ACTIVE, '0);

    // Two APPLY writes before the copy: one copy, RESTART ORed
    word[CFG_ENABLE_BIT] = 1'b1;
    apb.write_check(cfg_addr(CH, CFG_CFG / 4), word);
    apply_now(CH, 1'b0);
    for (int order = 0; order < 3; order++) begin
      adds = add_count[CH];
      busy[CH] <= 1'b1;
      @(posedge clk);
      apply(CH, order == 0);
      apply(CH, order == 1);
      repeat (5) @(posedge clk);
      apb.read_check(REG_APPLY_PENDING, 32'(1) << CH);
      expect_true(restart_hold[CH] == (order < 2), $sformatf(
                  "double APPLY, order %0d: o_restart_hold %0b", order, restart_hold[CH]));
      busy[CH] <= 1'b0;
      repeat (4) @(posedge clk);
      expect_true(!hold[CH] && add_count[CH] == adds + (order < 2), $sformatf(
                  "double APPLY, order %0d: %0d add pulses", order, add_count[CH] - adds));
    end

    // A pending write in the copy cycle stays pending. Busy falls d cycles
    // after the write's setup cycle, and the write completes in cycle 3. A
    // copy after the write also waits for the conversion the write started.
    for (int delay = 0; delay < 7; delay++) begin
      old_inc = $urandom;
      new_inc = $urandom;
      apb.write_check(cfg_addr(CH, CFG_NCO_INC / 4), old_inc);
      apply_now(CH, 1'b0);
      busy[CH] <= 1'b1;
      @(posedge clk);
      apply(CH, 1'b0);
      fork
        apb.write_check(cfg_addr(CH, CFG_NCO_INC / 4), new_inc);
        begin
          repeat (delay) @(posedge clk);
          busy[CH] <= 1'b0;
        end
      join
      repeat (7) @(posedge clk);
      expect_true(cfg[CH].nco_inc == ((delay <= 3) ? old_inc : new_inc), $sformatf(
                  "write %0d cycles from the copy: o_cfg NCO_INC 0x%08h", delay - 3, cfg[CH].nco_inc
                  ));
      apb.read_check(cfg_addr(CH, CFG_NCO_INC / 4), new_inc);
    end
    expect_true(copy_write_meets > 0, "no copy met a pending write");

    // Codes 3 of RATE_PLAN, ACQ_DET and SCURVE_DET
    word = '0;
    word[CFG_ENABLE_BIT] = 1'b1;
    word[CFG_RATE_PLAN_LSB+:2] = 2'd3;
    word[CFG_ACQ_DET_LSB+:2] = 2'd3;
    word[CFG_SCURVE_BIT] = 1'b1;
    word[CFG_SCURVE_DET_LSB+:2] = 2'd3;
    apb.write_check(cfg_addr(8, CFG_CFG / 4), word);
    apply_now(8, 1'b0);
    expect_true(cfg[8].rate_plan == RATE_BYPASS, "RATE_PLAN 3 not stored as 1");
    expect_true(cfg[8].acq_det == DET_PD, "ACQ_DET 3 not stored as 0");
    expect_true(cfg[8].scurve_det == DET_PD, "SCURVE_DET 3 not stored as 0");
    apb.read_check(cfg_addr(8, CFG_CFG / 4), word);

    // Every channel at once with random busy
    start_auto(1'b1, 1'b0, 1'b0, 1'b0);
    for (int round = 0; round < 4; round++) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        apb.write(cfg_addr(ch, CFG_CFG / 4), $urandom);
        for (int index = 0; index < 2; index++) begin
          apb.write(cfg_addr(ch, $urandom_range(0, NUM_CFG_WORDS - 1)), $urandom);
        end
        busy_guard[ch] = 1'b1;
        @(posedge clk);
        apply(ch, $urandom_range(0, 3) == 0);
        busy_guard[ch] = 1'b0;
        if ($urandom_range(0, 1) == 0) apb.read(REG_APPLY_PENDING, scratch_data, scratch_err);
      end
    end
    apb.poll(REG_APPLY_PENDING, '1, '0, 200);
    stop_auto();
    expect_true(copies > 100 && adds_seen > 10 && removes_seen > 5, "too few copies");
    expect_true(restart_hold_cycles > 0 && plain_hold_cycles > 0, $sformatf(
                "o_restart_hold seen in only %0d cycles of a restart and %0d of a plain APPLY",
                restart_hold_cycles,
                plain_hold_cycles
                ));
  endtask

  // TEST: FREQUENCY LIMIT
  // Increment and rate plan from the symbol rate, as the register map gives them. The cast
  // rounds to nearest.
  function automatic logic [31:0] nco_inc_of(real symbol_rate, output logic [1:0] plan);
    real fs;
    fs = 14.0e6;
    if (symbol_rate > 3.5e6) begin
      plan = 2'd0;
      return 32'(longint'(268435456.0 * 2.0 * fs / (4.0 * symbol_rate)));
    end
    if (symbol_rate >= 1.75e6) begin
      plan = 2'd1;
      return 32'(longint'(268435456.0 * fs / (4.0 * symbol_rate)));
    end
    plan = 2'd2;
    return 32'(longint'(268435456.0 * fs / (8.0 * symbol_rate)));
  endfunction

  task automatic test_limit();
    localparam int CH = 9;
    localparam real TURN = 4294967296.0;
    real rates[12] = '{1.0e6, 1.2e6, 1.7e6, 1.75e6, 2.5e6, 3.0e6, 3.5e6, 3.6e6, 5.0e6, 6.0e6,
                       6.952e6, 7.0e6};
    logic [31:0] word;
    logic [31:0] increment;
    logic [1:0] plan;
    real exact, offset;
    int held;

    rst_n <= 1'b1;
    @(posedge clk);
    apb.read_check(cfg_addr(CH, CFG_FREQ_LIMIT / 4), 32'h0000_199A);

    // The reset limit is 350 kHz less at most 2^-14 of it, and above 300 kHz, at every rate
    foreach (rates[index]) begin
      increment = nco_inc_of(rates[index], plan);
      word = '0;
      word[CFG_ENABLE_BIT] = 1'b1;
      word[CFG_RATE_PLAN_LSB+:2] = plan;
      apb.write_check(cfg_addr(CH, CFG_CFG / 4), word);
      apb.write_check(cfg_addr(CH, CFG_NCO_INC / 4), increment);
      apply_now(CH, 1'b0);
      exact = TURN * (6554.0 * 14.0e6 / 262144.0) / rates[index];
      offset = TURN * 300.0e3 / rates[index];
      $display("%0.3f Msym/s: NCO_INC 0x%08h, limit %0d, exact %0.1f, %0.1f Hz", rates[index] / 1.0e6,
               increment, cfg[CH].freq_limit, exact, real'(cfg[CH].freq_limit) / TURN * rates[index]);
      expect_true(real'(cfg[CH].freq_limit) <= exact * (1.0 + 1.0e-8) &&
                  real'(cfg[CH].freq_limit) >= exact * (1.0 - 1.0 / 16384.0),
                  $sformatf("limit %0d at %0.3f Msym/s, exact %0.1f", cfg[CH].freq_limit,
                            rates[index] / 1.0e6, exact));
      expect_true(real'(cfg[CH].freq_limit) > 1.1 * offset,
                  $sformatf("limit %0d at %0.3f Msym/s refuses 300 kHz", cfg[CH].freq_limit,
                            rates[index] / 1.0e6));
    end

    // Reserved bits, a limit of 0, plan 3 and saturation
    apb.write_check(cfg_addr(CH, CFG_FREQ_LIMIT / 4), 32'hFFFF_FFFF);
    apb.read_check(cfg_addr(CH, CFG_FREQ_LIMIT / 4), 32'h0000_FFFF);
    apply_now(CH, 1'b0);
    apb.write_check(cfg_addr(CH, CFG_FREQ_LIMIT / 4), 32'h0000_0000);
    apply_now(CH, 1'b0);
    expect_true(cfg[CH].freq_limit == '0, "a limit of 0 converted to non-zero");
    for (int code = 0; code < 4; code++) begin
      word = '0;
      word[CFG_ENABLE_BIT] = 1'b1;
      word[CFG_RATE_PLAN_LSB+:2] = 2'(code);
      apb.write_check(cfg_addr(CH, CFG_CFG / 4), word);
      foreach (rates[index]) begin
        apb.write_check(cfg_addr(CH, CFG_NCO_INC / 4), $urandom_range(0, 3) == 0 ? $urandom :
                        $urandom_range(32'h1000_0000, 32'h2000_0000));
        apb.write_check(cfg_addr(CH, CFG_FREQ_LIMIT / 4), $urandom_range(0, 3) == 0 ? 32'hFFFF :
                        $urandom_range(0, 32'hFFFF));
        apply_now(CH, 1'b0);
      end
    end

    // A write after the APPLY delays the copy until its conversion lands, four edges
    // after the write completes, although busy falls with the write
    for (int order = 0; order < 3; order++) begin
      busy[CH] <= 1'b1;
      @(posedge clk);
      apply(CH, 1'b0);
      case (order)
        0: apb.write_check(cfg_addr(CH, CFG_FREQ_LIMIT / 4), 32'(order + 100));
        1: apb.write_check(cfg_addr(CH, CFG_NCO_INC / 4), 32'h1555_5555);
        default: apb.write_check(cfg_addr(CH, CFG_CFG / 4), 32'h0000_0021);
      endcase
      busy[CH] <= 1'b0;
      held = 0;
      while (hold[CH] && held < 20) begin
        held++;
        @(posedge clk);
      end
      $display("write after APPLY, order %0d: held %0d cycles after the write", order, held);
      expect_true(!hold[CH] && held >= 4, $sformatf(
                  "write after APPLY, order %0d: hold fell %0d cycles after the write", order,
                  held));
    end

    // Random words of every channel, with random busy, against the model
    start_auto(1'b1, 1'b0, 1'b0, 1'b0);
    for (int round = 0; round < 3; round++) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        increment = nco_inc_of(1.0e6 + 6.0e6 * real'($urandom_range(0, 1000)) / 1000.0, plan);
        word = $urandom;
        word[CFG_RATE_PLAN_LSB+:2] = plan;
        apb.write(cfg_addr(ch, CFG_CFG / 4), word);
        apb.write(cfg_addr(ch, CFG_NCO_INC / 4), increment);
        apb.write(cfg_addr(ch, CFG_FREQ_LIMIT / 4), $urandom);
        busy_guard[ch] = 1'b1;
        @(posedge clk);
        apply(ch, 1'b0);
        busy_guard[ch] = 1'b0;
        if ($urandom_range(0, 1) == 0) apb.write(cfg_addr(ch, CFG_FREQ_LIMIT / 4), $urandom);
      end
    end
    apb.poll(REG_APPLY_PENDING, '1, '0, 200);
    stop_auto();
  endtask

  // TEST: STICKY
  task automatic test_sticky();
    localparam int CH = 13;
    logic [NUM_EVT-1:0] bits;

    rst_n <= 1'b1;
    @(posedge clk);

    // Each source sets its bits and no other channel's
    for (int pass = 0; pass < 3; pass++) begin
      int ch;
      ch = (pass == 0) ? 0 : (pass == 1) ? CH : NUM_CH - 1;
      overflow_evt[ch] <= 1'b1;
      @(posedge clk);
      overflow_evt[ch] <= 1'b0;
      @(posedge clk);
      apb.read_check(sticky_addr(ch), 32'(1) << EVT_OVERFLOW);
      los_evt[ch] <= 1'b1;
      @(posedge clk);
      los_evt[ch] <= 1'b0;
      @(posedge clk);
      apb.read_check(sticky_addr(ch), (32'(1) << EVT_OVERFLOW) | (32'(1) << EVT_LOS));
      bits = NUM_EVT'($urandom);
      evt_valid <= 1'b1;
      evt_ch <= CH_W'(ch);
      evt <= bits;
      @(posedge clk);
      evt_valid <= 1'b0;
      evt <= '1;
      @(posedge clk);
      apb.read_check(sticky_addr(ch), 32'(bits) | (32'(1) << EVT_OVERFLOW) | (32'(1) << EVT_LOS));
      for (int other = 0; other < NUM_CH; other++) begin
        if (other != ch) apb.read_check(sticky_addr(other), '0);
      end
      apb.write_check(sticky_addr(ch), '1);
      apb.read_check(sticky_addr(ch), '0);
    end

    // W1C honours the strobes
    evt_valid <= 1'b1;
    evt_ch <= CH_W'(CH);
    evt <= '1;
    @(posedge clk);
    evt_valid <= 1'b0;
    @(posedge clk);
    apb.read_check(sticky_addr(CH), EVT_MASK);
    apb.write_check(sticky_addr(CH), '1, 4'b0001);
    apb.read_check(sticky_addr(CH), EVT_MASK & 32'hFF00);
    apb.write_check(sticky_addr(CH), '0);
    apb.read_check(sticky_addr(CH), EVT_MASK & 32'hFF00);
    apb.write_check(sticky_addr(CH), 32'h0000_0500, 4'b0010);
    apb.read_check(sticky_addr(CH), EVT_MASK & 32'hFA00);
    apb.write_check(sticky_addr(CH), '1, 4'b1101);
    apb.read_check(sticky_addr(CH), EVT_MASK & 32'hFA00);
    apb.write_check(sticky_addr(CH), '1, 4'b0010);
    apb.read_check(sticky_addr(CH), '0);

    // A W1C and an event on the same bit: the event lands d cycles after
    // the setup cycle, the clear at the end of cycle 3
    for (int delay = 0; delay < 7; delay++) begin
      evt_valid <= 1'b1;
      evt_ch <= CH_W'(CH);
      evt <= NUM_EVT'(1) << EVT_PHASE_HIT;
      @(posedge clk);
      evt_valid <= 1'b0;
      @(posedge clk);
      fork
        apb.write_check(sticky_addr(CH), 32'(1) << EVT_PHASE_HIT);
        begin
          repeat (delay) @(posedge clk);
          evt_valid <= 1'b1;
          evt <= NUM_EVT'(1) << EVT_PHASE_HIT;
          @(posedge clk);
          evt_valid <= 1'b0;
        end
      join
      @(posedge clk);
      apb.read_check(sticky_addr(CH), (delay >= 3) ? 32'(1) << EVT_PHASE_HIT : '0);
      apb.write_check(sticky_addr(CH), '1);
    end
    expect_true(w1c_event_meets > 0, "no W1C met an event");

    // Interrupt: enables, latency and clear
    apb.write_check(REG_IRQ_EVENT_EN, 32'(1) << EVT_LOS);
    apb.write_check(REG_IRQ_CH_EN, 32'(1) << CH);
    apb.write_check(REG_CTRL, 32'h1);
    repeat (4) @(posedge clk);
    expect_true(!irq, "o_irq with no sticky bit");
    los_evt[CH] <= 1'b1;
    @(posedge clk);
    los_evt[CH] <= 1'b0;
    for (int delay = 1; delay <= 3; delay++) begin
      @(posedge clk);
      expect_true(irq == (delay == 3), $sformatf("o_irq %0b %0d cycles after the event", irq, delay
                  ));
    end
    apb.read_check(REG_IRQ_SUMMARY, 32'(1) << CH);
    apb.write_check(REG_CTRL, 32'h0);
    repeat (4) @(posedge clk);
    expect_true(!irq, "o_irq with IRQ_EN clear");
    apb.write_check(REG_CTRL, 32'h1);
    apb.write_check(REG_IRQ_CH_EN, 32'(1) << (CH + 1));
    repeat (4) @(posedge clk);
    expect_true(!irq, "o_irq with the channel disabled");
    apb.read_check(REG_IRQ_SUMMARY, '0);
    apb.write_check(REG_IRQ_CH_EN, 32'(1) << CH);
    apb.write_check(REG_IRQ_EVENT_EN, 32'(1) << EVT_OVERFLOW);
    repeat (4) @(posedge clk);
    expect_true(!irq, "o_irq with the event disabled");
    apb.write_check(REG_IRQ_EVENT_EN, EVT_MASK);
    repeat (4) @(posedge clk);
    expect_true(irq, "o_irq not back with the enables set");
    apb.write_check(sticky_addr(CH), '1);
    repeat (4) @(posedge clk);
    expect_true(!irq, "o_irq after the W1C");

    // Random events, clears and enables
    start_auto(1'b0, 1'b1, 1'b0, 1'b0);
    for (int count = 0; count < 4000; count++) begin
      int pick;
      pick = $urandom_range(0, 9);
      if (pick < 3) apb.write(sticky_addr($urandom_range(0, NUM_CH - 1)), $urandom, 4'($urandom));
      else if (pick == 3) apb.write(REG_IRQ_CH_EN, $urandom);
      else if (pick == 4) apb.write(REG_IRQ_EVENT_EN, $urandom & $urandom);
      else if (pick == 5) apb.write(REG_CTRL, $urandom);
      else if (pick == 6) apb.read(REG_IRQ_SUMMARY, scratch_data, scratch_err);
      else apb.read(sticky_addr($urandom_range(0, NUM_CH - 1)), scratch_data, scratch_err);
    end
    stop_auto();
  endtask

  // TEST: MIRROR
  task automatic test_mirror();
    status_t value;
    status_t old_value;
    status_t new_value;
    logic [31:0] data;
    logic err;
    int threshold;
    int first_threshold;
    logic [$bits(status_t)-1:0] walking_one;

    rst_n <= 1'b1;
    @(posedge clk);

    // Entries read as reset values from random RAM
    for (int ch = 0; ch < NUM_CH; ch++) check_status(ch, '0, 1'b0, 1'b0, "after reset");

    // Walking one over the entry, then a random entry in every channel
    walking_one = 1;
    for (int position = 0; position < $bits(status_t); position++) begin
      int ch;
      ch = position % NUM_CH;
      value = status_t'(walking_one << position);
      write_mirror(ch, value);
      check_status(ch, value, 1'b1, 1'b0, $sformatf("entry bit %0d", position));
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      value = random_status();
      write_mirror(ch, value);
      check_status(ch, value, 1'b1, 1'b0, "random entry");
    end

    // A mirror write d cycles from the setup cycle of a status read
    first_threshold = -1;
    for (int word = 0; word < NUM_STAT_WORDS; word++) begin
      threshold = -1;
      for (int delay = -3; delay <= 6; delay++) begin
        old_value = random_status();
        new_value = random_status();
        while (status_word(
            new_value, word, 1'b1, 1'b0
        ) == status_word(
            old_value, word, 1'b1, 1'b0
        ))
        new_value = random_status();
        write_mirror(3, old_value);
        repeat (2) @(posedge clk);
        fork
          begin
            repeat (3) @(posedge clk);
            apb.read(status_addr(3, word), data, err);
          end
          begin
            repeat (3 + delay) @(posedge clk);
            write_mirror(3, new_value);
          end
        join
        if (err) fail($sformatf("status word %0d: PSLVERR on a meeting read", word));
        else if (data == status_word(new_value, word, 1'b1, 1'b0)) begin
          if (threshold >= 0 || delay >= 4)
            fail($sformatf("status word %0d: write %0d cycles after setup seen", word, delay));
        end else if (data == status_word(old_value, word, 1'b1, 1'b0)) begin
          if (delay < 0)
            fail($sformatf("status word %0d: write %0d cycles before setup missed", word, -delay));
          if (threshold < 0) threshold = delay;
        end else begin
          fail($sformatf("status word %0d: 0x%08h is neither the old nor the new word", word, data
               ));
        end
      end
      if (first_threshold < 0) first_threshold = threshold;
      else if (threshold != first_threshold)
        fail($sformatf(
             "status word %0d: read cycle %0d, word 0 read in cycle %0d",
             word,
             threshold,
             first_threshold
             ));
    end
    $display("status read takes the mirror in cycle %0d of the access (setup is 0)",
             first_threshold);

    // The same sweep on an entry cleared by reset whose RAM word still holds
    // older data, which must never be returned
    for (int word = 0; word < NUM_STAT_WORDS; word++) begin
      for (int delay = -3; delay <= 6; delay++) begin
        logic [31:0] new_word;
        old_value = random_status();
        new_value = random_status();
        new_word  = status_word(new_value, word, 1'b1, 1'b0);
        while (new_word == 0 || new_word == status_word(
            old_value, word, 1'b1, 1'b0
        )) begin
          new_value = random_status();
          new_word  = status_word(new_value, word, 1'b1, 1'b0);
        end
        write_mirror(3, old_value);
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
        fork
          begin
            repeat (3) @(posedge clk);
            apb.read(status_addr(3, word), data, err);
          end
          begin
            repeat (3 + delay) @(posedge clk);
            write_mirror(3, new_value);
          end
        join
        if (err) begin
          fail($sformatf("status word %0d after reset: PSLVERR on a meeting read", word));
        end else if (data == status_word(old_value, word, 1'b1, 1'b0)) begin
          fail(
              $sformatf(
              "status word %0d after reset, write in cycle %0d: word from before reset", word, delay
              ));
        end else if (delay < 0 || (delay < first_threshold && delay < 4)) begin
          if (data != new_word)
            fail($sformatf(
                 "status word %0d after reset, write in cycle %0d: 0x%08h, expected 0x%08h",
                 word,
                 delay,
                 data,
                 new_word
                 ));
        end else if (delay >= 4 || delay >= first_threshold) begin
          if (data != 0)
            fail($sformatf(
                 "status word %0d after reset, write in cycle %0d: 0x%08h, expected 0",
                 word,
                 delay,
                 data
                 ));
        end
      end
    end

    // LOS status overrides the lock bits and sets bit 7, written or not
    value = random_status();
    value.carrier_lock = 1'b1;
    value.timing_lock = 1'b1;
    value.los = 1'b0;
    write_mirror(3, value);
    los_status[3]  <= 1'b1;
    los_status[20] <= 1'b1;
    @(posedge clk);
    check_status(3, value, 1'b1, 1'b1, "with LOS");
    apb.read_check(status_addr(3, STAT_STATE / 4), 32'(1) << STATE_LOS_BIT,
                   (32'(1) << STATE_LOS_BIT) | (32'(1) << STATE_CARRIER_LOCK_BIT) |
                   (32'(1) << STATE_TIMING_LOCK_BIT));
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    check_status(20, '0, 1'b0, 1'b1, "with LOS, never written");
    los_status[3]  <= 1'b0;
    los_status[20] <= 1'b0;
    @(posedge clk);
    check_status(20, '0, 1'b0, 1'b0, "LOS gone, never written");

    // Injection into the mirror: the armed channel only, once
    for (int ch = 0; ch < NUM_CH; ch++) write_mirror(ch, random_status());
    data = '0;
    data[INJECT_ARM_BIT] = 1'b1;
    data[INJECT_RAM_LSB+:4] = MIRROR_RAM;
    data[INJECT_CH_LSB+:CH_W] = CH_W'(4);
    apb.write_check(REG_PARITY_INJECT, data);
    apb.read_check(REG_PARITY_INJECT, data);
    expect_true(inject_arm && inject_ch == 4 && inject_ram == MIRROR_RAM, "o_inject_* fields");
    value = random_status();
    write_mirror(9, value);
    check_status(9, value, 1'b1, 1'b0, "written while channel 4 was armed");
    apb.read_check(REG_PARITY_INJECT, data);
    value = random_status();
    write_mirror(4, value);
    apb.read_check(REG_PARITY_INJECT, data & ~(32'(1) << INJECT_ARM_BIT));
    for (int word = 0; word < NUM_STAT_WORDS; word++)
      apb.read_check(status_addr(4, word), '0, '0, 1'b1);
    apb.read_check(status_addr(5, 0), status_word(m_entry[5], 0, 1'b1, 1'b0));
    write_mirror(4, value);
    check_status(4, value, 1'b1, 1'b0, "rewritten after the injection");

    // Two writes back to back: the second stores good parity
    apb.write_check(REG_PARITY_INJECT, data);
    mirror_we <= 1'b1;
    mirror_ch <= CH_W'(4);
    mirror <= random_status();
    @(posedge clk);
    value = random_status();
    mirror <= value;
    @(posedge clk);
    mirror_we <= 1'b0;
    @(posedge clk);
    check_status(4, value, 1'b1, 1'b0, "second of two writes after ARM");

    // ARM stays without a write and clears when written 0
    apb.write_check(REG_PARITY_INJECT, data);
    repeat (100) @(posedge clk);
    apb.read_check(REG_PARITY_INJECT, data);
    apb.write_check(REG_PARITY_INJECT, '0);
    write_mirror(4, value);
    check_status(4, value, 1'b1, 1'b0, "after ARM was written 0");

    // Another RAM: no injection here, ARM cleared by i_inject_done
    data[INJECT_RAM_LSB+:4] = 4'd7;
    apb.write_check(REG_PARITY_INJECT, data);
    write_mirror(4, value);
    check_status(4, value, 1'b1, 1'b0, "armed for RAM 7");
    apb.read_check(REG_PARITY_INJECT, data);
    inject_done <= 1'b1;
    @(posedge clk);
    inject_done <= 1'b0;
    @(posedge clk);
    apb.read_check(REG_PARITY_INJECT, data & ~(32'(1) << INJECT_ARM_BIT));
    expect_true(!inject_arm, "o_inject_arm after i_inject_done");
    expect_true(injections == 2, $sformatf("%0d injections, expected 2", injections));

    // Add, remove and restart clear the entry, a plain change does not
    // Steps: add, restart, plain change, remove
    data = '0;
    data[CFG_ENABLE_BIT] = 1'b1;
    for (int step = 0; step < 4; step++) begin
      value = random_status();
      write_mirror(11, value);
      check_status(11, value, 1'b1, 1'b0, "before the copy");
      if (step == 2) data[CFG_MOD_LSB+:3] = MOD_QAM64;
      if (step == 3) data[CFG_ENABLE_BIT] = 1'b0;
      apb.write_check(cfg_addr(11, CFG_CFG / 4), data);
      apply_now(11, step == 1);
      check_status(11, value, step == 2, 1'b0, $sformatf("after copy %0d", step));
    end

    // Random entries, reads, LOS and injections
    start_auto(1'b1, 1'b1, 1'b1, 1'b1);
    for (int count = 0; count < 8000; count++) random_operation();
    stop_auto();
    expect_true(injections > 3, "too few random injections");
  endtask

  // TEST: RESET IN TRAFFIC
  task automatic test_reset_traffic();
    rst_n <= 1'b1;
    @(posedge clk);
    for (int round = 0; round < 3; round++) begin
      int length;
      length = $urandom_range(3000, 6000);
      start_auto(1'b1, 1'b1, 1'b1, 1'b1);
      fork
        while (rst_n) random_operation();
        begin
          repeat (length) @(posedge clk);
          rst_n <= 1'b0;
        end
      join
      stop_auto();
      repeat (2) @(posedge clk);
      rst_n <= 1'b1;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        for (int word = 0; word < NUM_STAT_WORDS; word++) apb.read_check(status_addr(ch, word), '0);
      end
      check_reset_values();
      apb.read_check(REG_CH_ACTIVE, '0);
      apb.read_check(REG_APPLY_PENDING, '0);
      apb.read_check(REG_IRQ_SUMMARY, '0);
    end
  endtask

  // TEST: RANDOM
  task automatic test_random(int operations);
    rst_n <= 1'b1;
    @(posedge clk);
    start_auto(1'b1, 1'b1, 1'b1, 1'b1);
    for (int count = 0; count < operations; count++) random_operation();
    stop_auto();
    apb.poll(REG_APPLY_PENDING, '1, '0, 50);
    for (int word = 0; word < NUM_GLOBAL_WORDS; word++)
      apb.read(global_addr(word), scratch_data, scratch_err);
    expect_true(copies > 200 && injections > 5 && w1c_event_meets > 0, $sformatf(
                "thin random run: %0d copies, %0d injections, %0d W1C meets",
                copies,
                injections,
                w1c_event_meets
                ));
  endtask

  // MAIN
  initial begin
    string test;
    int seed;
    int operations;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("operations=%d", operations)) operations = 20000;
    void'($urandom(seed));
    for (int ch = 0; ch < NUM_CH; ch++) begin
      add_count[ch] = 0;
      remove_count[ch] = 0;
    end

    repeat (4) @(posedge clk);
    case (test)
      "access":        test_access();
      "apply":         test_apply();
      "limit":         test_limit();
      "sticky":        test_sticky();
      "mirror":        test_mirror();
      "reset_traffic": test_reset_traffic();
      "random":        test_random(operations);
    endcase
    repeat (5) @(posedge clk);

    $display(
        "%s: %0d transfers, %0d reads checked (%0d with PSLVERR), %0d copies (%0d add, %0d remove)",
        test, apb.transfers, reads_checked, read_errors_checked, copies, adds_seen, removes_seen);
    $display("%s: %0d pending writes met a copy, %0d W1C met an event, %0d injections", test,
             copy_write_meets, w1c_event_meets, injections);
    if (open_restarts > 0)
      $display(
          "%s: RESTART of a channel disabled before and after pulsed o_add %0d of %0d times",
          test,
          open_restart_adds,
          open_restarts
      );
    if (apb.transfers < 100) fail("too few transfers to mean anything");
    if (errors == 0 && apb.errors == 0) begin
      $display("PASS: %s", test);
      $finish;
    end else begin
      $display("FAIL: %s, %0d scoreboard and %0d bus errors", test, errors, apb.errors);
      $fatal(1);
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("FAIL: watchdog at %0d cycles", cycle);
      $fatal(1);
    end
  end

endmodule
