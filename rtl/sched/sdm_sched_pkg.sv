// Widths and latencies of the sample scheduler and the interpolant FIFOs.
package sdm_sched_pkg;

  import sdm_pkg::*;

  // Each build uses only some of these, the sample scheduler alone none of the FIFO ones
  /* verilator lint_off UNUSEDPARAM */

  // TIMING NCO
  // Position of the next T/4 interpolant plus one, Q5.28. A job takes an
  // interpolant while it is negative.
  localparam int NCO_POS_W = TNCO_FRAC_W + 5;
  localparam int NCO_LATENCY = 2;

  // SCHEDULER LATENCIES, FROM THE ISSUE CYCLE
  localparam int SCHED_POP_DELAY = 2;  // o_pop_valid
  localparam int SCHED_JOB_DELAY = 5;  // o_job_valid
  localparam int SCHED_BUSY_CYCLES = 64;  // issue to the end of the sample pipeline

  // INTERPOLANT FIFOS
  localparam int INTERP_PTR_W = $clog2(INTERP_DEPTH);
  localparam int INTERP_CNT_W = INTERP_PTR_W + 1;
  localparam int INTERP_POP_LATENCY = 4;

  /* verilator lint_on UNUSEDPARAM */

endpackage
