// Carrier recovery unit of the symbol pipeline.
module sdm_carrier
  import sdm_pkg::*;
  import sdm_carrier_pkg::*;
#(
    parameter int Y_OFFSET       = Y_OFFSET_DEFAULT,
    parameter int DFE_LATENCY    = DFE_LATENCY_DEFAULT,
    parameter int SLICER_LATENCY = SLICER_LATENCY_DEFAULT,
    parameter int CTRL_OFFSET    = CTRL_OFFSET_DEFAULT
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // job, at issue
    input  logic                                i_job_valid,
    input  logic            [         CH_W-1:0] i_job_ch,
    input  logic                                i_job_reinit,
    // job control and active configuration, at CTRL_OFFSET
    input  carrier_ctl_t                        i_ctl,
    input  carrier_cfg_t                        i_cfg,
    // search window and frequency limit of the channel, at A_OFFSET + 7
    input  carrier_window_t                     i_window,
    // global registers
    input  gain_profile_t   [              3:0] i_profiles,
    input  logic            [STATS_COUNT_W-1:0] i_stats_window,
    input  logic                                i_inject_arm,
    input  logic            [         CH_W-1:0] i_inject_ch,
    output logic                                o_inject_done,
    // FFE outputs, at Y_OFFSET
    input  logic signed     [       DATA_W-1:0] i_y_i,
    input  logic signed     [       DATA_W-1:0] i_y_q,
    input  logic signed     [       DATA_W-1:0] i_ym_i,
    input  logic signed     [       DATA_W-1:0] i_ym_q,
    // derotated output, at Z_OFFSET
    output logic signed     [       DATA_W-1:0] o_z_i,
    output logic signed     [       DATA_W-1:0] o_z_q,
    // slicer input, at Q_OFFSET
    input  logic signed     [       DATA_W-1:0] i_q_i,
    input  logic signed     [       DATA_W-1:0] i_q_q,
    // decision and error, at A_OFFSET
    input  logic signed     [        DEC_W-1:0] i_dec_i,
    input  logic signed     [        DEC_W-1:0] i_dec_q,
    input  logic signed     [        ERR_W-1:0] i_err_i,
    input  logic signed     [        ERR_W-1:0] i_err_q,
    // error in the FFE frame, at A_OFFSET + 4
    output logic signed     [        ERR_W-1:0] o_err_ffe_i,
    output logic signed     [        ERR_W-1:0] o_err_ffe_q,
    // status, at STATUS_OFFSET
    output logic                                o_status_valid,
    output logic            [         CH_W-1:0] o_status_ch,
    output logic                                o_parity_err,
    output logic            [      PHASE_W-1:0] o_phase,
    output logic signed     [      PHASE_W-1:0] o_loop_freq,
    output logic signed     [      PHASE_W-1:0] o_coarse_freq,
    output logic                                o_alias,
    output logic                                o_det_active,
    output logic signed     [       PERR_W-1:0] o_det_err,
    output logic                                o_stats_valid,
    output carrier_stats_t                      o_stats,
    output logic                                o_starvation
);

  // STAGE OFFSETS FROM ISSUE
  localparam int CMUL_LATENCY = 4;
  localparam int SINCOS_LATENCY = 4;
  localparam int LOOP_LATENCY = 7;
  localparam int COARSE_LATENCY = 6;
  localparam int CORDIC_LATENCY = 17;
  localparam int STATS_LATENCY = 4;
  localparam int PD_LATENCY = 5;
  localparam int DD_LATENCY = 6;

  localparam int Z_OFFSET = Y_OFFSET + CMUL_LATENCY;
  localparam int Q_OFFSET = Z_OFFSET + DFE_LATENCY;
  localparam int A_OFFSET = Q_OFFSET + SLICER_LATENCY;
  localparam int DET_OFFSET = A_OFFSET + DD_LATENCY;
  localparam int ERR_OFFSET = DET_OFFSET + 1;
  localparam int LOOP_OFFSET = ERR_OFFSET + LOOP_LATENCY;
  localparam int WR_OFFSET = LOOP_OFFSET + 1 - LOOP_OFFSET % 2;

  // phase slice, read for the rotator
  localparam int RD_PHASE = ((Y_OFFSET - 8) / 2) * 2;
  localparam int PHASE_READY = RD_PHASE + 3;
  localparam int TRIG_DELAY = Y_OFFSET - PHASE_READY - SINCOS_LATENCY;

  // coarse slice
  localparam int RD_COARSE = ((Y_OFFSET - 2) / 2) * 2;
  localparam int COARSE_IN_DELAY = Y_OFFSET - RD_COARSE - 2;
  localparam int COARSE_READY = Y_OFFSET + COARSE_LATENCY;
  localparam int WR_COARSE = COARSE_READY + 1 - COARSE_READY % 2;
  localparam int CORDIC_READY = COARSE_READY + CORDIC_LATENCY;

  // frequency agreement and status
  localparam int AGREE_OFFSET = LOOP_OFFSET > CORDIC_READY ? LOOP_OFFSET : CORDIC_READY;
  localparam int STATUS_OFFSET = AGREE_OFFSET + 3;

  // loop slice
  localparam int RD_LOOP = ((ERR_OFFSET - 3) / 2) * 2;
  localparam int LOOP_IN_DELAY = ERR_OFFSET - RD_LOOP - 3;

  localparam int PIPE_DEPTH = STATUS_OFFSET + 1;

  if (CTRL_OFFSET + 1 > PHASE_READY) begin : g_ctrl_check
    $error("sdm_carrier: control arrives after the phase read");
  end
  if (WR_OFFSET - RD_PHASE >= SYMBOL_SPACING) begin : g_window_check
    $error("sdm_carrier: context window exceeds the symbol spacing");
  end
  if (Y_OFFSET < 10) begin : g_offset_check
    $error("sdm_carrier: FFE output offset below 10 cycles");
  end

  // CONTEXT SLICES
  typedef struct packed {
    logic signed [CORR_W-1:0] corr_q;
    logic signed [CORR_W-1:0] corr_i;
    logic signed [DATA_W-1:0] prev_q;
    logic signed [DATA_W-1:0] prev_i;
  } coarse_ctx_t;

  typedef struct packed {
    carrier_stats_t stats;
    logic signed [PHASE_W-1:0] centre;
    logic signed [FREQ_W-1:0] dev;
    logic [PHASE_W-1:0] phase;
  } loop_ctx_t;

  // JOB PIPELINE
  // Stage k holds the job issued k cycles ago.
  logic [CH_W-1:0] ch_r[1:PIPE_DEPTH-1];
  logic reinit_r[1:PIPE_DEPTH-1];
  logic inject_r[1:PIPE_DEPTH-1];
  logic [PIPE_DEPTH-1:0] valid_at;
  logic inject_take;

  sdm_job_pipe #(
      .DEPTH    (PIPE_DEPTH),
      .INJECT_AT(WR_COARSE)
  ) u_job_pipe (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job_valid  (i_job_valid),
      .i_job_ch     (i_job_ch),
      .i_job_reinit (i_job_reinit),
      .i_inject_arm (i_inject_arm),
      .i_inject_ch  (i_inject_ch),
      .o_valid_at   (valid_at),
      .o_ch         (ch_r),
      .o_reinit     (reinit_r),
      .o_inject     (inject_r),
      .o_inject_take(inject_take)
  );

  assign o_inject_done = inject_take;

  // JOB SETTINGS
  typedef struct packed {
    logic [15:0] scurve_phase;
    logic scurve;
  } early_t;

  typedef struct packed {
    mod_e modulation;
    logic [TAU_W-1:0] tau;
    logic use_dd;
  } det_set_t;

  typedef struct packed {
    logic signed [PHASE_W-1:0] centre;
    logic centre_load;
    logic freeze;
    logic hold;
    logic [GAIN_W-1:0] ki;
    logic [GAIN_W-1:0] kp;
  } loop_set_t;

  typedef struct packed {
    logic freeze;
    logic hold;
    logic [GAIN_W-1:0] ki;
    logic [GAIN_W-1:0] kp;
  } loop_late_t;

  early_t early_r;
  det_set_t det_set_r;
  loop_set_t loop_set_r;
  gain_profile_t profile;
  logic use_narrow_tau;
  logic [TAU_W-1:0] tau_given;

  always_comb begin
    profile = i_profiles[i_cfg.profile];
    use_narrow_tau = !i_cfg.scurve && (i_ctl.gear == GEAR_NARROW || i_ctl.gear == GEAR_TRACK);
    tau_given = use_narrow_tau ? i_cfg.tau_narrow : i_cfg.tau_acq;
  end

  always_ff @(posedge i_clk) begin
    early_r.scurve <= i_cfg.scurve;
    early_r.scurve_phase <= i_cfg.scurve_phase;
    det_set_r.modulation <= i_cfg.modulation;
    det_set_r.tau <= tau_given == '0 ? default_tau(i_cfg.modulation, use_narrow_tau) : tau_given;
    if (i_cfg.scurve) begin
      det_set_r.use_dd <= i_cfg.scurve_det == DET_DD;
    end else if (i_ctl.gear == GEAR_TRACK) begin
      det_set_r.use_dd <= 1'b1;
    end else if (i_ctl.gear == GEAR_NARROW) begin
      det_set_r.use_dd <= 1'b0;
    end else begin
      det_set_r.use_dd <= i_cfg.acq_det == DET_DD;
    end
    loop_set_r.centre      <= i_ctl.centre;
    loop_set_r.centre_load <= i_ctl.centre_load;
    loop_set_r.freeze      <= i_ctl.freeze;
    loop_set_r.hold        <= i_cfg.scurve;
    case (i_ctl.gear)
      GEAR_TRACK: begin
        loop_set_r.kp <= profile.track_kp;
        loop_set_r.ki <= profile.track_ki;
      end
      GEAR_NARROW: begin
        loop_set_r.kp <= profile.narrow_kp;
        loop_set_r.ki <= profile.narrow_ki;
      end
      default: begin
        loop_set_r.kp <= profile.acq_kp;
        loop_set_r.ki <= profile.acq_ki;
      end
    endcase
  end

  early_t early_d;
  det_set_t det_set_d;
  loop_set_t loop_set_d;
  loop_late_t loop_late;
  loop_late_t loop_set_err;
  logic [PHASE_W-1:0] limit_d;

  sdm_delay #(
      .WIDTH($bits(early_t)),
      .DEPTH(PHASE_READY - CTRL_OFFSET - 1)
  ) u_early_delay (
      .i_clk (i_clk),
      .i_data(early_r),
      .o_data(early_d)
  );

  sdm_delay #(
      .WIDTH($bits(det_set_t)),
      .DEPTH(A_OFFSET - CTRL_OFFSET - 1)
  ) u_det_delay (
      .i_clk (i_clk),
      .i_data(det_set_r),
      .o_data(det_set_d)
  );

  sdm_delay #(
      .WIDTH($bits(loop_set_t)),
      .DEPTH(RD_LOOP + 2 - CTRL_OFFSET - 1)
  ) u_loop_delay (
      .i_clk (i_clk),
      .i_data(loop_set_r),
      .o_data(loop_set_d)
  );

  assign loop_late = '{
          freeze: loop_set_d.freeze,
          hold: loop_set_d.hold,
          ki: loop_set_d.ki,
          kp: loop_set_d.kp
      };

  sdm_delay #(
      .WIDTH($bits(loop_late_t)),
      .DEPTH(ERR_OFFSET - RD_LOOP - 2)
  ) u_loop_err_delay (
      .i_clk (i_clk),
      .i_data(loop_late),
      .o_data(loop_set_err)
  );

  sdm_delay #(
      .WIDTH(PHASE_W),
      .DEPTH(AGREE_OFFSET - ERR_OFFSET)
  ) u_limit_delay (
      .i_clk (i_clk),
      .i_data(i_window.freq_limit),
      .o_data(limit_d)
  );

  // PHASE SLICE AND ROTATOR
  localparam int PHASE_TOP_W = TRIG_INDEX_W + 1;
  logic [PHASE_W-1:0] phase_wr;
  logic [PHASE_TOP_W-1:0] phase_rdata;
  logic phase_par_err;
  logic phase_par_bad;
  logic [PHASE_TOP_W-1:0] phase_ctx_r;
  logic [PHASE_TOP_W-1:0] rotate_phase;
  logic signed [TRIG_W-1:0] sin_value;
  logic signed [TRIG_W-1:0] cos_value;
  logic signed [TRIG_W-1:0] sin_y;
  logic signed [TRIG_W-1:0] cos_y;
  logic signed [TRIG_W-1:0] sin_e;
  logic signed [TRIG_W-1:0] cos_e;

  // The rotator slice keeps only the phase bits that the table uses.
  sdm_ram_1p #(
      .DEPTH(NUM_CH),
      .WIDTH(PHASE_TOP_W)
  ) u_phase_ram (
      .i_clk      (i_clk),
      .i_en       (valid_at[RD_PHASE] || valid_at[WR_OFFSET]),
      .i_we       (valid_at[WR_OFFSET]),
      .i_addr     (valid_at[WR_OFFSET] ? ch_r[WR_OFFSET] : ch_r[RD_PHASE]),
      .i_wdata    (phase_wr[PHASE_W-1-:PHASE_TOP_W]),
      .i_wpar_flip(inject_r[WR_OFFSET]),
      .o_rdata    (phase_rdata),
      .o_rpar_err (phase_par_err)
  );

  assign phase_par_bad = valid_at[RD_PHASE+2] && !reinit_r[RD_PHASE+2] && phase_par_err;

  always_ff @(posedge i_clk) begin
    phase_ctx_r <= (reinit_r[RD_PHASE+2] || phase_par_err) ? '0 : phase_rdata;
  end

  assign rotate_phase = early_d.scurve ? early_d.scurve_phase[15-:PHASE_TOP_W] : phase_ctx_r;

  sdm_carrier_sincos u_sincos (
      .i_clk  (i_clk),
      .i_phase(rotate_phase),
      .o_sin  (sin_value),
      .o_cos  (cos_value)
  );

  logic [2 * TRIG_W-1:0] trig_y_delay_data;

  sdm_delay #(
      .WIDTH(2 * TRIG_W),
      .DEPTH(TRIG_DELAY)
  ) u_trig_y_delay (
      .i_clk (i_clk),
      .i_data({sin_value, cos_value}),
      .o_data(trig_y_delay_data)
  );

  assign {sin_y, cos_y} = trig_y_delay_data;

  logic [2 * TRIG_W-1:0] trig_e_delay_data;

  sdm_delay #(
      .WIDTH(2 * TRIG_W),
      .DEPTH(A_OFFSET - Y_OFFSET)
  ) u_trig_e_delay (
      .i_clk (i_clk),
      .i_data({sin_y, cos_y}),
      .o_data(trig_e_delay_data)
  );

  assign {sin_e, cos_e} = trig_e_delay_data;

  sdm_carrier_cmul #(
      .CONJ(1'b1)
  ) u_derotate (
      .i_clk(i_clk),
      .i_x_i(i_y_i),
      .i_x_q(i_y_q),
      .i_sin(sin_y),
      .i_cos(cos_y),
      .o_y_i(o_z_i),
      .o_y_q(o_z_q)
  );

  sdm_carrier_cmul #(
      .CONJ(1'b0)
  ) u_rotate_error (
      .i_clk(i_clk),
      .i_x_i(i_err_i),
      .i_x_q(i_err_q),
      .i_sin(sin_e),
      .i_cos(cos_e),
      .o_y_i(o_err_ffe_i),
      .o_y_q(o_err_ffe_q)
  );

  // COARSE SLICE AND ESTIMATOR
  coarse_ctx_t coarse_rdata;
  logic coarse_par_err;
  logic coarse_par_bad;
  coarse_ctx_t coarse_ctx;
  coarse_ctx_t coarse_ctx_y;
  coarse_ctx_t coarse_new;
  logic signed [CORR_W-1:0] corr_new_i;
  logic signed [CORR_W-1:0] corr_new_q;
  logic signed [DATA_W-1:0] y_wr_i;
  logic signed [DATA_W-1:0] y_wr_q;
  logic signed [CORR_W-1:0] corr_wr_i;
  logic signed [CORR_W-1:0] corr_wr_q;

  sdm_ram_1p #(
      .DEPTH(NUM_CH),
      .WIDTH($bits(coarse_ctx_t))
  ) u_coarse_ram (
      .i_clk      (i_clk),
      .i_en       (valid_at[RD_COARSE] || valid_at[WR_COARSE]),
      .i_we       (valid_at[WR_COARSE]),
      .i_addr     (valid_at[WR_COARSE] ? ch_r[WR_COARSE] : ch_r[RD_COARSE]),
      .i_wdata    (coarse_new),
      .i_wpar_flip(inject_take),
      .o_rdata    (coarse_rdata),
      .o_rpar_err (coarse_par_err)
  );

  assign coarse_par_bad = valid_at[RD_COARSE+2] && !reinit_r[RD_COARSE+2] && coarse_par_err;
  assign coarse_ctx = (reinit_r[RD_COARSE+2] || coarse_par_err) ? '0 : coarse_rdata;

  sdm_delay #(
      .WIDTH($bits(coarse_ctx_t)),
      .DEPTH(COARSE_IN_DELAY)
  ) u_coarse_in_delay (
      .i_clk (i_clk),
      .i_data(coarse_ctx),
      .o_data(coarse_ctx_y)
  );

  sdm_carrier_coarse u_coarse (
      .i_clk   (i_clk),
      .i_y_i   (i_y_i),
      .i_y_q   (i_y_q),
      .i_mid_i (i_ym_i),
      .i_mid_q (i_ym_q),
      .i_prev_i(coarse_ctx_y.prev_i),
      .i_prev_q(coarse_ctx_y.prev_q),
      .i_corr_i(coarse_ctx_y.corr_i),
      .i_corr_q(coarse_ctx_y.corr_q),
      .o_corr_i(corr_new_i),
      .o_corr_q(corr_new_q)
  );

  logic [2 * DATA_W-1:0] y_delay_data;

  sdm_delay #(
      .WIDTH(2 * DATA_W),
      .DEPTH(WR_COARSE - Y_OFFSET)
  ) u_y_delay (
      .i_clk (i_clk),
      .i_data({i_y_q, i_y_i}),
      .o_data(y_delay_data)
  );

  assign {y_wr_q, y_wr_i} = y_delay_data;

  logic [2 * CORR_W-1:0] corr_delay_data;

  sdm_delay #(
      .WIDTH(2 * CORR_W),
      .DEPTH(WR_COARSE - COARSE_READY)
  ) u_corr_delay (
      .i_clk (i_clk),
      .i_data({corr_new_q, corr_new_i}),
      .o_data(corr_delay_data)
  );

  assign {corr_wr_q, corr_wr_i} = corr_delay_data;

  assign coarse_new = '{corr_q: corr_wr_q, corr_i: corr_wr_i, prev_q: y_wr_q, prev_i: y_wr_i};

  logic [PHASE_W-1:0] coarse_freq;
  logic signed [PHASE_W-1:0] coarse_agree;

  sdm_carrier_cordic u_cordic (
      .i_clk  (i_clk),
      .i_x    (corr_new_i),
      .i_y    (corr_new_q),
      .o_angle(coarse_freq)
  );

  sdm_delay #(
      .WIDTH(PHASE_W),
      .DEPTH(AGREE_OFFSET - CORDIC_READY)
  ) u_coarse_delay (
      .i_clk (i_clk),
      .i_data(coarse_freq),
      .o_data(coarse_agree)
  );

  // PHASE DETECTORS
  logic signed [DATA_W-1:0] q_dd_i;
  logic signed [DATA_W-1:0] q_dd_q;
  logic signed [DATA_W-1:0] q_pd_i;
  logic signed [DATA_W-1:0] q_pd_q;
  det_set_t det_set_pd;
  logic use_dd_out;
  logic pd_valid;
  logic pd_active;
  logic signed [PERR_W-1:0] pd_err;
  logic dd_valid;
  logic signed [PERR_W-1:0] dd_err;
  logic signed [PERR_W-1:0] err_r;
  logic active_r;

  logic [2 * DATA_W-1:0] q_delay_data;

  sdm_delay #(
      .WIDTH(2 * DATA_W),
      .DEPTH(SLICER_LATENCY)
  ) u_q_delay (
      .i_clk (i_clk),
      .i_data({i_q_q, i_q_i}),
      .o_data(q_delay_data)
  );

  assign {q_dd_q, q_dd_i} = q_delay_data;

  logic [2 * DATA_W + $bits(det_set_t)-1:0] pd_in_delay_data;

  sdm_delay #(
      .WIDTH(2 * DATA_W + $bits(det_set_t)),
      .DEPTH(DD_LATENCY - PD_LATENCY)
  ) u_pd_in_delay (
      .i_clk (i_clk),
      .i_data({q_dd_q, q_dd_i, det_set_d}),
      .o_data(pd_in_delay_data)
  );

  assign {q_pd_q, q_pd_i, det_set_pd} = pd_in_delay_data;

  sdm_pd_detector u_pd (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid_at[DET_OFFSET-PD_LATENCY]),
      .i_q_i   (q_pd_i),
      .i_q_q   (q_pd_q),
      .i_tau   (det_set_pd.tau),
      .i_mod   (det_set_pd.modulation),
      .o_valid (pd_valid),
      .o_active(pd_active),
      .o_err   (pd_err)
  );

  sdm_dd_detector u_dd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_at[A_OFFSET]),
      .i_q_i  (q_dd_i),
      .i_q_q  (q_dd_q),
      .i_dec_i(i_dec_i),
      .i_dec_q(i_dec_q),
      .o_valid(dd_valid),
      .o_err  (dd_err)
  );

  sdm_delay #(
      .WIDTH(1),
      .DEPTH(PD_LATENCY)
  ) u_select_delay (
      .i_clk (i_clk),
      .i_data(det_set_pd.use_dd),
      .o_data(use_dd_out)
  );

  always_ff @(posedge i_clk) begin
    err_r    <= use_dd_out ? dd_err : pd_err;
    active_r <= use_dd_out ? 1'b1 : pd_active;
  end

  // LOOP SLICE
  loop_ctx_t loop_rdata;
  logic loop_par_err;
  logic loop_par_bad;
  loop_ctx_t loop_ctx_r;
  loop_ctx_t loop_ctx;
  loop_ctx_t loop_new;
  logic [PHASE_W-1:0] loop_phase;
  logic signed [FREQ_W-1:0] loop_dev;
  logic signed [PHASE_W-1:0] loop_freq;
  logic signed [PHASE_W-1:0] centre_wr;
  carrier_stats_t stats_next;
  carrier_stats_t stats_wr;
  carrier_stats_t window_stats;
  logic window_end;
  logic starvation;

  sdm_ram_1p #(
      .DEPTH(NUM_CH),
      .WIDTH($bits(loop_ctx_t))
  ) u_loop_ram (
      .i_clk      (i_clk),
      .i_en       (valid_at[RD_LOOP] || valid_at[WR_OFFSET]),
      .i_we       (valid_at[WR_OFFSET]),
      .i_addr     (valid_at[WR_OFFSET] ? ch_r[WR_OFFSET] : ch_r[RD_LOOP]),
      .i_wdata    (loop_new),
      .i_wpar_flip(inject_r[WR_OFFSET]),
      .o_rdata    (loop_rdata),
      .o_rpar_err (loop_par_err)
  );

  assign loop_par_bad = valid_at[RD_LOOP+2] && !reinit_r[RD_LOOP+2] && loop_par_err;

  // A centre load moves the window and restarts the integrator at its centre.
  always_ff @(posedge i_clk) begin
    if (reinit_r[RD_LOOP+2] || loop_par_err) begin
      loop_ctx_r <= '0;
    end else begin
      loop_ctx_r <= loop_rdata;
    end
    if (loop_set_d.centre_load) begin
      loop_ctx_r.centre <= loop_set_d.centre;
      loop_ctx_r.dev    <= '0;
    end
  end

  sdm_delay #(
      .WIDTH($bits(loop_ctx_t)),
      .DEPTH(LOOP_IN_DELAY)
  ) u_loop_in_delay (
      .i_clk (i_clk),
      .i_data(loop_ctx_r),
      .o_data(loop_ctx)
  );

  sdm_carrier_loop u_loop (
      .i_clk   (i_clk),
      .i_err   (err_r),
      .i_freeze(loop_set_err.freeze),
      .i_hold  (loop_set_err.hold),
      .i_kp    (loop_set_err.kp),
      .i_ki    (loop_set_err.ki),
      .i_phase (loop_ctx.phase),
      .i_dev   (loop_ctx.dev),
      .i_centre(loop_ctx.centre),
      .i_window(i_window.freq_window),
      .o_phase (loop_phase),
      .o_dev   (loop_dev),
      .o_freq  (loop_freq)
  );

  sdm_carrier_stats u_stats (
      .i_clk         (i_clk),
      .i_err         (err_r),
      .i_active      (active_r),
      .i_stats       (loop_ctx.stats),
      .i_window      (i_stats_window),
      .o_stats       (stats_next),
      .o_window_stats(window_stats),
      .o_window_end  (window_end),
      .o_starvation  (starvation)
  );

  sdm_delay #(
      .WIDTH(PHASE_W),
      .DEPTH(WR_OFFSET - ERR_OFFSET)
  ) u_centre_delay (
      .i_clk (i_clk),
      .i_data(loop_ctx.centre),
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

  logic signed [FREQ_W-1:0] dev_wr;

  logic [PHASE_W + FREQ_W-1:0] loop_wr_delay_data;

  sdm_delay #(
      .WIDTH(PHASE_W + FREQ_W),
      .DEPTH(WR_OFFSET - LOOP_OFFSET)
  ) u_loop_wr_delay (
      .i_clk (i_clk),
      .i_data({loop_phase, loop_dev}),
      .o_data(loop_wr_delay_data)
  );

  assign {phase_wr, dev_wr} = loop_wr_delay_data;

  assign loop_new = '{stats: stats_wr, centre: centre_wr, dev: dev_wr, phase: phase_wr};

  // FREQUENCY AGREEMENT
  // The difference is taken modulo one turn per symbol, like the frequencies.
  localparam int AGREE_BITS = 3;  // |difference| below 2^29, an eighth of Rs
  logic signed [PHASE_W-1:0] loop_freq_agree;

  sdm_delay #(
      .WIDTH(PHASE_W),
      .DEPTH(AGREE_OFFSET - LOOP_OFFSET)
  ) u_freq_delay (
      .i_clk (i_clk),
      .i_data(loop_freq),
      .o_data(loop_freq_agree)
  );

  logic signed [PHASE_W-1:0] freq_diff_r;
  logic [PHASE_W-1:0] freq_abs_r;
  logic [PHASE_W-1:0] limit_r;
  logic agree_r;
  logic within_r;
  logic alias_r;

  always_ff @(posedge i_clk) begin
    freq_diff_r <= loop_freq_agree - coarse_agree;
    freq_abs_r <= loop_freq_agree[PHASE_W-1] ? $unsigned(
        -loop_freq_agree
    ) : $unsigned(
        loop_freq_agree
    );
    limit_r <= limit_d;
    agree_r     <= freq_diff_r[PHASE_W-1-:AGREE_BITS] == '0 ||
        (freq_diff_r[PHASE_W-1-:AGREE_BITS] == '1 && freq_diff_r[PHASE_W-AGREE_BITS-1:0] != '0);
    within_r <= freq_abs_r <= limit_r;
    alias_r <= !(agree_r && within_r);
  end

  // STATUS
  logic [2 * PHASE_W-1:0] status_freq_delay_data;

  sdm_delay #(
      .WIDTH(2 * PHASE_W),
      .DEPTH(STATUS_OFFSET - AGREE_OFFSET)
  ) u_status_freq_delay (
      .i_clk (i_clk),
      .i_data({loop_freq_agree, coarse_agree}),
      .o_data(status_freq_delay_data)
  );

  assign {o_loop_freq, o_coarse_freq} = status_freq_delay_data;

  sdm_delay #(
      .WIDTH(PHASE_W),
      .DEPTH(STATUS_OFFSET - LOOP_OFFSET)
  ) u_status_phase_delay (
      .i_clk (i_clk),
      .i_data(loop_phase),
      .o_data(o_phase)
  );

  logic [1 + PERR_W-1:0] status_det_delay_data;

  sdm_delay #(
      .WIDTH(1 + PERR_W),
      .DEPTH(STATUS_OFFSET - ERR_OFFSET)
  ) u_status_det_delay (
      .i_clk (i_clk),
      .i_data({active_r, err_r}),
      .o_data(status_det_delay_data)
  );

  assign {o_det_active, o_det_err} = status_det_delay_data;

  logic [2 + $bits(carrier_stats_t)-1:0] status_stats_delay_data;

  sdm_delay #(
      .WIDTH(2 + $bits(carrier_stats_t)),
      .DEPTH(STATUS_OFFSET - ERR_OFFSET - STATS_LATENCY)
  ) u_status_stats_delay (
      .i_clk (i_clk),
      .i_data({window_end, starvation, window_stats}),
      .o_data(status_stats_delay_data)
  );

  logic window_end_d;
  logic starvation_d;

  assign {window_end_d, starvation_d, o_stats} = status_stats_delay_data;
  assign o_stats_valid = valid_at[STATUS_OFFSET] && window_end_d;
  assign o_starvation = valid_at[STATUS_OFFSET] && starvation_d;

  // Parity flags of the three slices meet at the status stage.
  logic phase_par_d;
  logic coarse_par_d;
  logic loop_par_d;

  sdm_delay #(
      .WIDTH(1),
      .DEPTH(STATUS_OFFSET - RD_PHASE - 2)
  ) u_phase_par_delay (
      .i_clk (i_clk),
      .i_data(phase_par_bad),
      .o_data(phase_par_d)
  );

  sdm_delay #(
      .WIDTH(1),
      .DEPTH(STATUS_OFFSET - RD_COARSE - 2)
  ) u_coarse_par_delay (
      .i_clk (i_clk),
      .i_data(coarse_par_bad),
      .o_data(coarse_par_d)
  );

  sdm_delay #(
      .WIDTH(1),
      .DEPTH(STATUS_OFFSET - RD_LOOP - 2)
  ) u_loop_par_delay (
      .i_clk (i_clk),
      .i_data(loop_par_bad),
      .o_data(loop_par_d)
  );

  assign o_parity_err   = valid_at[STATUS_OFFSET] && (phase_par_d || coarse_par_d || loop_par_d);
  assign o_alias        = alias_r;
  assign o_status_valid = valid_at[STATUS_OFFSET];
  assign o_status_ch    = ch_r[STATUS_OFFSET];

`ifndef SYNTHESIS
  slot_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |=> !i_job_valid);
  phase_ram_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(valid_at[RD_PHASE] && valid_at[WR_OFFSET]));
  coarse_ram_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(valid_at[RD_COARSE] && valid_at[WR_COARSE]));
  loop_ram_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(valid_at[RD_LOOP] && valid_at[WR_OFFSET]));
  detector_alignment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pd_valid == dd_valid);
  detector_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dd_valid == valid_at[DET_OFFSET]);
  status_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_status_valid |-> !o_stats_valid && !o_starvation && !o_parity_err);
  starvation_at_window_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_starvation |-> o_stats_valid);

  // Spacing of the channel's jobs
  sdm_spacing_check #(
      .SPACING(SYMBOL_SPACING),
      .UNIT   ("sdm_carrier")
  ) u_spacing (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_job_valid),
      .i_ch   (i_job_ch)
  );
`endif

endmodule
