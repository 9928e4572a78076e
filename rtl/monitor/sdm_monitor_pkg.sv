// Widths, constants and interface types of the lock and quality monitor.
package sdm_monitor_pkg;

  import sdm_pkg::*;

  // ERROR POWER AND AVERAGES
  localparam int POWER_W = 26;  // |e|^2 saturates at 2^26 - 1
  localparam int ACC_W = 32;  // both averages, 2^shift times the mean
  localparam int MER_SHIFT = 6;  // time constant of the MER average, symbols as a power of two
  localparam int LONG_SHIFT = 12;  // time constant of the long-term average
  localparam int CLIP_SHIFT = LONG_SHIFT - 2;  // clip input of the long average at 4x its mean
  localparam int LONG_COPY_SHIFT = LONG_SHIFT - MER_SHIFT;  // MER scale to long scale

  // REFERENCE GEAR
  localparam int GEAR_W = 3;
  localparam int GEAR_TOP = 7;  // last gear, held until the lock is lost
  localparam int GEAR_BASE_SHIFT = 5;  // burst reference time constant at gear 0
  localparam int BURST_LIMIT_GEAR = 5;  // first gear of the two-term burst limit

  // FAST DETECTORS
  localparam int HIT_WINDOW = 32;  // symbols per window, two windows half a window apart
  localparam int HIT_PHASE_W = 5;  // low bits of the job count
  localparam int HIT_SUM_W = 31;  // window sum of |e|^2
  localparam int HIT_COUNT_W = 4;  // large outer errors, saturating
  localparam int HIT_RATIO_SHIFT = 11;  // threshold is trunc(ratio x long, 11)
  localparam int HIT_PRODUCT_W = 40;

  // BURST DETECTOR
  localparam int BURST_SHIFT = 8;  // time constant of the burst reference, jobs as a power of two
  localparam int BURST_CLIP_SHIFT = BURST_SHIFT - 2;  // clip input of the reference at 4x its mean
  localparam int BURST_COPY_SHIFT = BURST_SHIFT - MER_SHIFT;  // MER scale to reference scale
  localparam int BURST_LIMIT_SHIFT = 10;  // top-gear limit, (3 x ratio x reference) / 2^10

  // SINGLE-SYMBOL TEST
  localparam int SINGLE_SHIFT = 7;  // one error power above 32 times the long-term mean
  localparam int PAIR_SHIFT = 8;  // two in a row above 16 times the long-term mean

  // DRIFT DETECTOR
  localparam int BIAS_TERM_W = 22;  // e_Q a_I - e_I a_Q
  localparam int BIAS_SUM_W = 27;  // window sum of the tangential term, signed
  localparam int WEIGHT_W = 11;  // a_I^2 + a_Q^2
  localparam int ENERGY_W = 16;  // window sum of the decision energy
  localparam int DRIFT_BIAS_W = 8;
  localparam int JUMP_SHIFT = 3;  // window power above 16 times the long-term mean
  localparam int RISE_SHIFT = 5;  // window power above 4 times the long-term mean
  localparam int PART_SHIFT = 2;  // a quarter of the phase bound, taken with the power rise

  // LAG DETECTOR
  localparam int LAG_SHIFT = 6;  // time constant of both averages, jobs as a power of two
  localparam int LAG_SUM_W = BIAS_TERM_W + LAG_SHIFT;  // average of the tangential term, signed
  localparam int LAG_ENERGY_W = WEIGHT_W + LAG_SHIFT;  // average of the decision energy
  localparam int LAG_SCALE_SHIFT = 2;  // the bound multiplies the energy average over 4
  localparam int LAG_BOUND_W = 8;
  localparam int LAG_RISE_SHIFT = 5;  // power average above twice the long-term mean
  localparam int SURGE_SHIFT = 4;  // power average above 4 times the long-term mean

  // FOURTH-POWER LOCK DETECTOR
  localparam int JOB_COUNT_W = 13;  // job count modulo 8192
  localparam int QUAD_W = 16;  // saturated operands of both squarings
  localparam int QUAD_SUM_W = 32;  // lock window sum, signed
  localparam int LOCK_SHORT = 10;  // window of QPSK and the square constellations, log2 jobs
  localparam int LOCK_LONG = 13;  // window of the cross constellations
  localparam int LOCK_COUNT_W = LOCK_LONG;  // NARROW and TRACK jobs of the lock window
  localparam int HIT_QUAD_SHIFT = 5;  // hit window terms, log2 of its length

  // RING OCCUPANCY
  localparam int OCC_WINDOW = 32;  // outer decisions per window
  localparam int OCC_COUNT_W = 5;
  localparam int OCC_SCALE_SHIFT = 3;  // count x 8 is UQ0.8
  localparam int RADIUS_W = 8;  // UQ3.5 level spacings
  localparam int RADIUS_SQ_W = 26;  // squared radius in LSB^2

  // QUALIFICATION
  localparam int DWELL_W = 16;

  // SLIP TRACKER
  localparam int REF_FRAC_W = 16;  // fraction bits of the reference frequency
  localparam int REF_FREQ_W = PHASE_W + REF_FRAC_W;
  localparam int REF_PROP_SHIFT = 10;  // reference phase pulls in by d / 2^10
  localparam int REF_INTEG_SHIFT = 6;  // reference frequency moves by d / 2^22 carrier units
  localparam int QUADRANT_W = 2;
  localparam int SETTLE_W = 6;  // a quadrant is settled after 63 jobs within 11.25 degrees
  localparam int SLIP_COUNT_W = 16;

  // EXTERNAL LATENCY DEFAULTS, IN CYCLES
  localparam int CTRL_OFFSET_DEFAULT = 4;  // job state and configuration
  localparam int A_OFFSET_DEFAULT = 25;  // slicer decision and error
  localparam int PHASE_OFFSET_DEFAULT = 42;  // carrier status
  localparam int OUT_LATENCY = 14;  // outputs after the slicer error

  // PER-JOB CONFIGURATION FIELDS USED BY THE UNIT
  typedef struct packed {
    logic [7:0] occ_thresh;  // UQ0.8
    logic [RADIUS_W-1:0] occ_radius;
    logic [DWELL_W-1:0] dwell;
    logic [MER_W-1:0] mer_loss;
    logic [MER_W-1:0] mer_lock;
    mod_e modulation;
  } monitor_cfg_t;

  // HIT_DETECT BITS 19:0
  typedef struct packed {
    logic [HIT_COUNT_W-1:0] outer_needed;
    logic [RADIUS_W-1:0] outer_thresh;  // UQ3.5 level spacings
    logic [7:0] ratio;  // UQ4.4
  } hit_detect_t;

  // CONTEXT SLICES OF ONE CHANNEL, BOTH RAM 8
  typedef struct packed {
    logic [ACC_W-1:0] burst_ref;  // 256 times the mean error power
    logic [POWER_W-1:0] previous_power;  // error power of the job before
    logic [POWER_W-1:0] earlier_power;  // error power two jobs before
    logic loud_last;  // the previous job's error power was above the pair limit
    logic [LAG_ENERGY_W-1:0] lag_energy;
    logic signed [LAG_SUM_W-1:0] lag_bias;
    logic outer_b;  // an outer decision came in the hit window
    logic outer_a;
    logic [ENERGY_W-1:0] energy_b;  // decision energy sums of the hit windows
    logic [ENERGY_W-1:0] energy_a;
    logic signed [BIAS_SUM_W-1:0] bias_b;  // tangential error sums of the hit windows
    logic signed [BIAS_SUM_W-1:0] bias_a;
    logic [7:0] occupancy;  // last complete window
    logic [OCC_COUNT_W-1:0] occ_within;
    logic [OCC_COUNT_W-1:0] occ_outer;
    logic [HIT_COUNT_W-1:0] big_b;
    logic [HIT_COUNT_W-1:0] big_a;
    logic [HIT_SUM_W-1:0] sum_b;
    logic [HIT_SUM_W-1:0] sum_a;
    logic signed [QUAD_SUM_W-1:0] quad_b;  // fourth-power sums of the hit windows
    logic signed [QUAD_SUM_W-1:0] quad_a;
    logic signed [QUAD_SUM_W-1:0] quad_sum;
    logic [LOCK_COUNT_W-1:0] lock_jobs;  // jobs of the lock window so far
    logic [JOB_COUNT_W-1:0] job_count;
    logic locked;
    logic [DWELL_W-1:0] dwell;
    logic [GEAR_W-1:0] gear;
    logic [ACC_W-1:0] long_avg;
    logic [ACC_W-1:0] mer_avg;
  } level_ctx_t;  // 512 bits

  typedef struct packed {
    logic [SLIP_COUNT_W-1:0] jumps;
    logic [SLIP_COUNT_W-1:0] slips;
    logic [SETTLE_W-1:0] settle_count;  // jobs in a row within 11.25 degrees, saturating
    logic slipped_down;  // last slip was down and the phase has not settled since
    logic slipped_up;
    logic [QUADRANT_W-1:0] settled;  // quadrant of the last settled lock
    logic [QUADRANT_W-1:0] quadrant;  // quadrant after the slips so far
    logic signed [REF_FREQ_W-1:0] ref_freq;
    logic [PHASE_W-1:0] ref_phase;  // reference for last_phase
    logic armed;  // the reference is valid
    logic last_track;  // previous job was in TRACK
    logic signed [PHASE_W-1:0] last_freq;
    logic [PHASE_W-1:0] last_phase;
  } slip_ctx_t;  // 190 bits

  // OUTER ODD LEVEL PER MODULATION
  localparam logic [DEC_W-2:0] OUTER_LEVEL[8] = '{
      5'd1,
      5'd3,
      5'd5,
      5'd7,
      5'd11,
      5'd15,
      5'd23,
      5'd31
  };

  function automatic logic [DEC_W-2:0] outer_level(mod_e modulation);
    return OUTER_LEVEL[modulation];
  endfunction

  // Right shift that brings the largest point of the constellation below 2^15
  localparam logic [3:0] QUAD_SHIFT[8] = '{4'd5, 4'd8, 4'd9, 4'd10, 4'd11, 4'd12, 4'd13, 4'd14};

  function automatic logic [3:0] quad_shift(mod_e modulation);
    return QUAD_SHIFT[modulation];
  endfunction

  // Cross constellations have a third of the fourth moment, so eight times the window
  function automatic logic cross_window(mod_e modulation);
    return modulation == MOD_QAM32 || modulation == MOD_QAM128 || modulation == MOD_QAM512;
  endfunction

  // Half the lock window sum of a noiseless correct lock
  localparam logic [QUAD_SUM_W-1:0] QUAD_HALF[8] = '{
      32'd134217728,
      32'd35651584,
      32'd9961472,
      32'd35782656,
      32'd9994240,
      32'd35790848,
      32'd9996288,
      32'd35791360
  };

  function automatic logic [QUAD_SUM_W-1:0] quad_half(mod_e modulation);
    return QUAD_HALF[modulation];
  endfunction

  // Drift phase bound in 2^-9 rad, 0.9 of the angle at which an outer point leaves its cell
  localparam logic [DRIFT_BIAS_W-1:0] DRIFT_BIAS[8] = '{
      8'd255,
      8'd154,
      8'd92,
      8'd66,
      8'd42,
      8'd31,
      8'd20,
      8'd15
  };

  function automatic logic [DRIFT_BIAS_W-1:0] drift_bias(mod_e modulation);
    return DRIFT_BIAS[modulation];
  endfunction

  // A window without an outer decision is a level step down, on 32-QAM only
  localparam logic [7:0] DRIFT_OUTER = 8'b0000_0100;

  function automatic logic drift_outer(mod_e modulation);
    return DRIFT_OUTER[modulation];
  endfunction

  // Decision energy bounds of a window, each tail 1e-10 for uniform symbols
  localparam logic [ENERGY_W-1:0] DRIFT_LOW[8] = '{
      16'd0,
      16'd128,
      16'd256,
      16'd512,
      16'd1016,
      16'd2040,
      16'd4080,
      16'd8176
  };

  function automatic logic [ENERGY_W-1:0] drift_low(mod_e modulation);
    return DRIFT_LOW[modulation];
  endfunction

  localparam logic [ENERGY_W-1:0] DRIFT_HIGH[8] = '{
      16'd65535,
      16'd512,
      16'd1000,
      16'd2304,
      16'd4280,
      16'd9456,
      16'd17416,
      16'd38064
  };

  function automatic logic [ENERGY_W-1:0] drift_high(mod_e modulation);
    return DRIFT_HIGH[modulation];
  endfunction

  // Lag phase bound in 2^-11 rad, 0.21 of the angle at which an outer point leaves its cell
  localparam logic [LAG_BOUND_W-1:0] LAG_BOUND[8] = '{
      8'd255,
      8'd143,
      8'd86,
      8'd61,
      8'd39,
      8'd29,
      8'd19,
      8'd14
  };

  function automatic logic [LAG_BOUND_W-1:0] lag_bound(mod_e modulation);
    return LAG_BOUND[modulation];
  endfunction

endpackage
