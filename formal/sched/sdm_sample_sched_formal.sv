// Formal harness of the sample scheduler: spacing, progress and the command landings.
module sdm_sample_sched_formal
  import sdm_pkg::*;
  import sdm_sched_pkg::*;
#(
    parameter int CHECKS = 0  // 0 spacing, 1 progress and job latency, 2 command landings
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic        [     NUM_CH-1:0] i_active,
    input rate_plan_e                    i_rate_plan   [NUM_CH],
    input logic        [     TNCO_W-1:0] i_nco_inc     [NUM_CH],
    input logic        [     NUM_CH-1:0] i_add,
    input logic        [     NUM_CH-1:0] i_hold,
    input logic        [     NUM_CH-1:0] i_nonempty,
    input logic        [     NUM_CH-1:0] i_backlog,
    input logic                          i_loop_valid,
    input timing_loop_t                  i_loop,
    input logic                          i_cmd_valid,
    input sample_cmd_t                   i_cmd,
    input logic                          i_t2_valid,
    input logic        [       CH_W-1:0] i_t2_ch,
    input logic        [INTERP_CNT_W-1:0] i_fifo_count [NUM_CH]
);

  logic        [NUM_CH-1:0] busy;
  logic                     pop_valid;
  logic        [  CH_W-1:0] pop_ch;
  logic                     job_valid;
  sample_job_t              job;

  sdm_sample_sched u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_active       (i_active),
      .i_rate_plan    (i_rate_plan),
      .i_nco_inc      (i_nco_inc),
      .i_add          (i_add),
      .i_hold         (i_hold),
      .o_busy         (busy),
      .i_nonempty     (i_nonempty),
      .i_backlog      (i_backlog),
      .o_pop_valid    (pop_valid),
      .o_pop_ch       (pop_ch),
      .o_job_valid    (job_valid),
      .o_job          (job),
      .i_loop_valid   (i_loop_valid),
      .i_loop         (i_loop),
      .i_cmd_valid    (i_cmd_valid),
      .i_cmd          (i_cmd),
      .i_t2_valid     (i_t2_valid),
      .i_t2_ch        (i_t2_ch),
      .i_fifo_count   (i_fifo_count)
  );

  // ENVIRONMENT
  // Reset in the first cycle only. A channel is added and its active bit changes only when
  // it is idle, as the register unit's apply does.
  logic              started_r;
  logic [NUM_CH-1:0] active_r;

  initial started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    active_r  <= i_active;
  end

  always_comb begin
    assume (i_rst_n == started_r);
    assume ((i_add & busy) == '0);
    assume ((i_backlog & ~i_nonempty) == '0);
    if (started_r) assume (((i_active ^ active_r) & busy) == '0);
  end

  // A register with no initial value that holds itself is a free constant
  logic [CH_W-1:0] track_ch;

  always_ff @(posedge i_clk) track_ch <= track_ch;

  // SPACING OF THE GRANTS OF EVERY CHANNEL
  localparam int TIMER_LOAD = SCHED_BUSY_CYCLES - 1;
  localparam int TIMER_W = $clog2(SCHED_BUSY_CYCLES);

  logic [5:0] since_grant_r[NUM_CH];

  always_ff @(posedge i_clk) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!i_rst_n) since_grant_r[ch] <= 6'(SAMPLE_SPACING);
      else if (u_dut.issue && u_dut.grant[ch]) since_grant_r[ch] <= 6'd1;
      else if (since_grant_r[ch] < 6'(SAMPLE_SPACING)) begin
        since_grant_r[ch] <= since_grant_r[ch] + 6'd1;
      end
    end
  end

  // Job output a fixed time after the grant
  logic [           CH_W-1:0] grant_ch;
  logic [SCHED_JOB_DELAY-1:0] issue_r;
  logic [           CH_W-1:0] grant_ch_r[SCHED_JOB_DELAY];

  always_comb begin
    grant_ch = '0;
    for (int ch = 0; ch < NUM_CH; ch++) if (u_dut.grant[ch]) grant_ch = grant_ch | CH_W'(ch);
  end

  always_ff @(posedge i_clk) begin
    issue_r[0]    <= i_rst_n && u_dut.issue;
    grant_ch_r[0] <= grant_ch;
    for (int stage = 1; stage < SCHED_JOB_DELAY; stage++) begin
      issue_r[stage]    <= i_rst_n && issue_r[stage-1];
      grant_ch_r[stage] <= grant_ch_r[stage-1];
    end
  end

  // PROGRESS
  // Cycles a standing request of each channel has waited without a grant
  logic [CH_W:0] wait_r[NUM_CH];

  always_ff @(posedge i_clk) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!i_rst_n || !u_dut.req[ch] || u_dut.grant[ch]) wait_r[ch] <= '0;
      else wait_r[ch] <= wait_r[ch] + 1'b1;
    end
  end

  // COMMAND SHADOW OF THE TRACKED CHANNEL
  // The T/2 count is rebuilt from the jobs as they leave. The symbol side sends the
  // channel's next command only once the previous one has landed, so the shadow holds one
  // command. A job leaves four cycles after it read its channel state, so only jobs that
  // leave four or more cycles after the command was taken must see it.
  localparam int READ_TO_JOB = SCHED_JOB_DELAY - 1;

  logic                track_job;
  logic                job_t2;
  logic                landing;  // the job carries the restart flag
  logic                due;  // the job must land the pending command
  logic [ICOUNT_W-1:0] count_r;
  logic                pending_r;
  sample_cmd_e         kind_r;
  logic [ICOUNT_W-1:0] target_r;
  logic [2:0]          age_r;  // cycles since the command was taken, saturating

  assign track_job = job_valid && job.ch == track_ch;
  assign job_t2    = job.nco.owed[1] || (job.nco.owed[0] && job.nco.t4_phase);
  assign landing   = track_job && job.restart;
  assign due       = track_job && pending_r && age_r >= 3'(READ_TO_JOB) && job_t2 &&
      count_r == target_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_add[track_ch]) begin
      count_r   <= '0;
      pending_r <= 1'b0;
    end else begin
      if (track_job) count_r <= count_r + ICOUNT_W'(job_t2);
      if (age_r != '1) age_r <= age_r + 3'd1;
      if (!i_active[track_ch]) begin
        pending_r <= 1'b0;
      end else if (i_cmd_valid && i_cmd.ch == track_ch) begin
        pending_r <= 1'b1;
        kind_r    <= i_cmd.kind;
        target_r  <= i_cmd.count;
        age_r     <= '0;
      end else if (landing || due) begin
        pending_r <= 1'b0;
      end
    end
  end

  // PROPERTIES
  if (CHECKS == 0) begin : g_spacing
    // The timer check is the induction's helper
    for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_channel
      always_comb begin
        if (i_rst_n) begin
          if (u_dut.issue && u_dut.grant[ch]) begin
            a_grant_spacing : assert (since_grant_r[ch] >= 6'(SAMPLE_SPACING));
          end
          if (since_grant_r[ch] < 6'(SAMPLE_SPACING)) begin
            a_timer_follows : assert (
                u_dut.timer_r[ch] == TIMER_W'(TIMER_LOAD + 1 - since_grant_r[ch]));
          end
        end
      end
    end
  end else if (CHECKS == 1) begin : g_progress
    for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_channel
      always_comb begin
        if (i_rst_n) a_progress : assert (wait_r[ch] < (CH_W + 1)'(NUM_CH));
      end
    end
    always_comb begin
      if (i_rst_n) begin
        a_job_latency : assert (job_valid == issue_r[SCHED_JOB_DELAY-1] &&
                                (!job_valid || job.ch == grant_ch_r[SCHED_JOB_DELAY-1]));
      end
    end
  end else begin : g_commands
    always_comb begin
      if (i_rst_n) begin
        assume (!(i_cmd_valid && i_cmd.ch == track_ch && pending_r));
        if (i_cmd_valid && i_cmd.ch == track_ch && i_active[track_ch] && !i_add[track_ch]) begin
          a_slot_empty_at_command : assert (!u_dut.pend_r[track_ch]);
        end
        if (started_r && !active_r[track_ch]) begin
          a_inactive_cleared : assert (!u_dut.pend_r[track_ch] && !u_dut.track_r[track_ch]);
        end
        if (landing) begin
          a_restart_lands_at_count : assert (pending_r && kind_r == CMD_RESTART && job_t2 &&
                                             count_r == target_r);
          a_restart_clears_track : assert (!job.track);
        end
        if (due && kind_r == CMD_RESTART) begin
          a_restart_not_missed : assert (job.restart);
        end
        if (due && kind_r != CMD_RESTART) begin
          a_track_lands_at_count : assert (job.track == (kind_r == CMD_TRACK_ON) && !job.restart);
        end
      end
    end
  end

endmodule
