// Types and constants of the recovery controller.
package sdm_recovery_pkg;

  import sdm_pkg::*;

  // WIDTHS AND CONSTANTS
  localparam int COUNT_W = 16;  // settle, steady and dwell counts
  localparam int TIMER_W = 32;  // attempt timeout and its countdown
  localparam int ATTEMPT_W = 8;  // failed attempts since the last lock
  localparam int COUNTER_W = 16;  // relocks and restarts
  localparam int DOUBLING_W = 4;
  localparam int RESTART_LEAD = 16;  // interpolants between the pair in process and a restart
  localparam int STEADY_SHIFT = 21;  // steady band of the average is [-2^21, 2^21), Rs/2048
  localparam int AVERAGE_SHIFT = 6;  // the average moves 1/64 of the way to LOOP_FREQ a job
  localparam int NARROW_SHIFT = 10;  // and 1/1024 in NARROW
  localparam int R3_AVERAGE_SHIFT = 12;  // the R3 average moves 1/4096 of the way a job
  localparam int SQUARE_STEADY_SHIFT = 22;  // square constellations, raw LOOP_FREQ, Rs/1024
  localparam int RESTART_TIMEOUT = 64;  // jobs in RESTART before the command is sent again
  localparam int MERGE_WINDOW = 64;  // records after a loss of lock that a level step joins
  localparam int MERGE_W = 7;
  localparam int KEPT_ACQ_SHIFT = 2;  // kept taps get 4 x DWELL ACQ jobs
  localparam int CLOSING_STEADY = 64;  // steady jobs of a first window whose loop is closing
  localparam int CLOSING_EXTEND_SHIFT = 1;  // and it runs on for 2 x DWELL jobs
  localparam int RECENTRE_FLOOR = 4096;  // least ACQ jobs before a first window is re-centred
  localparam int NARROW_JOBS = 4096;  // four lock windows of a square constellation
  localparam int GATED_LIMIT_SHIFT = 3;  // the gated phase lasts at most 8 times its length
  localparam int GATED_LIMIT_W = 12 + 4 + GATED_LIMIT_SHIFT;
  localparam int PIN_RUN_W = 9;  // pinned flag acted on from its 512th job in a row
  localparam int HANDOVER_JOBS = 1024;  // first TRACK jobs of 128- and 512-QAM
  localparam int EVT_OFFSET_DEFAULT = 42;
  localparam int CTRL_OFFSET = 4;

  // CENTRE LOAD AT THE NEXT ACQ ENTRY
  typedef enum logic [2:0] {
    LOAD_KEEP     = 3'd0,  // no load, the loop keeps its frequency
    LOAD_STEP     = 3'd1,  // coarse estimate plus the search offset
    LOAD_COARSE   = 3'd2,  // coarse estimate alone
    LOAD_RESOLVED = 3'd3,  // resolved frequency alone, cross constellations
    LOAD_R3       = 3'd4,  // R3_FREQ alone, first search offset of a cross constellation
    LOAD_HOLD     = 3'd5   // no load, not even a stale reload, after a failed gated TRACK
  } load_e;

  // EQUALIZER PHASE IN TRACK
  typedef enum logic [2:0] {
    DD_GATED     = 3'd0,  // EQ_GATED
    DD_FULL      = 3'd1,  // EQ_DD
    DD_FINE      = 3'd2,  // EQ_FINE
    DD_HANDOVER  = 3'd3,  // equalizer as in NARROW, carrier in GEAR_HANDOVER
    DD_MMA       = 3'd4,  // EQ_MMA
    DD_GATED_DFE = 3'd5,  // EQ_GATED_DFE
    DD_SHORT     = 3'd6   // EQ_DD after EQ_GATED_DFE, at most SHORT_DD_JOBS
  } dd_phase_e;

  localparam logic [11:0] PHASE_OFF = 12'hFFF;  // an EQ_PHASE field that turns its phase off
  localparam logic [3:0] MMA_OFF = 4'hF;
  localparam logic [3:0] MMA_DEFAULT = 4'd8;  // 16,000 jobs on 1024-QAM
  localparam int MMA_UNIT = 2000;  // TRACK jobs per unit of EQ_PHASE.MMA
  localparam int SHORT_DD_JOBS = 2000;  // a multiple of 16, compared in units of EQ_PHASE.DWELL

  typedef logic [GATED_LIMIT_W-1:0] gated_limit_t;  // TRACK jobs of the gated phase's limit

  // SAMPLE-SIDE COMMAND HELD UNTIL THE PREVIOUS ONE HAS LANDED
  typedef enum logic [1:0] {
    REQ_RESTART   = 2'd0,  // sample-side restart
    REQ_FULL      = 2'd1,  // full restart
    REQ_TRACK_ON  = 2'd2,
    REQ_TRACK_OFF = 2'd3
  } request_e;

  // JOB CONTROL, USED BY THE SYMBOL-SIDE UNITS
  typedef struct packed {
    logic tau_default;  // programmed tau replaced by the modulation default
    logic signed [PHASE_W-1:0] centre;
    logic centre_load;
    logic freeze;  // carrier loop runs with zero error
    eq_mode_e eq_mode;
    gear_e gear;
    logic qualified;
    state_e state;
  } recovery_ctl_t;

  // ACTIVE CONFIGURATION FIELDS USED BY THE CONTROLLER
  typedef struct packed {
    mod_e modulation;
    logic [PHASE_W-1:0] freq_step;
    logic [3:0] max_failures;
    logic [3:0] max_doublings;
    logic [19:0] timeout;
    logic [15:0] settle;
    logic [15:0] dwell;
  } recovery_cfg_t;

  // STATUS MIRROR FIELDS
  typedef struct packed {
    logic [COUNTER_W-1:0] restarts;
    logic [COUNTER_W-1:0] relocks;
    logic [ATTEMPT_W-1:0] attempts;
    logic los;
    state_e state;
  } recovery_status_t;

  // CONTEXT WORD READ AT ISSUE
  typedef struct packed {
    dd_phase_e eq_phase;  // used in TRACK
    logic kept;  // lock has been qualified since the equalizer was last reset
    logic tau_default;
    logic signed [PHASE_W-1:0] centre;
    logic centre_load;
    logic qualified;
    state_e state;
  } control_word_t;  // 42 bits

  // CONTEXT WORD READ NEAR THE DECISION
  typedef struct packed {
    logic signed [PHASE_W-1:0] r3_average;  // leaky average of R3_FREQ
    logic r3_running;  // the average runs, from the first ACQ job on
    dd_phase_e eq_phase;
    logic [COUNT_W-1:0] phase_count;  // TRACK jobs in the present equalizer phase
    logic [PIN_RUN_W-1:0] pin_run;  // jobs in a row with the carrier's pinned flag, saturating
    logic kept;
    logic [MERGE_W-1:0] merge;  // jobs left in which a level step joins the last loss of lock
    logic doubled;  // that loss of lock doubled the timeout
    logic signed [PHASE_W-1:0] average;  // leaky average of LOOP_FREQ in ACQ and NARROW
    logic signed [PHASE_W-1:0] anchor;  // average the ACQ steady check compares with
    logic signed [PHASE_W-1:0] coarse;  // COARSE_FREQ of the last SETTLE job
    logic negative;  // sign of the present search offset
    logic [PHASE_W-1:0] magnitude;  // search offset magnitude
    logic [COUNTER_W-1:0] restarts;
    logic [COUNTER_W-1:0] relocks;
    logic [ATTEMPT_W-1:0] attempts;
    logic [DOUBLING_W-1:0] doublings;
    logic [TIMER_W-1:0] limit;  // attempt timeout in force
    logic [TIMER_W-1:0] remaining;  // symbols left in the attempt, 0 is off
    logic [COUNT_W-1:0] count;
    logic sent;  // a command is out and the pair it names is not yet processed
    logic [ICOUNT_W-1:0] landing;  // count of the last command sent
    logic held;
    request_e held_kind;
    load_e load;
    logic tau_default;
    logic full;  // the pending restart is a full one
    logic gap;
    logic qualified;
    state_e state;
  } history_word_t;  // 345 bits

  // JOB FIELDS CARRIED THROUGH THE PIPELINE
  typedef struct packed {
    logic [ICOUNT_W-1:0] icount;
    logic control_err;
    logic step;  // level step from the AGC
    logic gap;
    logic los;
    logic sparity;
    logic restart;  // mid interpolant carries the sample-side restart flag
    logic reinit;
    logic [CH_W-1:0] ch;
  } job_info_t;

  typedef struct packed {
    logic [ICOUNT_W-1:0] icount;
    logic step;
    logic gap;
    logic los;
    logic sparity;
    logic restart;
  } decision_info_t;

  // STAGE 1 RESULTS, REGISTERED FOR THE DECISION
  typedef struct packed {
    history_word_t history;
    decision_info_t job;
    logic symbol_parity;
    logic [COUNT_W-1:0] count_inc;
    logic dwell_done;  // count + 1 reaches DWELL
    logic dwell_one;
    logic qualify_done;  // count + 1 reaches max(DWELL, QUALIFY_FLOOR)
    logic settle_done;
    logic restart_due;  // the RESTART wait reaches its timeout
    logic landed;  // the pair named by the last command sent
    logic steady;
    logic stale;  // coarse estimate more than FREQ_STEP from the loop frequency
    logic expired;
    logic kept_overdue;  // 4 x DWELL jobs since ACQ entry, the bound of an ACQ attempt
    logic closing;  // a first window of 32- or 128-QAM runs on past that bound
    logic recentre;  // a first square window at max(4 x DWELL, RECENTRE_FLOOR), estimate moved
    logic narrow_over;  // count + 1 reaches NARROW_JOBS
    logic [TIMER_W-1:0] remaining_dec;
    logic [TIMER_W-1:0] limit_double;
    logic [DOUBLING_W-1:0] doublings_inc;
    logic [PHASE_W-1:0] magnitude_up;  // next positive offset's magnitude
    logic magnitude_zero;
    logic r3_next;  // the next window of a cross constellation is centred on R3_FREQ
    logic [ATTEMPT_W-1:0] attempts_inc;
    logic escalate;
    logic [COUNTER_W-1:0] relocks_inc;
    logic [COUNTER_W-1:0] restarts_inc;
    logic [ATTEMPT_W-1:0] attempts_dec;
    logic [DOUBLING_W-1:0] doublings_dec;
    logic [TIMER_W-1:0] limit_half;
    logic can_double;
    logic [PHASE_W-1:0] magnitude_back;  // previous negative offset's magnitude
    logic [MERGE_W-1:0] merge_dec;
    logic [PHASE_W-1:0] addend;  // next offset in ACQ, pending offset elsewhere
    logic carry;
    logic [19:0] timeout;
    logic [COUNT_W-1:0] phase_count_inc;
    logic phase_done;  // phase count + 1 reaches the present phase's length
    logic gated_over;  // phase count + 1 reaches the gated phase's limit
    logic gated_skip;
    logic dwell_never;
    logic mma_start;  // a gated start on this job begins with the multimodulus phase
    logic eq_diverge;
    logic car_alias;
    logic car_beyond;  // applied frequency outside FREQ_LIMIT
    logic car_pinned;  // integrator held at the window edge for 2^PIN_RUN_W jobs
    logic [PIN_RUN_W-1:0] pin_run_inc;
    logic car_starvation;
    logic signed [PHASE_W-1:0] average_base;  // the average, or LOOP_FREQ on the first ACQ job
    logic signed [PHASE_W-1:0] average_move;
    logic signed [PHASE_W-1:0] coarse_freq;
    logic signed [PHASE_W-1:0] centre_base;  // coarse estimate, resolved frequency or R3_FREQ
    logic signed [PHASE_W-1:0] r3_average_base;  // the R3 average, or R3_FREQ before it runs
    logic signed [PHASE_W-1:0] r3_average_move;
    logic cross_mod;  // 32-, 128- or 512-QAM
    logic track_centre;  // 128- or 512-QAM, TRACK entry loads the NARROW average
    logic mer_ok;
    logic mer_loss;
    logic lock_pass;
    logic lock_fail;
    logic false_lock;
    logic phase_hit;
    logic cycle_slip;
    logic quad_jump;
    logic runaway;
  } decision_in_t;

  // EQUALIZER PHASE DEFAULTS, UNITS OF 16 SYMBOLS
  function automatic logic [11:0] gated_default(input mod_e modulation);
    case (modulation)
      MOD_QAM1024: return 12'd125;
      default: return PHASE_OFF;
    endcase
  endfunction

  function automatic logic [11:0] dwell_default(input mod_e modulation);
    case (modulation)
      MOD_QAM1024: return 12'd375;
      default: return PHASE_OFF;
    endcase
  endfunction

  // The multimodulus phase runs on 1024-QAM only
  function automatic logic [3:0] mma_length(input mod_e modulation, input logic [3:0] field);
    if (modulation != MOD_QAM1024) return MMA_OFF;
    return field == '0 ? MMA_DEFAULT : field;
  endfunction

  // STATE CODE 7 IS TAKEN AS INIT
  function automatic state_e decode_state(input state_e state);
    return (state == ST_INIT || state > ST_RESTART) ? ST_INIT : state;
  endfunction

  function automatic recovery_ctl_t control_of(input control_word_t word);
    recovery_ctl_t ctl;
    ctl.state = decode_state(word.state);
    ctl.qualified = word.qualified;
    ctl.centre = word.centre;
    ctl.centre_load = word.centre_load;
    ctl.tau_default = word.tau_default;
    case (ctl.state)
      ST_ACQ: begin
        ctl.gear = GEAR_ACQ;
        ctl.eq_mode = word.kept ? EQ_FREEZE : EQ_CMA;
        ctl.freeze = 1'b0;
      end
      ST_NARROW: begin
        ctl.gear = GEAR_NARROW;
        ctl.eq_mode = word.kept ? EQ_FREEZE : EQ_CMA;
        ctl.freeze = 1'b0;
      end
      ST_SETTLE: begin
        ctl.gear = GEAR_ACQ;
        ctl.eq_mode = word.kept ? EQ_FREEZE : EQ_CMA;
        ctl.freeze = 1'b1;
      end
      ST_TRACK: begin
        ctl.gear = word.eq_phase == DD_HANDOVER ? GEAR_HANDOVER : GEAR_TRACK;
        case (word.eq_phase)
          DD_GATED: ctl.eq_mode = EQ_GATED;
          DD_FINE: ctl.eq_mode = EQ_FINE;
          DD_MMA: ctl.eq_mode = EQ_MMA;
          DD_GATED_DFE: ctl.eq_mode = EQ_GATED_DFE;
          DD_HANDOVER: ctl.eq_mode = word.kept ? EQ_FREEZE : EQ_CMA;
          default: ctl.eq_mode = EQ_DD;
        endcase
        ctl.freeze = 1'b0;
      end
      ST_HOLD, ST_RESTART: begin
        ctl.gear = GEAR_ACQ;
        ctl.eq_mode = EQ_FREEZE;
        ctl.freeze = 1'b1;
      end
      default: begin
        ctl.gear = GEAR_ACQ;
        ctl.eq_mode = EQ_CMA;
        ctl.freeze = 1'b1;
      end
    endcase
    return ctl;
  endfunction

endpackage
