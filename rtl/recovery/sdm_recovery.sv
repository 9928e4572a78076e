// Per-channel recovery state machine of the symbol pipeline.
module sdm_recovery
  import sdm_pkg::*;
  import sdm_recovery_pkg::*;
#(
    parameter int EVT_OFFSET    = EVT_OFFSET_DEFAULT,
    parameter int QUALIFY_FLOOR = QUALIFY_FLOOR_DEFAULT
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // job, at issue
    input  logic                           i_job_valid,
    input  symbol_job_t                    i_job,
    // job control, at CTRL_OFFSET
    output logic                           o_ctl_valid,
    output recovery_ctl_t                  o_ctl,
    // configuration and events, at EVT_OFFSET
    input  recovery_cfg_t                  i_cfg,
    input  logic             [       11:0] i_eq_gated,           // EQ_PHASE fields
    input  logic             [       11:0] i_eq_dwell,
    input  logic             [        3:0] i_eq_mma,
    input  logic                           i_eq_parity_err,
    input  logic                           i_eq_diverge,
    input  logic                           i_eq_select,
    input  logic                           i_car_parity_err,
    input  logic                           i_car_alias,
    input  logic                           i_car_beyond,
    input  logic                           i_car_pinned,
    input  logic                           i_car_starvation,
    input  logic signed      [PHASE_W-1:0] i_car_loop_freq,
    input  logic signed      [PHASE_W-1:0] i_car_coarse_freq,
    input  logic signed      [PHASE_W-1:0] i_car_resolved_freq,
    input  logic signed      [PHASE_W-1:0] i_car_r3_freq,
    input  logic                           i_mon_parity_err,
    input  logic                           i_mon_mer_ok,
    input  logic                           i_mon_mer_loss,
    input  logic                           i_mon_lock_pass,
    input  logic                           i_mon_lock_fail,
    input  logic                           i_mon_false_lock,
    input  logic                           i_mon_phase_hit,
    input  logic                           i_mon_cycle_slip,
    input  logic                           i_mon_quad_jump,
    input  logic                           i_mon_runaway,
    // parity injection for RAM 9
    input  logic                           i_inject_arm,
    input  logic             [   CH_W-1:0] i_inject_ch,
    output logic                           o_inject_done,
    // record bits, status and sample-side command, at EVT_OFFSET + 3
    output logic                           o_out_valid,
    output logic             [   CH_W-1:0] o_out_ch,
    output logic                           o_rec_valid,
    output logic                           o_rec_gap,
    output logic                           o_rec_carrier_lock,
    output logic                           o_invalidate,
    output logic             [NUM_EVT-1:0] o_events,
    output recovery_status_t               o_status,
    output logic                           o_cmd_valid,
    output sample_cmd_t                    o_cmd,
    output logic                           o_cmd_full
);

  // STAGE OFFSETS FROM ISSUE
  localparam int READ_HISTORY = EVT_OFFSET - 2;
  localparam int STAGE1 = EVT_OFFSET + 1;  // events and history word registered
  localparam int WRITE_OFFSET = EVT_OFFSET + 3;

  // JOB PIPELINE
  logic      [STAGE1:1] valid_r;
  job_info_t            info_r  [STAGE1+1];  // entry k is the job at offset k

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGE1-1:1], i_job_valid};
    end
  end

  logic control_err;

  always_ff @(posedge i_clk) begin
    info_r[1].ch <= i_job.ch;
    info_r[1].reinit <= i_job.reinit;
    info_r[1].restart <= i_job.mid.restart;
    info_r[1].sparity <= i_job.mid.sparity | i_job.ontime.sparity;
    info_r[1].los <= i_job.mid.los | i_job.ontime.los;
    info_r[1].gap <= i_job.mid.gap | i_job.ontime.gap;
    info_r[1].step <= i_job.mid.step | i_job.ontime.step;
    info_r[1].control_err <= 1'b0;
    info_r[1].icount <= i_job.icount;
    for (int k = 2; k <= STAGE1; k++) begin
      info_r[k] <= info_r[k-1];
    end
    info_r[CTRL_OFFSET].control_err <= control_err;
  end
  // WRITE-BACK PORT OF BOTH CONTEXT RAMS
  logic                     write_r;
  logic          [CH_W-1:0] write_ch_r;
  logic                     write_flip_r;
  control_word_t            control_wdata_r;
  history_word_t            history_wdata_r;

  // ISSUE, CONTROL WORD
  sdm_recovery_issue u_issue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job_valid  (i_job_valid),
      .i_job_ch     (i_job.ch),
      .i_valid      (valid_r[CTRL_OFFSET-1]),
      .i_reinit     (info_r[CTRL_OFFSET-1].reinit),
      .i_write      (write_r),
      .i_write_ch   (write_ch_r),
      .i_write_flip (write_flip_r),
      .i_write_data (control_wdata_r),
      .o_ctl_valid  (o_ctl_valid),
      .o_ctl        (o_ctl),
      .o_control_err(control_err)
  );

  // FIRST STAGE, HISTORY WORD AND EVENTS
  logic                    valid2;
  decision_in_t            stage;
  logic         [CH_W-1:0] ch2;
  logic                    add_job;

  sdm_recovery_prepare #(
      .QUALIFY_FLOOR(QUALIFY_FLOOR)
  ) u_prepare (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_read             (valid_r[READ_HISTORY]),
      .i_read_ch          (info_r[READ_HISTORY].ch),
      .i_write            (write_r),
      .i_write_ch         (write_ch_r),
      .i_write_flip       (write_flip_r),
      .i_write_data       (history_wdata_r),
      .i_cfg              (i_cfg),
      .i_eq_gated         (i_eq_gated),
      .i_eq_dwell         (i_eq_dwell),
      .i_eq_mma           (i_eq_mma),
      .i_eq_parity_err    (i_eq_parity_err),
      .i_eq_diverge       (i_eq_diverge),
      .i_eq_select        (i_eq_select),
      .i_car_parity_err   (i_car_parity_err),
      .i_car_alias        (i_car_alias),
      .i_car_beyond       (i_car_beyond),
      .i_car_pinned       (i_car_pinned),
      .i_car_starvation   (i_car_starvation),
      .i_car_loop_freq    (i_car_loop_freq),
      .i_car_coarse_freq  (i_car_coarse_freq),
      .i_car_resolved_freq(i_car_resolved_freq),
      .i_car_r3_freq      (i_car_r3_freq),
      .i_mon_parity_err   (i_mon_parity_err),
      .i_mon_mer_ok       (i_mon_mer_ok),
      .i_mon_mer_loss     (i_mon_mer_loss),
      .i_mon_lock_pass    (i_mon_lock_pass),
      .i_mon_lock_fail    (i_mon_lock_fail),
      .i_mon_false_lock   (i_mon_false_lock),
      .i_mon_phase_hit    (i_mon_phase_hit),
      .i_mon_cycle_slip   (i_mon_cycle_slip),
      .i_mon_quad_jump    (i_mon_quad_jump),
      .i_mon_runaway      (i_mon_runaway),
      .i_valid            (valid_r[STAGE1]),
      .i_job              (info_r[STAGE1]),
      .o_valid            (valid2),
      .o_stage            (stage),
      .o_ch               (ch2),
      .o_add              (add_job)
  );

  // DECISION
  state_e                      state;
  state_e                      next_state;
  history_word_t               next;
  control_word_t               control_next;
  logic          [NUM_EVT-1:0] events;
  logic                        rec_valid;
  logic                        send;
  request_e                    pending_kind;

  sdm_recovery_decision u_decision (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (valid2),
      .i_stage     (stage),
      .o_state     (state),
      .o_next_state(next_state),
      .o_next      (next),
      .o_control   (control_next),
      .o_events    (events),
      .o_rec_valid (rec_valid),
      .o_send      (send),
      .o_send_kind (pending_kind)
  );

  // OUTPUTS AND WRITE-BACK
  logic        inject_hit;
  sample_cmd_e send_kind;

  assign inject_hit = valid2 && i_inject_arm && i_inject_ch == ch2;

  always_comb begin
    case (pending_kind)
      REQ_TRACK_ON:  send_kind = CMD_TRACK_ON;
      REQ_TRACK_OFF: send_kind = CMD_TRACK_OFF;
      default:       send_kind = CMD_RESTART;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= 1'b0;
      o_out_valid <= 1'b0;
      o_inject_done <= 1'b0;
      o_cmd_valid <= 1'b0;
    end else begin
      write_r <= valid2;
      o_out_valid <= valid2;
      o_inject_done <= inject_hit;
      o_cmd_valid <= valid2 && send;
    end
  end

  always_ff @(posedge i_clk) begin
    write_ch_r <= ch2;
    write_flip_r <= inject_hit;
    control_wdata_r <= control_next;
    history_wdata_r <= next;

    o_out_ch <= ch2;
    o_rec_valid <= rec_valid;
    o_rec_gap <= next.gap;
    o_rec_carrier_lock <= state == ST_NARROW || state == ST_TRACK;
    // An add invalidates too, because a restarted channel still holds records of its old life
    o_invalidate <= events[NUM_EVT-1:1] != '0 || add_job;
    o_events <= events;
    o_status.state <= next_state;
    o_status.attempts <= next.attempts;
    o_status.relocks <= next.relocks;
    o_status.restarts <= next.restarts;
    o_status.los <= stage.job.los;
    o_cmd.ch <= ch2;
    o_cmd.count <= stage.job.icount + ICOUNT_W'(RESTART_LEAD);
    o_cmd.kind <= send_kind;
    o_cmd_full <= send && pending_kind == REQ_FULL;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (EVT_OFFSET % 2 != 0 || EVT_OFFSET < 8 || WRITE_OFFSET >= SYMBOL_SPACING) begin : g_offset_check
    $error("EVT_OFFSET must be even, at least 8 and leave the write inside the symbol spacing");
  end
  if (QUALIFY_FLOOR < 1 || QUALIFY_FLOOR >= 2 ** COUNT_W) begin : g_floor_check
    $error("QUALIFY_FLOOR must lie between 1 and the saturated count");
  end

  a_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |=> !i_job_valid);
  a_valid_in_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_valid && o_rec_valid |-> o_status.state == ST_TRACK && !o_invalidate && !o_rec_gap);
  a_restart_with_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid && o_cmd.kind == CMD_RESTART |-> o_out_valid && o_status.state == ST_RESTART);
  a_track_on_entering :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid && o_cmd.kind == CMD_TRACK_ON |-> o_out_valid && o_status.state == ST_TRACK
      && !o_cmd_full);
  a_track_off_leaving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid && o_cmd.kind == CMD_TRACK_OFF |-> o_out_valid && o_status.state != ST_TRACK
      && o_status.state != ST_RESTART && !o_cmd_full);
  a_dd_in_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctl_valid && o_ctl.eq_mode inside {EQ_GATED, EQ_DD, EQ_FINE, EQ_MMA, EQ_GATED_DFE} |->
      o_ctl.state == ST_TRACK);

  // Command spacing, rebuilt from the commands as they leave
  logic                out_add_r;
  logic [ICOUNT_W-1:0] out_icount_r;
  logic [  NUM_CH-1:0] shadow_sent;
  logic [ICOUNT_W-1:0] shadow_landing[NUM_CH];

  always_ff @(posedge i_clk) begin
    out_add_r <= add_job;
    out_icount_r <= stage.job.icount;
  end

  always_ff @(posedge i_clk) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!i_rst_n) begin
        shadow_sent[ch] <= 1'b0;
      end else if (o_out_valid && o_out_ch == CH_W'(ch)) begin
        if (o_cmd_valid) begin
          shadow_sent[ch] <= 1'b1;
          shadow_landing[ch] <= o_cmd.count;
        end else if (out_add_r || out_icount_r == shadow_landing[ch]) begin
          shadow_sent[ch] <= 1'b0;
        end
      end
    end
  end

  a_command_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid |-> o_out_valid && (!shadow_sent[o_out_ch] || out_add_r
      || out_icount_r == shadow_landing[o_out_ch]));
  a_command_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid |-> o_cmd.count == out_icount_r + ICOUNT_W'(RESTART_LEAD));
`endif

endmodule
