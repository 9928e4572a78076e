// Widths, context words and the CMA table of the equalizer.
package sdm_eq_pkg;

  import sdm_pkg::*;
  import sdm_eq_start_pkg::START_TAP;

  // TAPS AND LINES
  localparam int NUM_TAPS = 16;
  localparam int HALF_TAPS = NUM_TAPS / 2;  // taps per cycle
  localparam int TAP_W = 16;  // Q2.14 at the multipliers
  localparam int TAP_ACC_W = 24;  // Q2.22 stored
  localparam int REF_TAP = 8;
  localparam logic signed [TAP_ACC_W-1:0] TAP_ONE = 24'sd4194304;
  localparam int STEP_W = 4;
  localparam int SHIFT_W = 5;

  // ROUNDING OF THE FILTERS AND UPDATES
  localparam int FFE_PRODUCT_TRUNC = 6;
  localparam int FFE_OUT_SHIFT = 8;
  localparam int DFE_OUT_SHIFT = 5;
  localparam int FFE_GRAD_TRUNC = 2;
  localparam int FFE_STEP_BASE = 2;
  localparam int DFE_GRAD_GAIN = 4;
  localparam int LEAK_BASE = 6;
  localparam int CMA_OUT_SHIFT = 15;
  localparam int POWER_SHIFT = 16;

  // STAGE OFFSETS FROM ISSUE
  localparam int MODE_OFFSET = 4;
  localparam int UPDATE_OFFSET = 3;  // half 0 leaves the clean word
  localparam int FILTER_OFFSET = 9;  // half 0 taps at the multipliers
  localparam int TAP_WRITE_OFFSET = 11;
  localparam int Y_OFFSET = 17;
  localparam int CENTRE_DELAY = Y_OFFSET - FILTER_OFFSET - 1;  // centre pair beside the filter
  localparam int SPACING = sdm_pkg::SYMBOL_SPACING;

  // ARITHMETIC TYPES
  typedef struct packed {
    logic signed [DATA_W-1:0] q;
    logic signed [DATA_W-1:0] i;
  } cplx_t;

  typedef struct packed {
    logic signed [DEC_W-1:0] q;
    logic signed [DEC_W-1:0] i;
  } dec_t;

  typedef struct packed {
    logic signed [TAP_ACC_W-1:0] im;
    logic signed [TAP_ACC_W-1:0] re;
  } tap_t;

  typedef struct packed {
    logic signed [TAP_W-1:0] im;
    logic signed [TAP_W-1:0] re;
  } coef_t;

  // CONTEXT WORDS
  typedef struct packed {tap_t [NUM_TAPS-1:0] taps;} ffe_word_t;  // RAM 4

  typedef struct packed {
    dec_t [NUM_TAPS-1:0] dline;  // a(n-2) at index 0
    tap_t [NUM_TAPS-1:0] dfe_taps;
    cplx_t [NUM_TAPS-1:0] xline;  // newest at index 0
  } line_word_t;  // RAM 5

  typedef struct packed {
    logic reset_pending;
    logic [15:0] count;
    dec_t last_dec;
    logic [STEP_W-1:0] dfe_step;
    cplx_t dfe_err;
    logic [STEP_W-1:0] ffe_step;
    cplx_t ffe_err;
  } err_word_t;  // RAM 6

  // NEW DELAY LINES, x[0] ON-TIME AND x[1] MID
  typedef struct packed {
    dec_t [NUM_TAPS-1:0] dec;
    cplx_t [NUM_TAPS:0]  x;
  } new_line_t;

  localparam int FFE_WORD_W = $bits(ffe_word_t);
  localparam int LINE_WORD_W = $bits(line_word_t);
  localparam int ERR_WORD_W = $bits(err_word_t);

  // EQ_STEP AND EQ_DIVERGE FIELDS
  typedef struct packed {
    logic [15:0] tap_bound;
    logic [STEP_W-1:0] leak;
    logic [STEP_W-1:0] dfe_dd;
    logic [STEP_W-1:0] ffe_dd;
    logic [STEP_W-1:0] cma;
  } eq_step_t;

  typedef struct packed {
    logic [15:0] symbols;
    logic [15:0] limit;
  } eq_diverge_t;

  // PARITY_INJECT RAM NUMBERS
  localparam logic [3:0] RAM_FFE = 4'd4;
  localparam logic [3:0] RAM_LINE = 4'd5;
  localparam logic [3:0] RAM_ERR = 4'd6;

  // CMA MODULUS AND SCALE
  function automatic logic [31:0] cma_modulus(mod_e modulation);
    case (modulation)
      MOD_QPSK: return 32'd524288;
      MOD_QAM16: return 32'd3460301;
      MOD_QAM32: return 32'd6868173;
      MOD_QAM64: return 32'd15204352;
      MOD_QAM128: return 32'd28861415;
      MOD_QAM256: return 32'd62180557;
      MOD_QAM512: return 32'd116833609;
      default: return 32'd250085376;
    endcase
  endfunction

  // R - 2^(S-1), which takes the rounding half of u into the subtraction
  function automatic logic [31:0] cma_modulus_rounded(mod_e modulation);
    case (modulation)
      MOD_QPSK: return 32'd524256;
      MOD_QAM16: return 32'd3460045;
      MOD_QAM32: return 32'd6867661;
      MOD_QAM64: return 32'd15203328;
      MOD_QAM128: return 32'd28859367;
      MOD_QAM256: return 32'd62176461;
      MOD_QAM512: return 32'd116825417;
      default: return 32'd250068992;
    endcase
  endfunction

  function automatic logic [3:0] cma_shift(mod_e modulation);
    return 4'd6 + {1'b0, modulation} + (modulation != MOD_QPSK ? 4'd2 : 4'd0);
  endfunction

  // ANCHOR TURN SHIFT
  localparam logic [SHIFT_W-1:0] ANCHOR_OFF = 5'd31;

  function automatic logic [SHIFT_W-1:0] anchor_default(mod_e modulation);
    case (modulation)
      MOD_QPSK: return 5'd14;
      MOD_QAM16: return 5'd14;
      MOD_QAM32: return 5'd14;
      MOD_QAM64: return 5'd14;
      MOD_QAM128: return 5'd14;
      MOD_QAM256: return 5'd14;
      MOD_QAM512: return 5'd14;
      default: return 5'd14;
    endcase
  endfunction

  function automatic logic [SHIFT_W-1:0] anchor_shift(logic [SHIFT_W-1:0] field, mod_e modulation);
    return field == '0 ? anchor_default(modulation) : field;
  endfunction

  // CMA STEP AND LEAKAGE BY MODULATION
  function automatic logic signed [STEP_W:0] cma_growth(mod_e modulation);
    case (modulation)
      MOD_QPSK: return -5'sd6;
      MOD_QAM16: return -5'sd4;
      MOD_QAM32: return -5'sd3;
      MOD_QAM64: return -5'sd2;
      MOD_QAM128: return -5'sd1;
      MOD_QAM512: return 5'sd2;
      MOD_QAM1024: return 5'sd4;
      default: return 5'sd0;
    endcase
  endfunction

  function automatic logic [STEP_W-1:0] leak_growth(mod_e modulation);
    case (modulation)
      MOD_QPSK: return 4'd6;
      MOD_QAM16: return 4'd4;
      MOD_QAM32: return 4'd3;
      MOD_QAM64: return 4'd2;
      MOD_QAM128: return 4'd1;
      default: return 4'd0;
    endcase
  endfunction

  // c + m_c held within 0 to 15
  function automatic logic [STEP_W-1:0] cma_step(logic [STEP_W-1:0] base, mod_e modulation);
    logic signed [STEP_W+1:0] sum;
    sum = $signed({2'b00, base}) + (STEP_W + 2)'(cma_growth(modulation));
    if (sum < 0) return '0;
    return sum[STEP_W] ? '1 : sum[STEP_W-1:0];
  endfunction

  // L + m_l, which stays 0 with leakage off
  function automatic logic [SHIFT_W-1:0] leak_shift(logic [STEP_W-1:0] leak, mod_e modulation);
    return leak == '0 ? '0 : SHIFT_W'(leak) + SHIFT_W'(leak_growth(modulation));
  endfunction

  // FFE RESET TAPS
  function automatic ffe_word_t ffe_reset(logic spike);
    ffe_word_t word;
    word = '0;
    if (spike) begin
      word.taps[REF_TAP].re = TAP_ONE;
    end else begin
      for (int tap = 0; tap < NUM_TAPS; tap++) word.taps[tap].re = START_TAP[tap];
    end
    return word;
  endfunction

endpackage
