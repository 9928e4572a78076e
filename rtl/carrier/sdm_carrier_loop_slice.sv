// Loop slice of the carrier unit: loop update, statistics and frequency agreement.
module sdm_carrier_loop_slice
  import sdm_pkg::*;
  import sdm_carrier_pkg::*;
#(
    parameter int RD_OFFSET    = 28,
    parameter int ERR_OFFSET   = 32,
    parameter int WR_OFFSET    = 39,
    parameter int AGREE_OFFSET = 39
) (
    input  logic                                i_clk,
    // slice access
    input  logic                                i_rd_valid,
    input  logic            [         CH_W-1:0] i_rd_ch,
    input  logic                                i_wr_valid,
    input  logic            [         CH_W-1:0] i_wr_ch,
    input  logic                                i_wr_flip,
    input  logic                                i_ctx_reinit,    // at RD_OFFSET + 2
    output logic                                o_par_err,       // at RD_OFFSET + 2
    // job settings, at RD_OFFSET + 2
    input  loop_set_t                           i_set,
    // detector output and window fields, at ERR_OFFSET
    input  logic signed     [       PERR_W-1:0] i_err,
    input  logic                                i_active,
    input  carrier_window_t                     i_window,
    input  logic            [STATS_COUNT_W-1:0] i_stats_window,
    // frequency that the applied one must agree with, at AGREE_OFFSET
    input  logic signed     [      PHASE_W-1:0] i_agree_freq,
    // phase bits and low bits of the applied frequency for the rotator slice, at WR_OFFSET
    output logic            [  PHASE_TOP_W-1:0] o_phase_wr,
    output logic signed     [       FINE_W-1:0] o_applied_wr,
    // new phase, at ERR_OFFSET + 7
    output logic            [      PHASE_W-1:0] o_phase,
    // loop frequency, at AGREE_OFFSET, and the checks of the applied frequency three cycles later
    output logic signed     [      PHASE_W-1:0] o_freq,
    output logic                                o_alias,
    output logic                                o_beyond,
    output logic                                o_pinned,
    // statistics, at ERR_OFFSET + 4
    output carrier_stats_t                      o_window_stats,
    output logic                                o_window_end,
    output logic                                o_starvation
);

  localparam int LOOP_OFFSET = ERR_OFFSET + LOOP_LATENCY;
  localparam int IN_DELAY = ERR_OFFSET - RD_OFFSET - 3;

  typedef struct packed {
    logic [PIN_W-1:0] pin;
    logic signed [PHASE_W-1:0] mean;
    carrier_stats_t stats;
    logic signed [PHASE_W-1:0] centre;
    logic signed [FREQ_W-1:0] dev;
    logic [PHASE_W-1:0] phase;
  } loop_ctx_t;

  typedef struct packed {
    logic freeze;
    logic hold;
    logic [GAIN_W-1:0] ki;
    logic [GAIN_W-1:0] kp;
  } loop_late_t;

  // LATE SETTINGS
  loop_late_t late;
  loop_late_t late_err;
  logic [PHASE_W-1:0] limit_d;

  assign late = '{freeze: i_set.freeze, hold: i_set.hold, ki: i_set.ki, kp: i_set.kp};

  sdm_delay #(
      .WIDTH($bits(loop_late_t)),
      .DEPTH(ERR_OFFSET - RD_OFFSET - 2)
  ) u_late_delay (
      .i_clk (i_clk),
      .i_data(late),
      .o_data(late_err)
  );

  sdm_delay #(
      .WIDTH(PHASE_W),
      .DEPTH(AGREE_OFFSET - ERR_OFFSET)
  ) u_limit_delay (
      .i_clk (i_clk),
      .i_data(i_window.freq_limit),
      .o_data(limit_d)
  );

  // CONTEXT READ
  loop_ctx_t rdata;
  loop_ctx_t ctx_r;
  loop_ctx_t ctx;
  loop_ctx_t ctx_new;

  sdm_ram_1p #(
      .DEPTH(NUM_CH),
      .WIDTH($bits(loop_ctx_t))
  ) u_loop_ram (
      .i_clk      (i_clk),
      .i_en       (i_rd_valid || i_wr_valid),
      .i_we       (i_wr_valid),
      .i_addr     (i_wr_valid ? i_wr_ch : i_rd_ch),
      .i_wdata    (ctx_new),
      .i_wpar_flip(i_wr_flip),
      .o_rdata    (rdata),
      .o_rpar_err (o_par_err)
  );

  // A centre load moves the window and restarts the integrator at its centre.
  always_ff @(posedge i_clk) begin
    if (i_ctx_reinit || o_par_err) begin
      ctx_r <= '0;
    end else begin
      ctx_r <= rdata;
    end
    if (i_set.centre_load) begin
      ctx_r.centre <= i_set.centre;
      ctx_r.dev    <= '0;
      ctx_r.mean   <= '0;
      ctx_r.pin    <= '0;
    end
  end

  sdm_delay #(
      .WIDTH($bits(loop_ctx_t)),
      .DEPTH(IN_DELAY)
  ) u_in_delay (
      .i_clk (i_clk),
      .i_data(ctx_r),
      .o_data(ctx)
  );

  // LOOP AND STATISTICS
  logic [PHASE_W-1:0] phase;
  logic signed [FREQ_W-1:0] dev;
  logic signed [PHASE_W-1:0] freq;
  logic signed [PHASE_W-1:0] mean;
  logic [PIN_W-1:0] pin;
  logic signed [PHASE_W-1:0] applied;
  carrier_stats_t stats_next;

  sdm_carrier_loop u_loop (
      .i_clk    (i_clk),
      .i_err    (i_err),
      .i_freeze (late_err.freeze),
      .i_hold   (late_err.hold),
      .i_kp     (late_err.kp),
      .i_ki     (late_err.ki),
      .i_phase  (ctx.phase),
      .i_dev    (ctx.dev),
      .i_centre (ctx.centre),
      .i_window (i_window.freq_window),
      .i_mean   (ctx.mean),
      .i_pin    (ctx.pin),
      .o_phase  (phase),
      .o_dev    (dev),
      .o_freq   (freq),
      .o_mean   (mean),
      .o_pin    (pin),
      .o_applied(applied)
  );

  assign o_phase = phase;

  sdm_carrier_stats u_stats (
      .i_clk         (i_clk),
      .i_err         (i_err),
      .i_active      (i_active),
      .i_stats       (ctx.stats),
      .i_window      (i_stats_window),
      .o_stats       (stats_next),
      .o_window_stats(o_window_stats),
      .o_window_end  (o_window_end),
      .o_starvation  (o_starvation)
  );

  // CONTEXT WRITE
  logic signed [PHASE_W-1:0] centre_wr;
  carrier_stats_t stats_wr;
  logic [PHASE_W-1:0] phase_wr;
  logic signed [FREQ_W-1:0] dev_wr;
  logic signed [PHASE_W-1:0] mean_wr;
  logic [PIN_W-1:0] pin_wr;
  logic [FINE_W + PIN_W + 2 * PHASE_W + FREQ_W-1:0] wr_delay_data;

  sdm_delay #(
      .WIDTH(PHASE_W),
      .DEPTH(WR_OFFSET - ERR_OFFSET)
  ) u_centre_delay (
      .i_clk (i_clk),
      .i_data(ctx.centre),
      .o_data(centre_wr)
  );

  sdm_delay #(
      .WIDTH($bits(carrier_stats_t)),
      .DEPTH(WR_OFFSET - ERR_OFFSET - STATS_LATENCY)
  ) u_stats_wr_delay (
      .i_clk (i_clk),
      .i_data(stats_next),
      .o_data(stats_wr)
  );

  sdm_delay #(
      .WIDTH(FINE_W + PIN_W + 2 * PHASE_W + FREQ_W),
      .DEPTH(WR_OFFSET - LOOP_OFFSET)
  ) u_wr_delay (
      .i_clk (i_clk),
      .i_data({applied[FINE_W-1:0], pin, mean, phase, dev}),
      .o_data(wr_delay_data)
  );

  assign {o_applied_wr, pin_wr, mean_wr, phase_wr, dev_wr} = wr_delay_data;
  assign o_phase_wr = phase_wr[PHASE_W-1-:PHASE_TOP_W];

  assign ctx_new = '{
          pin: pin_wr,
          mean: mean_wr,
          stats: stats_wr,
          centre: centre_wr,
          dev: dev_wr,
          phase: phase_wr
      };

  // FREQUENCY AGREEMENT
  // The difference is taken modulo one turn per symbol, like the frequencies. Both checks
  // judge the applied frequency, which a pinned integrator leaves to the proportional path.
  localparam int AGREE_BITS = 3;  // |difference| below 2^29, an eighth of Rs

  logic signed [PHASE_W-1:0] applied_d;
  logic pinned_d;

  sdm_delay #(
      .WIDTH(2 * PHASE_W + 1),
      .DEPTH(AGREE_OFFSET - LOOP_OFFSET)
  ) u_freq_delay (
      .i_clk (i_clk),
      .i_data({freq, applied, pin != '0}),
      .o_data({o_freq, applied_d, pinned_d})
  );

  logic signed [PHASE_W-1:0] freq_diff_r;
  logic [PHASE_W-1:0] freq_abs_r;
  logic [PHASE_W-1:0] limit_r;
  logic pinned_1_r;
  logic pinned_2_r;
  logic agree_r;
  logic within_r;

  always_ff @(posedge i_clk) begin
    freq_diff_r <= applied_d - i_agree_freq;
    freq_abs_r <= applied_d[PHASE_W-1] ? $unsigned(-applied_d) : $unsigned(applied_d);
    limit_r <= limit_d;
    pinned_1_r <= pinned_d;
    agree_r     <= freq_diff_r[PHASE_W-1-:AGREE_BITS] == '0 ||
        (freq_diff_r[PHASE_W-1-:AGREE_BITS] == '1 && freq_diff_r[PHASE_W-AGREE_BITS-1:0] != '0);
    within_r <= freq_abs_r <= limit_r;
    pinned_2_r <= pinned_1_r;
    o_alias <= !(agree_r && within_r);
    o_beyond <= !within_r;
    o_pinned <= pinned_2_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The slice has no reset, so the check starts one cycle after the first edge.
  a_pin_cleared :
  assert property (@(posedge i_clk) i_ctx_reinit || o_par_err || i_set.centre_load |=>
      ctx_r.pin == '0);
`endif

endmodule
