// Register offsets, fields and reset values seen by software.
package sdm_regs_pkg;

  localparam int ADDR_W = 14;

  // GLOBAL REGISTERS
  localparam logic [ADDR_W-1:0] REG_ID = 14'h000;
  localparam logic [ADDR_W-1:0] REG_CTRL = 14'h004;
  localparam logic [ADDR_W-1:0] REG_CH_ACTIVE = 14'h008;
  localparam logic [ADDR_W-1:0] REG_APPLY = 14'h00C;
  localparam logic [ADDR_W-1:0] REG_APPLY_PENDING = 14'h010;
  localparam logic [ADDR_W-1:0] REG_IRQ_SUMMARY = 14'h014;
  localparam logic [ADDR_W-1:0] REG_IRQ_CH_EN = 14'h018;
  localparam logic [ADDR_W-1:0] REG_IRQ_EVENT_EN = 14'h01C;
  localparam logic [ADDR_W-1:0] REG_PARITY_INJECT = 14'h020;
  localparam logic [ADDR_W-1:0] REG_STATS_WINDOW = 14'h024;
  localparam logic [ADDR_W-1:0] REG_TIMING_LOOP = 14'h028;
  localparam logic [ADDR_W-1:0] REG_EQ_STEP = 14'h02C;
  localparam logic [ADDR_W-1:0] REG_EQ_DIVERGE = 14'h030;
  localparam logic [ADDR_W-1:0] REG_AGC_LOOP = 14'h034;
  localparam logic [ADDR_W-1:0] REG_HIT_DETECT = 14'h038;
  localparam logic [ADDR_W-1:0] REG_AGC_TRACK = 14'h03C;
  localparam logic [ADDR_W-1:0] REG_PROFILE0 = 14'h040;  // four, 4 bytes apart
  localparam logic [ADDR_W-1:0] REG_EQ_ANCHOR = 14'h050;
  localparam logic [ADDR_W-1:0] REG_LEVEL_STEP = 14'h054;
  localparam logic [ADDR_W-1:0] REG_EQ_PHASE = 14'h058;

  // PER-CHANNEL BLOCKS
  localparam logic [ADDR_W-1:0] REG_STICKY0 = 14'h100;  // 4 bytes per channel
  localparam logic [ADDR_W-1:0] REG_CH_CFG0 = 14'h400;  // 0x40 per channel
  localparam logic [ADDR_W-1:0] REG_CH_STATUS0 = 14'hC00;  // 0x40 per channel
  localparam int CH_STRIDE = 'h40;

  // PER-CHANNEL CONFIGURATION WORDS
  localparam logic [5:0] CFG_CFG = 6'h00;
  localparam logic [5:0] CFG_NCO_INC = 6'h04;
  localparam logic [5:0] CFG_TAU = 6'h08;
  localparam logic [5:0] CFG_RING_W = 6'h0C;
  localparam logic [5:0] CFG_MER_THR = 6'h10;
  localparam logic [5:0] CFG_DWELL = 6'h14;
  localparam logic [5:0] CFG_TIMEOUT = 6'h18;
  localparam logic [5:0] CFG_FREQ_STEP = 6'h1C;
  localparam logic [5:0] CFG_FREQ_WINDOW = 6'h20;
  localparam logic [5:0] CFG_FREQ_LIMIT = 6'h24;
  localparam logic [5:0] CFG_SCURVE_PHASE = 6'h28;
  localparam logic [5:0] CFG_LOS = 6'h2C;
  localparam logic [5:0] CFG_OCC = 6'h30;

  // PER-CHANNEL STATUS WORDS
  localparam logic [5:0] STAT_STATE = 6'h00;
  localparam logic [5:0] STAT_MER = 6'h04;
  localparam logic [5:0] STAT_COARSE_FREQ = 6'h08;
  localparam logic [5:0] STAT_LOOP_FREQ = 6'h0C;
  localparam logic [5:0] STAT_DET_SYMBOLS = 6'h10;
  localparam logic [5:0] STAT_DET_ACTIVE = 6'h14;
  localparam logic [5:0] STAT_DET_SUM = 6'h18;
  localparam logic [5:0] STAT_DET_SUMSQ_LO = 6'h1C;
  localparam logic [5:0] STAT_DET_SUMSQ_HI = 6'h20;
  localparam logic [5:0] STAT_SLIPS = 6'h24;
  localparam logic [5:0] STAT_RELOCKS = 6'h28;
  localparam logic [5:0] STAT_OCCUPANCY = 6'h2C;

  // FIELDS
  localparam int APPLY_CH_LSB = 0;
  localparam int APPLY_RESTART_BIT = 8;
  localparam int INJECT_CH_LSB = 0;
  localparam int INJECT_RAM_LSB = 8;
  localparam int INJECT_ARM_BIT = 16;
  localparam int CFG_ENABLE_BIT = 0;
  localparam int CFG_MOD_LSB = 1;
  localparam int CFG_RATE_PLAN_LSB = 4;
  localparam int CFG_PROFILE_LSB = 6;
  localparam int CFG_ACQ_DET_LSB = 8;
  localparam int CFG_SCURVE_BIT = 10;
  localparam int CFG_SCURVE_DET_LSB = 11;
  localparam int EQ_ANCHOR_SHIFT_LSB = 0;
  localparam int EQ_ANCHOR_SPIKE_BIT = 8;
  localparam int EQ_PHASE_GATED_LSB = 0;
  localparam int EQ_PHASE_DWELL_LSB = 12;
  localparam int EQ_PHASE_FINE_LSB = 24;
  localparam int EQ_PHASE_MMA_LSB = 28;

  // RESET VALUES
  localparam logic [31:0] ID_VALUE = 32'h5D4D_0100;
  localparam logic [31:0] STATS_WINDOW_RESET = 32'd4096;
  localparam logic [31:0] TIMING_LOOP_RESET = 32'h0258_5026;  // KP 6 + 1, KI 16 + 2, RUNAWAY 600
  localparam logic [31:0] EQ_STEP_RESET = 32'h7000_C008;  // CMA 8, DD steps by modulation, leak 12
  localparam logic [31:0] EQ_DIVERGE_RESET = 32'h0100_4000;
  localparam logic [31:0] AGC_LOOP_RESET = 32'h0004_CEEE;  // DC 14, gain 14, phase 14, AGC 12, gear 4
  localparam logic [31:0] AGC_TRACK_RESET = 32'h0000_0000;  // every loop stays geared
  localparam logic [31:0] HIT_DETECT_RESET = 32'h0002_2034;  // ratio 3.25, outer error 1.0, 2 needed
  localparam logic [31:0] PROFILE_RESET = 32'h1643_0861;  // ACQ 1 3, NARROW 2 6, TRACK 4 11
  localparam logic [31:0] PROFILE1_RESET = 32'h1644_0C81;  // ACQ 1 4, NARROW 3 8, TRACK 4 11, for the CPD
  localparam logic [31:0] EQ_ANCHOR_RESET = 32'h0000_0000;  // the modulation's default shift, the RRC start taps
  localparam logic [31:0] LEVEL_STEP_RESET = 32'h0002_6680;  // +3.0 dB, -4.0 dB, 2 blocks
  localparam logic [31:0] EQ_PHASE_RESET = 32'h0000_0000;  // every field the modulation's default

  // PER-CHANNEL RESET VALUES, THE RECOMMENDED SETTINGS
  localparam logic [31:0] MER_THR_RESET = 32'h0000_0000;  // both fields the modulation's default
  localparam logic [31:0] DWELL_RESET = 32'h1000_0400;  // DWELL 1024, SETTLE 4096
  localparam logic [31:0] TIMEOUT_RESET = 32'h9200_9C40;  // 40,000 symbols, 2 doublings, K 9
  localparam logic [31:0] FREQ_STEP_RESET = 32'h0400_0000;  // Rs/64
  localparam logic [31:0] FREQ_WINDOW_RESET = 32'h0800_0000;  // Rs/32
  localparam logic [31:0] FREQ_LIMIT_RESET = 32'h0000_199A;  // 350 kHz in Fs / 2^18
  localparam logic [31:0] LOS_RESET = 32'h0010_0000;  // TIMEOUT 1,024 cycles, POWER off
  localparam logic [31:0] OCC_RESET = 32'h0000_0010;  // radius 0.5, check off

  // MER_THR FIELDS TAKEN FOR A FIELD OF 0, BY MODULATION
  localparam logic [31:0] MER_THR_QPSK = 32'h0400_0700;  // MER_LOCK 7 dB, MER_LOSS 4 dB
  localparam logic [31:0] MER_THR_QAM16 = 32'h0A00_0D00;
  localparam logic [31:0] MER_THR_QAM32 = 32'h0D00_1000;
  localparam logic [31:0] MER_THR_QAM64 = 32'h1000_1300;
  localparam logic [31:0] MER_THR_QAM128 = 32'h1300_1600;
  localparam logic [31:0] MER_THR_QAM256 = 32'h1600_1900;
  localparam logic [31:0] MER_THR_QAM512 = 32'h1900_1C00;
  localparam logic [31:0] MER_THR_QAM1024 = 32'h1C00_1F00;

endpackage
