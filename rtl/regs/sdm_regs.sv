// APB4 registers: configuration with apply, sticky status, interrupt and status mirror.
module sdm_regs
  import sdm_pkg::*;
  import sdm_regs_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,

  input  logic                      i_apb_psel,
  input  logic                      i_apb_penable,
  input  logic                      i_apb_pwrite,
  input  logic [ADDR_W-1:0]         i_apb_paddr,
  input  logic [31:0]               i_apb_pwdata,
  input  logic [3:0]                i_apb_pstrb,
  input  logic [2:0]                i_apb_pprot,
  output logic                      o_apb_pready,
  output logic [31:0]               o_apb_prdata,
  output logic                      o_apb_pslverr,
  output logic                      o_irq,

  output ch_cfg_t                   o_cfg          [NUM_CH],
  output logic     [NUM_CH-1:0]     o_active,
  output gain_profile_t             o_profile      [4],
  output logic     [23:0]           o_stats_window,
  output logic     [31:0]           o_timing_loop,
  output logic     [31:0]           o_eq_step,
  output logic     [31:0]           o_eq_diverge,
  output logic     [18:0]           o_agc_loop,
  output logic     [19:0]           o_hit_detect,
  output logic     [19:0]           o_agc_track,
  output logic     [4:0]            o_eq_anchor,
  output logic     [19:0]           o_level_step,
  output logic                      o_eq_spike,
  output eq_phase_t                 o_eq_phase,

  output logic     [NUM_CH-1:0]     o_hold,
  input  logic     [NUM_CH-1:0]     i_busy,
  output logic     [NUM_CH-1:0]     o_add,
  output logic     [NUM_CH-1:0]     o_remove,
  output logic     [NUM_CH-1:0]     o_restart_hold,

  output logic                      o_inject_arm,
  output logic     [CH_W-1:0]       o_inject_ch,
  output logic     [3:0]            o_inject_ram,
  input  logic                      i_inject_done,

  input  logic     [NUM_CH-1:0]     i_overflow_evt,
  input  logic     [NUM_CH-1:0]     i_los_evt,
  input  logic     [NUM_CH-1:0]     i_los_status,
  input  logic                      i_evt_valid,
  input  logic     [CH_W-1:0]       i_evt_ch,
  input  logic     [NUM_EVT-1:0]    i_evt,

  input  logic                      i_mirror_we,
  input  logic     [CH_W-1:0]       i_mirror_ch,
  input  status_t                   i_mirror
);

  localparam logic [3:0] MIRROR_RAM = 4'd10;
  localparam int STATUS_W = $bits(status_t);
  localparam int LIMIT_W = 16;  // FREQ_LIMIT field, Fs / 2^18
  localparam int RATIO_LSB = 14;  // lowest NCO_INC bit of the rate ratio

  typedef enum logic [2:0] {
    AREA_NONE,
    AREA_GLOBAL,
    AREA_STICKY,
    AREA_CFG,
    AREA_STATUS
  } area_e;

  // CONFIGURATION WORDS
  function automatic logic [31:0] cfg_read(input ch_cfg_t cfg, input logic [5:0] offset);
    logic [31:0] word;
    word = '0;
    case (offset)
      CFG_CFG: begin
        word[CFG_ENABLE_BIT] = cfg.enable;
        word[CFG_MOD_LSB+:3] = cfg.modulation;
        word[CFG_RATE_PLAN_LSB+:2] = cfg.rate_plan;
        word[CFG_PROFILE_LSB+:2] = cfg.profile;
        word[CFG_ACQ_DET_LSB+:2] = cfg.acq_det;
        word[CFG_SCURVE_BIT] = cfg.scurve;
        word[CFG_SCURVE_DET_LSB+:2] = cfg.scurve_det;
      end
      CFG_NCO_INC:      word = cfg.nco_inc;
      CFG_TAU:          word = {cfg.tau_narrow, cfg.tau_acq};
      CFG_RING_W:       word = cfg.ring_weight;
      CFG_MER_THR:      word = {cfg.mer_loss, cfg.mer_lock};
      CFG_DWELL:        word = {cfg.settle, cfg.dwell};
      CFG_TIMEOUT:      word = {cfg.max_failures, cfg.max_doublings, 4'd0, cfg.timeout};
      CFG_FREQ_STEP:    word = cfg.freq_step;
      CFG_FREQ_WINDOW:  word = cfg.freq_window;
      CFG_FREQ_LIMIT:   word = cfg.freq_limit;
      CFG_SCURVE_PHASE: word = {16'd0, cfg.scurve_phase};
      CFG_LOS:          word = {cfg.los_timeout, cfg.los_power};
      CFG_OCC:          word = {16'd0, cfg.occ_thresh, cfg.occ_radius};
      default:          word = '0;
    endcase
    return word;
  endfunction

  function automatic ch_cfg_t cfg_write(input ch_cfg_t cfg, input logic [5:0] offset,
                                        input logic [31:0] data, input logic [31:0] mask);
    ch_cfg_t result;
    logic [31:0] word;
    result = cfg;
    word = (cfg_read(cfg, offset) & ~mask) | (data & mask);
    case (offset)
      CFG_CFG: begin
        result.enable = word[CFG_ENABLE_BIT];
        result.modulation = mod_e'(word[CFG_MOD_LSB+:3]);
        result.rate_plan = rate_plan_e'(word[CFG_RATE_PLAN_LSB+:2]);
        result.profile = word[CFG_PROFILE_LSB+:2];
        result.acq_det = det_e'(word[CFG_ACQ_DET_LSB+:2]);
        result.scurve = word[CFG_SCURVE_BIT];
        result.scurve_det = det_e'(word[CFG_SCURVE_DET_LSB+:2]);
      end
      CFG_NCO_INC:      result.nco_inc = word;
      CFG_TAU:          {result.tau_narrow, result.tau_acq} = word;
      CFG_RING_W:       result.ring_weight = word;
      CFG_MER_THR:      {result.mer_loss, result.mer_lock} = word;
      CFG_DWELL:        {result.settle, result.dwell} = word;
      CFG_TIMEOUT: begin
        result.timeout = word[19:0];
        result.max_doublings = word[27:24];
        result.max_failures = word[31:28];
      end
      CFG_FREQ_STEP:    result.freq_step = word;
      CFG_FREQ_WINDOW:  result.freq_window = word;
      CFG_FREQ_LIMIT:   result.freq_limit = {{(PHASE_W - LIMIT_W) {1'b0}}, word[LIMIT_W-1:0]};
      CFG_SCURVE_PHASE: result.scurve_phase = word[15:0];
      CFG_LOS:          {result.los_timeout, result.los_power} = word;
      CFG_OCC:          {result.occ_thresh, result.occ_radius} = word[15:0];
      default:          result = cfg;
    endcase
    return result;
  endfunction

  // PER-CHANNEL RESET VALUES
  localparam int RESET_COUNT = 8;
  localparam logic [5:0] RESET_WORDS[RESET_COUNT] = '{
      CFG_MER_THR,
      CFG_DWELL,
      CFG_TIMEOUT,
      CFG_FREQ_STEP,
      CFG_FREQ_WINDOW,
      CFG_FREQ_LIMIT,
      CFG_LOS,
      CFG_OCC
  };
  localparam logic [31:0] RESET_VALUES[RESET_COUNT] = '{
      MER_THR_RESET,
      DWELL_RESET,
      TIMEOUT_RESET,
      FREQ_STEP_RESET,
      FREQ_WINDOW_RESET,
      FREQ_LIMIT_RESET,
      LOS_RESET,
      OCC_RESET
  };
  ch_cfg_t cfg_reset;

  always_comb begin
    cfg_reset = '0;
    for (int index = 0; index < RESET_COUNT; index++) begin
      cfg_reset = cfg_write(cfg_reset, RESET_WORDS[index], RESET_VALUES[index], '1);
    end
  end

  // Out-of-range codes take their documented meaning in the active copy, a MER_THR
  // field of 0 takes the modulation's default, and the limit is the converted one
  function automatic ch_cfg_t cfg_normalize(input ch_cfg_t cfg,
                                            input logic [PHASE_W-1:0] freq_limit);
    ch_cfg_t result;
    logic [31:0] mer_default;
    result = cfg;
    result.freq_limit = freq_limit;
    if (cfg.rate_plan == rate_plan_e'(2'd3)) result.rate_plan = RATE_BYPASS;
    if (cfg.acq_det == det_e'(2'd3)) result.acq_det = DET_PD;
    if (cfg.scurve_det == det_e'(2'd3)) result.scurve_det = DET_PD;

    case (cfg.modulation)
      MOD_QPSK:    mer_default = MER_THR_QPSK;
      MOD_QAM16:   mer_default = MER_THR_QAM16;
      MOD_QAM32:   mer_default = MER_THR_QAM32;
      MOD_QAM64:   mer_default = MER_THR_QAM64;
      MOD_QAM128:  mer_default = MER_THR_QAM128;
      MOD_QAM256:  mer_default = MER_THR_QAM256;
      MOD_QAM512:  mer_default = MER_THR_QAM512;
      default:     mer_default = MER_THR_QAM1024;
    endcase
    if (cfg.mer_lock == '0) result.mer_lock = mer_default[15:0];
    if (cfg.mer_loss == '0) result.mer_loss = mer_default[31:16];
    return result;
  endfunction

  // STATUS WORDS
  // AGC_TRACK keeps its four 5-bit fields at byte boundaries
  function automatic logic [31:0] track_word(input logic [19:0] fields);
    return {3'd0, fields[19:15], 3'd0, fields[14:10], 3'd0, fields[9:5], 3'd0, fields[4:0]};
  endfunction

  function automatic logic [31:0] status_read(input status_t status, input logic [5:0] offset);
    logic [31:0] word;
    word = '0;
    case (offset)
      STAT_STATE: begin
        word[2:0] = status.state;
        word[3] = status.carrier_lock;
        word[4] = status.timing_lock;
        word[5] = status.eq_dd;
        word[6] = status.valid;
        word[7] = status.los;
        word[15:8] = status.attempts;
      end
      STAT_MER:          word = {16'd0, status.mer};
      STAT_COARSE_FREQ:  word = status.coarse_freq;
      STAT_LOOP_FREQ:    word = status.loop_freq;
      STAT_DET_SYMBOLS:  word = status.det_symbols;
      STAT_DET_ACTIVE:   word = status.det_active;
      STAT_DET_SUM:      word = status.det_sum;
      STAT_DET_SUMSQ_LO: word = status.det_sumsq[31:0];
      STAT_DET_SUMSQ_HI: word = status.det_sumsq[63:32];
      STAT_SLIPS:        word = {status.quad_jumps, status.slips};
      STAT_RELOCKS:      word = {status.restarts, status.relocks};
      STAT_OCCUPANCY:    word = {24'd0, status.occupancy};
      default:           word = '0;
    endcase
    return word;
  endfunction

  // ADDRESS DECODE
  logic [ADDR_W-1:0] addr;
  logic [CH_W-1:0]   addr_ch;
  logic [5:0]        addr_word;
  area_e             area;
  logic              mapped;
  logic              writable;
  logic              readable;

  assign addr = {i_apb_paddr[ADDR_W-1:2], 2'b00};
  assign addr_word = addr[5:0];

  always_comb begin
    area = AREA_NONE;
    addr_ch = '0;
    if (addr <= REG_EQ_PHASE) begin
      area = AREA_GLOBAL;
    end else if (addr >= REG_STICKY0 && addr < REG_STICKY0 + 14'h080) begin
      area = AREA_STICKY;
      addr_ch = addr[6:2];
    end else if (addr >= REG_CH_CFG0 && addr < REG_CH_CFG0 + 14'h800) begin
      area = (addr_word <= CFG_OCC) ? AREA_CFG : AREA_NONE;
      addr_ch = CH_W'((addr - REG_CH_CFG0) >> 6);
    end else if (addr >= REG_CH_STATUS0 && addr < REG_CH_STATUS0 + 14'h800) begin
      area = (addr_word <= STAT_OCCUPANCY) ? AREA_STATUS : AREA_NONE;
      addr_ch = CH_W'((addr - REG_CH_STATUS0) >> 6);
    end
  end

  assign mapped = (area != AREA_NONE);

  always_comb begin
    writable = 1'b0;
    readable = 1'b1;
    case (area)
      AREA_GLOBAL: begin
        writable = !(addr == REG_ID || addr == REG_CH_ACTIVE || addr == REG_APPLY_PENDING ||
                     addr == REG_IRQ_SUMMARY);
        readable = (addr != REG_APPLY);
      end
      AREA_STICKY: writable = 1'b1;
      AREA_CFG:    writable = 1'b1;
      default:     writable = 1'b0;
    endcase
  end

  // ACCESS TIMING
  // The status RAM is read in the setup phase, so its word is there for the
  // second access cycle and the response is registered for the third.
  logic [1:0] wait_r;
  logic       access;
  logic       setup;
  logic       respond;
  logic       commit;
  logic       error_nxt;
  logic [31:0] byte_mask;

  assign setup = i_apb_psel && !i_apb_penable;
  assign access = i_apb_psel && i_apb_penable;
  assign respond = access && (wait_r == 2'd2);
  assign error_nxt = !mapped || (i_apb_pwrite ? !writable : !readable);
  assign commit = respond && i_apb_pwrite && !o_apb_pslverr;
  assign byte_mask = {{8{i_apb_pstrb[3]}}, {8{i_apb_pstrb[2]}}, {8{i_apb_pstrb[1]}},
                      {8{i_apb_pstrb[0]}}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else if (access && !respond) begin
      wait_r <= wait_r + 2'd1;
    end else begin
      wait_r <= '0;
    end
  end

  // STATUS MIRROR
  status_t                mirror_rdata;
  logic                   mirror_par_err;
  logic [NUM_CH-1:0]      mirror_valid_r;
  logic                   mirror_flip;

  assign mirror_flip = o_inject_arm && (o_inject_ram == MIRROR_RAM) && (o_inject_ch == i_mirror_ch);

  sdm_ram_1r1w #(
    .DEPTH(NUM_CH),
    .WIDTH(STATUS_W)
  ) u_mirror (
    .i_clk       (i_clk),
    .i_we        (i_mirror_we),
    .i_waddr     (i_mirror_ch),
    .i_wdata     (i_mirror),
    .i_wpar_flip (mirror_flip),
    .i_re        (setup),
    .i_raddr     (addr_ch),
    .o_rdata     (mirror_rdata),
    .o_rpar_err  (mirror_par_err)
  );

  // REGISTER STATE
  logic              pready_r;
  logic              irq_r;
  ch_cfg_t           pending_r      [NUM_CH];
  ch_cfg_t           active_r       [NUM_CH];
  logic              irq_en_r;
  logic [NUM_CH-1:0] apply_r;
  logic [NUM_CH-1:0] restart_r;
  logic [NUM_CH-1:0] irq_ch_en_r;
  logic [NUM_EVT-1:0] irq_event_en_r;
  logic [NUM_EVT-1:0] sticky_r      [NUM_CH];
  logic [NUM_CH-1:0] summary_r;
  logic [CH_W-1:0]   inject_ch_r;
  logic [3:0]        inject_ram_r;
  logic              inject_arm_r;
  logic [23:0]       stats_window_r;
  logic [31:0]       timing_loop_r;
  logic [31:0]       eq_step_r;
  logic [31:0]       eq_diverge_r;
  logic [18:0]       agc_loop_r;
  logic [19:0]       hit_detect_r;
  logic [19:0]       agc_track_r;  // DC, gain, phase and AGC, 5 bits each
  logic [4:0]        eq_anchor_r;
  logic [19:0]       level_step_r;
  logic              eq_spike_r;
  eq_phase_t         eq_phase_r;
  logic [31:0]       anchor_word;
  logic [29:0]       profile_r      [4];
  logic [NUM_CH-1:0] copy;
  logic [NUM_CH-1:0] add_r;
  logic [NUM_CH-1:0] remove_r;

  // READ DATA
  logic [31:0] global_word;
  logic [31:0] status_word;
  logic [31:0] rdata_nxt;
  logic [NUM_CH-1:0] active_vector;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) active_vector[ch] = active_r[ch].enable;
  end

  assign anchor_word = {23'd0, eq_spike_r, 3'd0, eq_anchor_r};

  always_comb begin
    global_word = '0;
    case (addr)
      REG_ID:            global_word = ID_VALUE;
      REG_CTRL:          global_word = {31'd0, irq_en_r};
      REG_CH_ACTIVE:     global_word = active_vector;
      REG_APPLY_PENDING: global_word = apply_r;
      REG_IRQ_SUMMARY:   global_word = summary_r;
      REG_IRQ_CH_EN:     global_word = irq_ch_en_r;
      REG_IRQ_EVENT_EN:  global_word = {{(32 - NUM_EVT) {1'b0}}, irq_event_en_r};
      REG_PARITY_INJECT: global_word = {15'd0, inject_arm_r, 4'd0, inject_ram_r, 3'd0, inject_ch_r};
      REG_STATS_WINDOW:  global_word = {8'd0, stats_window_r};
      REG_TIMING_LOOP:   global_word = timing_loop_r;
      REG_EQ_STEP:       global_word = eq_step_r;
      REG_EQ_DIVERGE:    global_word = eq_diverge_r;
      REG_AGC_LOOP:      global_word = {13'd0, agc_loop_r};
      REG_HIT_DETECT:    global_word = {12'd0, hit_detect_r};
      REG_AGC_TRACK:     global_word = track_word(agc_track_r);
      REG_EQ_ANCHOR:     global_word = anchor_word;
      REG_LEVEL_STEP:    global_word = {12'd0, level_step_r};
      REG_EQ_PHASE:      global_word = eq_phase_r;
      default: begin
        if (addr >= REG_PROFILE0 && addr < REG_PROFILE0 + 14'h010) begin
          global_word = {2'd0, profile_r[addr[3:2]]};
        end
      end
    endcase
  end

  // Unwritten entries read as reset values. LOS by timeout hides stale lock bits.
  // The valid bit travels with the RAM read, so a mirror write landing
  // during the access cannot pair a new valid bit with the old word.
  logic [1:0] read_valid_r;

  always_ff @(posedge i_clk) begin
    read_valid_r <= {read_valid_r[0], setup && mirror_valid_r[addr_ch]};
  end

  always_comb begin
    status_word = '0;
    if (read_valid_r[1]) status_word = status_read(mirror_rdata, addr_word);
    if (addr_word == STAT_STATE && i_los_status[addr_ch]) begin
      status_word[3] = 1'b0;
      status_word[4] = 1'b0;
      status_word[6] = 1'b0;
      status_word[7] = 1'b1;
    end
  end

  always_comb begin
    case (area)
      AREA_GLOBAL: rdata_nxt = global_word;
      AREA_STICKY: rdata_nxt = {{(32 - NUM_EVT) {1'b0}}, sticky_r[addr_ch]};
      AREA_CFG:    rdata_nxt = cfg_read(pending_r[addr_ch], addr_word);
      AREA_STATUS: rdata_nxt = status_word;
      default:     rdata_nxt = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_apb_prdata <= '0;
      o_apb_pslverr <= 1'b0;
      pready_r <= 1'b0;
    end else begin
      pready_r <= access && (wait_r == 2'd1);
      if (access && wait_r == 2'd1) begin
        o_apb_prdata <= i_apb_pwrite ? 32'd0 : rdata_nxt;
        o_apb_pslverr <= error_nxt ||
                         (!i_apb_pwrite && area == AREA_STATUS && read_valid_r[1] &&
                          mirror_par_err);
      end else if (!access) begin
        o_apb_prdata <= '0;
        o_apb_pslverr <= 1'b0;
      end
    end
  end

  // GLOBAL WRITES
  logic [31:0] wdata;
  logic        write_global;

  logic [31:0] inject_word;
  logic [31:0] anchor_write;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  assign wdata = i_apb_pwdata & byte_mask;
  assign write_global = commit && area == AREA_GLOBAL;
  assign inject_word = merge({15'd0, inject_arm_r, 4'd0, inject_ram_r, 3'd0, inject_ch_r},
                             i_apb_pwdata, byte_mask);
  assign anchor_write = merge(anchor_word, i_apb_pwdata, byte_mask);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_en_r <= 1'b0;
      irq_ch_en_r <= '0;
      irq_event_en_r <= '0;
      inject_ch_r <= '0;
      inject_ram_r <= '0;
      inject_arm_r <= 1'b0;
      stats_window_r <= STATS_WINDOW_RESET[23:0];
      timing_loop_r <= TIMING_LOOP_RESET;
      eq_step_r <= EQ_STEP_RESET;
      eq_diverge_r <= EQ_DIVERGE_RESET;
      agc_loop_r <= AGC_LOOP_RESET[18:0];
      hit_detect_r <= HIT_DETECT_RESET[19:0];
      agc_track_r <= {
        AGC_TRACK_RESET[28:24], AGC_TRACK_RESET[20:16], AGC_TRACK_RESET[12:8], AGC_TRACK_RESET[4:0]
      };
      for (int index = 0; index < 4; index++) profile_r[index] <= PROFILE_RESET[29:0];
      profile_r[1] <= PROFILE1_RESET[29:0];
      eq_anchor_r <= EQ_ANCHOR_RESET[EQ_ANCHOR_SHIFT_LSB+:5];
      eq_spike_r <= EQ_ANCHOR_RESET[EQ_ANCHOR_SPIKE_BIT];
      level_step_r <= LEVEL_STEP_RESET[19:0];
      eq_phase_r <= EQ_PHASE_RESET;
    end else begin
      if (i_inject_done || mirror_flip && i_mirror_we) inject_arm_r <= 1'b0;
      if (write_global) begin
        case (addr)
          REG_CTRL: irq_en_r <= merge({31'd0, irq_en_r}, i_apb_pwdata, byte_mask) [0];
          REG_IRQ_CH_EN: irq_ch_en_r <= merge(irq_ch_en_r, i_apb_pwdata, byte_mask);
          REG_IRQ_EVENT_EN: begin
            irq_event_en_r <= merge({{(32 - NUM_EVT) {1'b0}}, irq_event_en_r}, i_apb_pwdata, byte_mask)
                              [NUM_EVT-1:0];
          end
          REG_PARITY_INJECT: begin
            inject_arm_r <= inject_word[INJECT_ARM_BIT];
            inject_ram_r <= inject_word[INJECT_RAM_LSB+:4];
            inject_ch_r <= inject_word[INJECT_CH_LSB+:CH_W];
          end
          REG_STATS_WINDOW: begin
            stats_window_r <= merge({8'd0, stats_window_r}, i_apb_pwdata, byte_mask)[23:0];
          end
          REG_TIMING_LOOP: timing_loop_r <= merge(timing_loop_r, i_apb_pwdata, byte_mask);
          REG_EQ_STEP: eq_step_r <= merge(eq_step_r, i_apb_pwdata, byte_mask);
          REG_EQ_DIVERGE: eq_diverge_r <= merge(eq_diverge_r, i_apb_pwdata, byte_mask);
          REG_AGC_LOOP: agc_loop_r <= merge({13'd0, agc_loop_r}, i_apb_pwdata, byte_mask)[18:0];
          REG_HIT_DETECT: begin
            hit_detect_r <= merge({12'd0, hit_detect_r}, i_apb_pwdata, byte_mask)[19:0];
          end
          REG_AGC_TRACK: begin
            for (int field = 0; field < 4; field++) begin
              if (byte_mask[8*field]) agc_track_r[5*field+:5] <= i_apb_pwdata[8*field+:5];
            end
          end
          REG_EQ_ANCHOR: begin
            eq_anchor_r <= anchor_write[EQ_ANCHOR_SHIFT_LSB+:5];
            eq_spike_r <= anchor_write[EQ_ANCHOR_SPIKE_BIT];
          end
          REG_LEVEL_STEP: begin
            level_step_r <= merge({12'd0, level_step_r}, i_apb_pwdata, byte_mask)[19:0];
          end
          REG_EQ_PHASE: begin
            eq_phase_r <= merge(eq_phase_r, i_apb_pwdata, byte_mask);
          end
          default: begin
            if (addr >= REG_PROFILE0 && addr < REG_PROFILE0 + 14'h010) begin
              profile_r[addr[3:2]] <= merge({2'd0, profile_r[addr[3:2]]}, i_apb_pwdata,
                                            byte_mask)[29:0];
            end
          end
        endcase
      end
    end
  end

  // FREQUENCY LIMIT CONVERSION
  // The limit is converted from the pending words whenever one of them is written, and a
  // copy waits for a conversion of its channel in flight.
  logic                    convert_start;
  logic [LIMIT_W-1:0]      pending_limit  [NUM_CH];
  logic [31:RATIO_LSB]     pending_inc    [NUM_CH];
  rate_plan_e              pending_plan   [NUM_CH];
  logic [PHASE_W-1:0]      limit          [NUM_CH];
  logic [NUM_CH-1:0]       converting;

  assign convert_start = commit && area == AREA_CFG &&
      (addr_word == CFG_CFG || addr_word == CFG_NCO_INC || addr_word == CFG_FREQ_LIMIT);

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      pending_limit[ch] = pending_r[ch].freq_limit[LIMIT_W-1:0];
      pending_inc[ch] = pending_r[ch].nco_inc[31:RATIO_LSB];
      pending_plan[ch] = pending_r[ch].rate_plan;
    end
  end

  sdm_regs_limit #(
      .LIMIT_W  (LIMIT_W),
      .RATIO_LSB(RATIO_LSB)
  ) u_limit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (convert_start),
      .i_start_ch  (addr_ch),
      .i_limit     (pending_limit),
      .i_increment (pending_inc),
      .i_plan      (pending_plan),
      .o_limit     (limit),
      .o_converting(converting)
  );

  // APPLY
  // A held channel gets no new job, so the copy waits only for the jobs
  // already in flight to drain.
  logic              apply_write;
  logic [CH_W-1:0]   apply_ch;
  logic              apply_restart;

  assign apply_write = write_global && addr == REG_APPLY;
  assign apply_ch = wdata[APPLY_CH_LSB+:CH_W];
  assign apply_restart = wdata[APPLY_RESTART_BIT];
  assign copy = apply_r & ~i_busy & ~converting;

  // The byte lanes are merged once into the word the read path selects, so
  // no channel needs a word mux of its own for the write.
  logic [31:0] cfg_merged;

  assign cfg_merged = merge(cfg_read(pending_r[addr_ch], addr_word), i_apb_pwdata, byte_mask);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apply_r <= '0;
      restart_r <= '0;
      add_r <= '0;
      remove_r <= '0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        pending_r[ch] <= cfg_reset;
        active_r[ch] <= '0;
      end
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        add_r[ch] <= 1'b0;
        remove_r[ch] <= 1'b0;

        if (copy[ch]) begin
          active_r[ch] <= cfg_normalize(pending_r[ch], limit[ch]);
          add_r[ch] <= pending_r[ch].enable && (!active_r[ch].enable || restart_r[ch]);
          remove_r[ch] <= active_r[ch].enable && !pending_r[ch].enable;
          apply_r[ch] <= 1'b0;
          restart_r[ch] <= 1'b0;
        end

        // A request landing with the copy starts a new apply
        if (apply_write && apply_ch == CH_W'(ch)) begin
          apply_r[ch] <= 1'b1;
          restart_r[ch] <= apply_restart || (restart_r[ch] && !copy[ch]);
        end

        if (commit && area == AREA_CFG && addr_ch == CH_W'(ch)) begin
          pending_r[ch] <= cfg_write(pending_r[ch], addr_word, cfg_merged, '1);
        end
      end
    end
  end

  // STICKY STATUS AND INTERRUPT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) sticky_r[ch] <= '0;
      summary_r <= '0;
      irq_r <= 1'b0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        logic [NUM_EVT-1:0] events;
        logic [NUM_EVT-1:0] clear;
        events = '0;
        events[EVT_OVERFLOW] = i_overflow_evt[ch];
        events[EVT_LOS] = i_los_evt[ch];
        if (i_evt_valid && i_evt_ch == CH_W'(ch)) events = events | i_evt;
        clear = '0;
        if (commit && area == AREA_STICKY && addr_ch == CH_W'(ch)) clear = wdata[NUM_EVT-1:0];
        sticky_r[ch] <= (sticky_r[ch] & ~clear) | events;
        summary_r[ch] <= irq_ch_en_r[ch] && |(sticky_r[ch] & irq_event_en_r);
      end
      irq_r <= irq_en_r && |summary_r;
    end
  end

  // MIRROR VALID BITS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mirror_valid_r <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (add_r[ch] || remove_r[ch]) begin
          mirror_valid_r[ch] <= 1'b0;
        end else if (i_mirror_we && i_mirror_ch == CH_W'(ch)) begin
          mirror_valid_r[ch] <= 1'b1;
        end
      end
    end
  end

  // OUTPUTS
  // The reset input itself masks the registered outputs, so no transfer
  // completes and no interrupt shows in the first cycle of a reset.
  assign o_apb_pready = pready_r && i_rst_n;
  assign o_irq = irq_r && i_rst_n;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) o_cfg[ch] = active_r[ch];
    for (int index = 0; index < 4; index++) o_profile[index] = gain_profile_t'(profile_r[index]);
  end

  assign o_active = active_vector;
  assign o_hold = apply_r;
  assign o_add = add_r;
  assign o_remove = remove_r;
  assign o_restart_hold = apply_r & restart_r;
  assign o_stats_window = stats_window_r;
  assign o_timing_loop = timing_loop_r;
  assign o_eq_step = eq_step_r;
  assign o_eq_diverge = eq_diverge_r;
  assign o_agc_loop = agc_loop_r;
  assign o_hit_detect = hit_detect_r;
  assign o_agc_track = agc_track_r;
  assign o_eq_anchor = eq_anchor_r;
  assign o_level_step = level_step_r;
  assign o_eq_spike = eq_spike_r;
  assign o_eq_phase = eq_phase_r;
  assign o_inject_arm = inject_arm_r;
  assign o_inject_ch = inject_ch_r;
  assign o_inject_ram = inject_ram_r;

  // Protection is not checked and the byte lanes of the address are ignored
  logic unused_apb;
  assign unused_apb = ^{i_apb_pprot, i_apb_paddr[1:0]};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_pready_in_access: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_apb_pready |-> i_apb_psel && i_apb_penable);
  a_two_wait_states: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb_psel && !i_apb_penable ##1 i_apb_psel && i_apb_penable |-> ##2 o_apb_pready);
  a_copy_when_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (copy != '0) |-> ((copy & i_busy) == '0));
  a_quiet_in_reset: assert property (@(posedge i_clk)
    !i_rst_n |-> !o_apb_pready && !o_irq);

  // A channel's configuration changes whole, from the pending copy, while the channel is
  // held and idle, and never while it has a job in flight
  logic              reset_d1;
  ch_cfg_t           cfg_d1     [NUM_CH];
  ch_cfg_t           pending_d1 [NUM_CH];
  logic [PHASE_W-1:0] limit_d1  [NUM_CH];
  logic [NUM_CH-1:0] hold_d1;
  logic [NUM_CH-1:0] busy_d1;

  always_ff @(posedge i_clk) begin
    reset_d1 <= !i_rst_n;
    cfg_d1 <= o_cfg;
    pending_d1 <= pending_r;
    limit_d1 <= limit;
    hold_d1 <= o_hold;
    busy_d1 <= i_busy;
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_apply_checks
    a_apply_when_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n || reset_d1)
      o_cfg[ch] != cfg_d1[ch] |-> hold_d1[ch] && !busy_d1[ch]);
    a_apply_whole: assert property (@(posedge i_clk) disable iff (!i_rst_n || reset_d1)
      o_cfg[ch] != cfg_d1[ch] |-> o_cfg[ch] == cfg_normalize(pending_d1[ch], limit_d1[ch]));
    a_stable_while_busy: assert property (@(posedge i_clk) disable iff (!i_rst_n || reset_d1)
      busy_d1[ch] |-> o_cfg[ch] == cfg_d1[ch]);
  end
`endif

endmodule
