// Context word, formats and per-modulation tables of the AGC.
package sdm_agc_pkg;

  // STATE FORMATS
  localparam int AGC_DC_W = 24;  // Q12.12 input LSBs
  localparam int AGC_PHASE_W = 28;  // Q0.28
  localparam int AGC_IQ_GAIN_W = 28;  // UQ1.27
  localparam int AGC_GAIN_W = 30;  // UQ7.23
  localparam int AGC_AGE_W = 20;  // samples that updated the loops, saturating
  localparam int AGC_SHIFT_W = 5;  // a programmed shift of up to 15 plus a gear of up to 7

  // LEVEL-STEP DETECTOR FORMATS
  localparam int AGC_QUARTER_W = 6;  // T/4 interpolants in a block of 16 symbols
  localparam int AGC_ACC_W = 22;  // block sums, saturating
  localparam int AGC_RUN_W = 4;  // blocks in a row outside the ratio
  localparam int AGC_POWER_W = 12;  // p_n, UQ4.8 of 2^S
  localparam int AGC_TARGET_NORM_W = 9;  // T_n in the units of p_n
  localparam int AGC_RATIO_W = 8;
  localparam int AGC_THRESH_W = 11;  // h_up, h_down
  localparam int AGC_LEVEL_W = 13;  // p_n - h, signed
  localparam int AGC_UP_FRAC = 6;  // UP is UQ2.6
  localparam int AGC_DOWN_FRAC = 8;  // DOWN is UQ0.8
  localparam int AGC_ARM_BLOCKS = 4;  // blocks in a row near the target that arm the detector
  localparam int AGC_ARM_GEAR = 2;  // any block inside the ratio arms from an age of 2^(k_agc + 2)

  // SIGNAL PATH WIDTHS
  localparam int AGC_D_W = 17;  // DC removed, sixteenths of an input LSB
  localparam int AGC_VQ_W = 18;  // Q after the gain correction
  localparam int AGC_COEF_W = 16;  // top bits of p and c used by the multipliers
  localparam int AGC_G_W = 24;  // top bits of g used by the multipliers
  localparam int AGC_ERR_W = 16;  // normalized loop errors, Q4.12
  localparam int AGC_TARGET_W = 28;

  // FIXED SHIFTS
  localparam int AGC_DC_FRAC = 8;  // dc fraction bits beyond those of d
  localparam int AGC_PHASE_PROD_SHIFT = 16;
  localparam int AGC_IQ_GAIN_PROD_SHIFT = 15;
  localparam int AGC_GAIN_PROD_SHIFT = 17;
  localparam int AGC_PHASE_STEP_SHIFT = 16;  // e_phase to p LSBs
  localparam int AGC_IQ_GAIN_STEP_SHIFT = 15;  // e_gain to c LSBs
  localparam int AGC_GAIN_STEP_SHIFT = 6;  // g24 * e_agc to g LSBs, right

  // LATENCY
  localparam int AGC_LATENCY = 11;  // job in to o_flow

  // RESET VALUES AND LIMITS
  localparam logic [AGC_IQ_GAIN_W-1:0] AGC_IQ_GAIN_ONE = 28'd1 << 27;
  localparam logic [AGC_GAIN_W-1:0] AGC_GAIN_MIN = 30'd1 << 14;

  // LEVEL-STEP FIELDS OF THE CONTEXT WORD
  typedef struct packed {
    logic signed [AGC_ACC_W-1:0] acc_mid;
    logic hold;  // tracking bit ignored until a job arrives without it
    logic pending;  // a step was detected on the previous job
    logic armed;  // a block inside the ratio has ended
    logic [AGC_RUN_W-1:0] run;
    logic signed [AGC_ACC_W-1:0] acc_down;
    logic signed [AGC_ACC_W-1:0] acc_up;
    logic [AGC_QUARTER_W-1:0] quarter;
  } agc_step_t;  // 79 bits

  // CONTEXT WORD, RAM 0
  typedef struct packed {
    agc_step_t step;
    logic [AGC_AGE_W-1:0] age;
    logic signed [AGC_DC_W-1:0] dc_i;
    logic signed [AGC_DC_W-1:0] dc_q;
    logic signed [AGC_PHASE_W-1:0] iq_phase;
    logic [AGC_IQ_GAIN_W-1:0] iq_gain;
    logic [AGC_GAIN_W-1:0] gain;
  } agc_ctx_t;  // 233 bits

  localparam int AGC_CTX_W = $bits(agc_ctx_t);

  localparam agc_ctx_t AGC_CTX_RESET = '{
      step: '0,
      age: '0,
      dc_i: '0,
      dc_q: '0,
      iq_phase: '0,
      iq_gain: AGC_IQ_GAIN_ONE,
      gain: '0  // agc_gain_reset of the job's modulation
  };

  // LOOP SHIFTS FROM AGC_LOOP
  typedef struct packed {
    logic [2:0] gear;
    logic [3:0] agc;
    logic [3:0] phase;
    logic [3:0] gain;
    logic [3:0] dc;
  } agc_loop_t;

  // LEVEL_STEP FIELDS
  typedef struct packed {
    logic [AGC_RUN_W-1:0]   count;  // 0 turns the detector off
    logic [AGC_RATIO_W-1:0] down;
    logic [AGC_RATIO_W-1:0] up;
  } agc_level_t;

  // TRACK SHIFTS FROM AGC_TRACK
  localparam int AGC_SHIFT_MAX = 22;

  typedef struct packed {
    logic [AGC_SHIFT_W-1:0] agc;
    logic [AGC_SHIFT_W-1:0] phase;
    logic [AGC_SHIFT_W-1:0] gain;
    logic [AGC_SHIFT_W-1:0] dc;
  } agc_track_t;

  function automatic logic [AGC_SHIFT_W-1:0] agc_track_limit(logic [AGC_SHIFT_W-1:0] shift);
    return (shift > AGC_SHIFT_W'(AGC_SHIFT_MAX)) ? AGC_SHIFT_W'(AGC_SHIFT_MAX) : shift;
  endfunction

  // A TRACK field of zero leaves its loop on the geared shift
  function automatic logic [AGC_SHIFT_W-1:0] agc_track_select(
      logic track, logic [AGC_SHIFT_W-1:0] track_field, logic [AGC_SHIFT_W-1:0] geared);
    return (track && track_field != '0) ? agc_track_limit(track_field) : geared;
  endfunction

  // Shifts in use, after the gear
  typedef struct packed {
    logic [AGC_SHIFT_W-1:0] agc;
    logic [AGC_SHIFT_W-1:0] phase;
    logic [AGC_SHIFT_W-1:0] gain;
    logic [AGC_SHIFT_W-1:0] dc;
  } agc_shift_t;

  // Bit length of the age, 0 for an age of 0
  function automatic logic [AGC_SHIFT_W-1:0] agc_age_bits(logic [AGC_AGE_W-1:0] age);
    agc_age_bits = '0;
    for (int bit_index = 0; bit_index < AGC_AGE_W; bit_index++) begin
      if (age[bit_index]) agc_age_bits = AGC_SHIFT_W'(bit_index + 1);
    end
  endfunction

  // A loop stays at its programmed shift until the age outgrows it
  function automatic logic [AGC_SHIFT_W-1:0] agc_geared(logic [3:0] shift, logic [2:0] gear,
                                                        logic [AGC_SHIFT_W-1:0] age_bits);
    logic [AGC_SHIFT_W-1:0] top;
    logic [AGC_SHIFT_W-1:0] geared;
    top = AGC_SHIFT_W'(shift) + AGC_SHIFT_W'(gear);
    if (age_bits <= AGC_SHIFT_W'(shift)) geared = AGC_SHIFT_W'(shift);
    else geared = (age_bits < top) ? age_bits : top;
    return geared;
  endfunction

  // Mean symbol energy on the common grid, odd levels at (2k+1) * 512.
  localparam logic [AGC_TARGET_W-1:0] AGC_TARGET[8] = '{
      28'd524288,
      28'd2621440,
      28'd5242880,
      28'd11010048,
      28'd21495808,
      28'd44564480,
      28'd86507520,
      28'd178782208
  };

  function automatic logic [AGC_TARGET_W-1:0] agc_target(sdm_pkg::mod_e modulation);
    return AGC_TARGET[modulation];
  endfunction

  // Reset gain, UQ7.23, sqrt(T / T of 256-QAM), so one input level reaches every target
  localparam logic [AGC_GAIN_W-1:0] AGC_GAIN_RESET[8] = '{
      30'd909872,
      30'd2034536,
      30'd2877269,
      30'd4169559,
      30'd5826025,
      30'd8388608,
      30'd11687521,
      30'd16801870
  };

  function automatic logic [AGC_GAIN_W-1:0] agc_gain_reset(sdm_pkg::mod_e modulation);
    return AGC_GAIN_RESET[modulation];
  endfunction

  // S - 12, where 2^S is the power of two just below the target
  localparam logic [3:0] AGC_NORM_SHIFT[8] = '{
      4'd7,
      4'd9,
      4'd10,
      4'd11,
      4'd12,
      4'd13,
      4'd14,
      4'd15
  };

  function automatic logic [3:0] agc_norm_shift(sdm_pkg::mod_e modulation);
    return AGC_NORM_SHIFT[modulation];
  endfunction

  // T >> (S - 8), the target in the units of p_n
  localparam logic [AGC_TARGET_NORM_W-1:0] AGC_TARGET_NORM[8] = '{
      9'd256,
      9'd320,
      9'd320,
      9'd336,
      9'd328,
      9'd340,
      9'd330,
      9'd341
  };

  function automatic logic [AGC_TARGET_NORM_W-1:0] agc_target_norm(sdm_pkg::mod_e modulation);
    return AGC_TARGET_NORM[modulation];
  endfunction

  // JOB FIELDS CARRIED ALONG THE PIPELINE
  typedef struct packed {
    sdm_pkg::sample_job_t job;
    logic [AGC_TARGET_W-1:0] target;
    logic [AGC_GAIN_W-1:0] gain_reset;
    logic [3:0] norm_shift;
    agc_loop_t loop_shift;
    agc_track_t track_shift;
    agc_shift_t shift;  // valid from cycle 4
    logic update;  // not a repeat job and not LOS
    logic sparity;
    agc_level_t level;
    logic [AGC_TARGET_NORM_W-1:0] target_norm;
    logic [AGC_THRESH_W-1:0] h_up;  // valid from cycle 3
    logic [AGC_THRESH_W-1:0] h_down;
    logic track_on;  // valid from cycle 4, the tracking bit as the shifts take it
    logic step_flag;  // this job carries the step
    logic block_end;  // the job ends a block
    logic arm_near;  // the age allows blocks near the target to arm the detector
    logic arm_late;  // the age allows any block inside the ratio to arm it
    logic [AGC_RUN_W-1:0] run_inc;
  } agc_carry_t;

endpackage
