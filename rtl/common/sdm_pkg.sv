// Types, widths and codes shared by every unit of the demodulator.
package sdm_pkg;

  // CHANNELS AND CLOCK
  localparam int NUM_CH = 32;
  localparam int CH_W = 5;

  // SAMPLE AND SYMBOL GRID
  localparam int ADC_W = 12;  // channelizer I and Q
  localparam int DATA_W = 16;  // samples, interpolants, symbols
  localparam int LEVEL_SHIFT = 9;  // odd level 2k+1 sits at (2k+1) << 9
  localparam int DEC_W = 6;  // signed odd level, -31 to +31
  localparam int ERR_W = 16;

  // NCOS AND LOOPS
  localparam int TNCO_W = 32;  // timing increment, UQ4.28 input samples per T/4
  localparam int TNCO_FRAC_W = 28;
  localparam int PHASE_W = 32;  // carrier phase, one turn is 2^32
  localparam int TSNAP_W = 12;  // timing integrator snapshot carried in-band
  localparam int MU_W = 16;  // Farrow interpolation phase
  localparam int TLOOP_W = 24;  // timing loop output, signed NCO_INC LSBs
  localparam int ICOUNT_W = 8;  // T/2 interpolant count, wraps
  localparam int SEQ_W = 2;  // job count of a channel, wraps
  localparam int TAU_W = 16;  // UQ6.10 in level units
  localparam int MER_W = 16;  // dB, UQ8.8

  // FIFO DEPTHS
  localparam int INGEST_DEPTH = 32;
  localparam int INTERP_DEPTH = 8;
  localparam int HOLD_DEPTH = 64;
  localparam int OUT_FIFO_DEPTH = 64;

  // LOCK QUALIFICATION
  localparam int QUALIFY_FLOOR_DEFAULT = 1024;  // least TRACK dwell of a lock, whatever DWELL

  // SCHEDULER SPACING
  localparam int SAMPLE_SPACING = 20;  // cycles between jobs of one channel
  localparam int SYMBOL_SPACING = 48;

  // RUN-TIME MODES
  typedef enum logic [2:0] {
    MOD_QPSK    = 3'd0,
    MOD_QAM16   = 3'd1,
    MOD_QAM32   = 3'd2,
    MOD_QAM64   = 3'd3,
    MOD_QAM128  = 3'd4,
    MOD_QAM256  = 3'd5,
    MOD_QAM512  = 3'd6,
    MOD_QAM1024 = 3'd7
  } mod_e;

  typedef enum logic [1:0] {
    RATE_UP2    = 2'd0,  // halfband x2, above 3.5 Msym/s
    RATE_BYPASS = 2'd1,  // 1.75 to 3.5 Msym/s
    RATE_DOWN2  = 2'd2   // halfband /2, below 1.75 Msym/s
  } rate_plan_e;

  typedef enum logic [1:0] {
    DET_PD  = 2'd0,  // polarity decision, power gated
    DET_CPD = 2'd1,  // conditional polar decision, ring weighted
    DET_DD  = 2'd2   // decision directed
  } det_e;

  typedef enum logic [2:0] {
    ST_INIT    = 3'd0,
    ST_SETTLE  = 3'd1,
    ST_ACQ     = 3'd2,
    ST_NARROW  = 3'd3,
    ST_TRACK   = 3'd4,
    ST_HOLD    = 3'd5,
    ST_RESTART = 3'd6
  } state_e;

  typedef enum logic [1:0] {
    GEAR_ACQ      = 2'd0,
    GEAR_NARROW   = 2'd1,
    GEAR_TRACK    = 2'd2,
    GEAR_HANDOVER = 2'd3   // NARROW detector at TRACK gains
  } gear_e;

  typedef enum logic [2:0] {
    EQ_FREEZE    = 3'd0,
    EQ_CMA       = 3'd1,
    EQ_DD        = 3'd2,  // full DD, DFE on
    EQ_GATED     = 3'd3,  // DD where the blind error agrees in sign, DFE off
    EQ_FINE      = 3'd4,  // full DD, DD steps shifted down by the fine shift
    EQ_MMA       = 3'd5,  // multimodulus error of q on the FFE and the DFE
    EQ_GATED_DFE = 3'd6   // EQ_GATED with the DFE on the slicer error
  } eq_mode_e;

  // EQUALIZER PHASES, THE EQ_PHASE REGISTER
  typedef struct packed {
    logic [3:0]  mma;    // units of 2,000 symbols of EQ_MMA on 1024-QAM, 15 never
    logic [3:0]  fine;   // extra DD step shift in EQ_FINE, 15 adds none
    logic [11:0] dwell;  // units of 16 symbols from EQ_DD to EQ_FINE, 0xFFF never
    logic [11:0] gated;  // units of 16 symbols of EQ_GATED at TRACK entry, 0xFFF skips it
  } eq_phase_t;  // a field of 0 selects the modulation's default

  // EVENTS, ALSO THE STICKY AND INTERRUPT BIT POSITIONS
  localparam int NUM_EVT = 16;
  typedef enum logic [3:0] {
    EVT_LOCK          = 4'd0,
    EVT_LOSS_OF_LOCK  = 4'd1,
    EVT_FALSE_LOCK    = 4'd2,
    EVT_PHASE_HIT     = 4'd3,
    EVT_LOS           = 4'd4,
    EVT_OVERFLOW      = 4'd5,
    EVT_ALIAS         = 4'd6,
    EVT_STARVATION    = 4'd7,
    EVT_DIVERGENCE    = 4'd8,
    EVT_RUNAWAY       = 4'd9,
    EVT_SAMPLE_PARITY = 4'd10,
    EVT_SYMBOL_PARITY = 4'd11,
    EVT_RESTART       = 4'd12,
    EVT_CYCLE_SLIP    = 4'd13,
    EVT_QUAD_JUMP     = 4'd14,
    EVT_LEVEL_STEP    = 4'd15
  } event_e;

  // CHANNELIZER SAMPLE AND INGEST FIFO WORD
  typedef struct packed {
    logic signed [ADC_W-1:0] q;
    logic signed [ADC_W-1:0] i;
  } adc_sample_t;

  typedef struct packed {
    logic los;  // loss of signal at this sample
    logic gap;  // samples were dropped ahead of this one
    adc_sample_t sample;
  } ingest_word_t;  // 26 bits

  // TIMING NCO STEP, WORKED OUT AT ISSUE
  typedef struct packed {
    logic [MU_W-1:0] mu1;  // phase of the second interpolant
    logic [1:0] base1;  // its Farrow input offset, see the timing NCO
    logic [MU_W-1:0] mu0;  // phase of the first interpolant
    logic [1:0] base0;
    logic [1:0] owed;  // T/4 interpolants this job produces, 0 to 2
    logic t4_phase;  // T/4 count parity before this job
    logic [1:0] farrow_new;  // new Farrow input samples this job delivers
  } nco_step_t;

  // SAMPLE JOB, ISSUED BY THE SAMPLE SCHEDULER
  typedef struct packed {
    ingest_word_t word;  // zero on a repeat job
    nco_step_t nco;
    logic first_ontime;  // phase of the first T/2 output of this job
    logic restart;  // first job after a sample-side restart
    logic track;  // the channel's tracking bit, TRACK gears
    logic repeat_job;  // no FIFO pop, interpolants only
    logic reinit;  // units take reset values in place of their read
    logic [SEQ_W-1:0] seq;
    logic [CH_W-1:0] ch;
  } sample_job_t;

  // SAMPLE BETWEEN SAMPLE-SIDE UNITS
  typedef struct packed {
    logic step;  // the AGC detected a level step before this job
    logic signed [DATA_W-1:0] q;
    logic signed [DATA_W-1:0] i;
    logic sparity;  // a unit found bad parity on this job
    logic los;
    logic gap;
    nco_step_t nco;
    logic first_ontime;
    logic restart;
    logic track;
    logic repeat_job;
    logic reinit;
    logic [SEQ_W-1:0] seq;
    logic [CH_W-1:0] ch;
  } sample_flow_t;

  // TIMING LOOP OUTPUT, RETURNED TO THE SCHEDULER
  typedef struct packed {
    logic signed [TLOOP_W-1:0] value;  // added to the nominal increment
    logic [SEQ_W-1:0] seq;  // job that produced it, applied from seq + 3
    logic [CH_W-1:0] ch;
  } timing_loop_t;

  // SAMPLE-SIDE COMMAND, SENT BY THE SYMBOL SIDE
  typedef enum logic [1:0] {
    CMD_RESTART   = 2'd0,
    CMD_TRACK_ON  = 2'd1,
    CMD_TRACK_OFF = 2'd2
  } sample_cmd_e;

  typedef struct packed {
    sample_cmd_e kind;
    logic [ICOUNT_W-1:0] count;  // interpolant count where it lands
    logic [CH_W-1:0] ch;
  } sample_cmd_t;

  // T/2 INTERPOLANT, THE INTERPOLANT FIFO WORD
  typedef struct packed {
    logic step;  // level step from the AGC
    logic [TSNAP_W-1:0] tsnap;  // timing integrator snapshot
    logic timing_lock;
    logic restart;  // first interpolant after a sample-side restart
    logic sparity;  // sample context parity error on this interpolant
    logic los;
    logic gap;
    logic ontime;  // 1 on-time, 0 mid-symbol
    logic signed [DATA_W-1:0] q;
    logic signed [DATA_W-1:0] i;
  } t2_sample_t;  // 51 bits

  // SYMBOL JOB, ISSUED BY THE SYMBOL SCHEDULER
  typedef struct packed {
    t2_sample_t ontime;
    t2_sample_t mid;
    logic [ICOUNT_W-1:0] icount;  // T/2 count of the mid interpolant
    logic reinit;
    logic [CH_W-1:0] ch;
  } symbol_job_t;

  // OUTPUT RECORD, AXI4-STREAM TDATA
  localparam int OUT_TDATA_W = 96;
  typedef struct packed {
    logic [7:0] reserved;  // zero
    logic quad_jump;
    logic cycle_slip;
    logic gap;
    logic eq_dd;
    logic timing_lock;
    logic carrier_lock;
    logic valid;
    logic [CH_W-1:0] ch;
    logic signed [ERR_W-1:0] err_q;
    logic signed [ERR_W-1:0] err_i;
    logic signed [DEC_W-1:0] dec_q;
    logic signed [DEC_W-1:0] dec_i;
    logic signed [DATA_W-1:0] eq_q;
    logic signed [DATA_W-1:0] eq_i;
  } out_record_t;  // 96 bits

  // PER-CHANNEL CONFIGURATION, PENDING AND ACTIVE COPIES
  typedef struct packed {
    logic [15:0] los_timeout;  // units of 64 cycles, 0 disables
    logic [15:0] los_power;  // short-window power threshold
    logic [15:0] scurve_phase;  // fixed phase, one turn is 2^16
    logic [PHASE_W-1:0] freq_limit;  // largest accepted |carrier frequency|
    logic [PHASE_W-1:0] freq_window;  // search window half-width
    logic [PHASE_W-1:0] freq_step;  // step between attempts
    logic [3:0] max_failures;  // failed attempts before full restart
    logic [3:0] max_doublings;  // cap on attempt timeout doublings
    logic [19:0] timeout;  // first attempt timeout, symbols
    logic [15:0] settle;  // symbols in SETTLE
    logic [15:0] dwell;  // symbols above threshold to qualify lock
    logic [MER_W-1:0] mer_loss;  // dB
    logic [MER_W-1:0] mer_lock;  // dB
    logic [7:0] occ_thresh;  // ring occupancy needed, UQ0.8
    logic [7:0] occ_radius;  // distance to an outer point, UQ3.5 levels
    logic [7:0][3:0] ring_weight;  // CPD weights per ring class, UQ1.3
    logic [TAU_W-1:0] tau_narrow;
    logic [TAU_W-1:0] tau_acq;
    logic [TNCO_W-1:0] nco_inc;  // nominal timing increment
    det_e scurve_det;
    logic scurve;  // loop open, fixed phase, one detector forced
    det_e acq_det;
    logic [1:0] profile;  // global gain profile
    rate_plan_e rate_plan;
    mod_e modulation;
    logic enable;
  } ch_cfg_t;

  // STATUS MIRROR ENTRY, WRITTEN AS EACH SYMBOL COMPLETES
  typedef struct packed {
    logic [7:0] occupancy;
    logic [15:0] restarts;
    logic [15:0] relocks;
    logic [15:0] quad_jumps;
    logic [15:0] slips;
    logic [63:0] det_sumsq;
    logic [31:0] det_sum;
    logic [31:0] det_active;
    logic [31:0] det_symbols;
    logic [PHASE_W-1:0] loop_freq;
    logic [PHASE_W-1:0] coarse_freq;
    logic [MER_W-1:0] mer;
    logic [7:0] attempts;
    logic los;
    logic valid;
    logic eq_dd;
    logic timing_lock;
    logic carrier_lock;
    state_e state;
  } status_t;

  // GLOBAL GAIN PROFILE, LOOP GAINS AS RIGHT SHIFTS
  typedef struct packed {
    logic [4:0] track_ki;
    logic [4:0] track_kp;
    logic [4:0] narrow_ki;
    logic [4:0] narrow_kp;
    logic [4:0] acq_ki;
    logic [4:0] acq_kp;
  } gain_profile_t;

endpackage
