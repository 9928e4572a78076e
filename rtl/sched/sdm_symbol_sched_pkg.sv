// Widths and latencies of the symbol scheduler.
package sdm_symbol_sched_pkg;

  import sdm_pkg::*;

  // LATENCIES FROM THE GRANT
  localparam int SYM_POP_DELAY = 1;  // o_pop_valid
  localparam int SYM_PAIR_LATENCY = 4;  // interpolant FIFO pop to pair
  localparam int SYM_JOB_DELAY = SYM_POP_DELAY + SYM_PAIR_LATENCY + 1;  // o_job_valid

  // DEFAULT PIPELINE OFFSETS, FROM o_job_valid
  localparam int SYM_OUT_OFFSET = 48;  // record arrives at the output unit
  localparam int SYM_LATENCY = 49;  // last write of the job anywhere

  // WIDTHS
  localparam int FREE_W = $clog2(OUT_FIFO_DEPTH) + 1;  // o_fifo_free of the output unit
  localparam int PAIR_W = ICOUNT_W - 1;  // pairs since add, the mid count without bit 0

endpackage
