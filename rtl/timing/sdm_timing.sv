// Timing recovery: rate-plan filters, Farrow, decimation to T/2, Gardner loop.
module sdm_timing
  import sdm_pkg::*;
  import sdm_timing_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  sample_flow_t            i_flow,
    input  rate_plan_e              i_rate_plan [NUM_CH],
    input  mod_e                    i_modulation[NUM_CH],
    input  logic         [     7:0] i_loop_kp,
    input  logic         [     7:0] i_loop_ki,
    input  logic         [    15:0] i_runaway,
    input  logic                    i_pinj_arm,
    input  logic         [CH_W-1:0] i_pinj_ch,
    input  logic         [     3:0] i_pinj_ram,
    output logic                    o_pinj_done,
    output logic                    o_t2_valid,
    output logic         [CH_W-1:0] o_t2_ch,
    output t2_sample_t              o_t2,
    output logic                    o_loop_valid,
    output timing_loop_t            o_loop
);

  job_t       job;
  iq_t        sample;
  rate_plan_e plan;
  logic       pinj_hit;
  logic       pinj_taken_r;
  logic       pinj_done_r;

  logic       rate_valid;
  job_t       rate_job;
  iq_t        farrow_in    [2];
  logic       interp_valid;
  job_t       interp_job;
  iq_t        t2;

  // JOB
  assign plan = (i_rate_plan[i_flow.ch] == RATE_UP2 || i_rate_plan[i_flow.ch] == RATE_DOWN2)
      ? i_rate_plan[i_flow.ch] : RATE_BYPASS;

  assign pinj_hit = i_valid && i_pinj_arm && !pinj_taken_r && i_flow.ch == i_pinj_ch
      && i_pinj_ram >= 4'(RAM_RATE) && i_pinj_ram <= 4'(RAM_LOOP);

  always_comb begin
    job.ch = i_flow.ch;
    job.seq = i_flow.seq;
    job.reinit = i_flow.reinit;
    job.repeat_job = i_flow.repeat_job;
    job.first_ontime = i_flow.first_ontime;
    job.track = i_flow.track;
    job.nco = i_flow.nco;
    job.flags.gap = i_flow.gap;
    job.flags.los = i_flow.los;
    job.flags.sparity = i_flow.sparity;
    job.flags.restart = i_flow.restart;
    job.flags.step = i_flow.step;
    job.plan = plan;
    job.norm = GARDNER_NORM[i_modulation[i_flow.ch]];
    job.flip.rate = pinj_hit && i_pinj_ram == 4'(RAM_RATE);
    job.flip.interp = pinj_hit && i_pinj_ram == 4'(RAM_INTERP);
    job.flip.loop = pinj_hit && i_pinj_ram == 4'(RAM_LOOP);
    sample.i = i_flow.i;
    sample.q = i_flow.q;
  end

  // PARITY INJECTION
  // One injection per arming, because ARM is cleared a cycle after o_pinj_done and a job of the
  // same channel can enter in between.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pinj_taken_r <= 1'b0;
      pinj_done_r  <= 1'b0;
    end else begin
      pinj_done_r <= pinj_hit;
      if (!i_pinj_arm) pinj_taken_r <= 1'b0;
      else if (pinj_hit) pinj_taken_r <= 1'b1;
    end
  end

  assign o_pinj_done = pinj_done_r;

  // STAGES
  sdm_timing_rate u_rate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_valid),
      .i_job      (job),
      .i_sample   (sample),
      .o_valid    (rate_valid),
      .o_job      (rate_job),
      .o_farrow_in(farrow_in)
  );

  sdm_timing_interp u_interp (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (rate_valid),
      .i_job      (rate_job),
      .i_farrow_in(farrow_in),
      .o_valid    (interp_valid),
      .o_job      (interp_job),
      .o_t2       (t2)
  );

  sdm_timing_loop u_loop (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (interp_valid),
      .i_job       (interp_job),
      .i_t2        (t2),
      .i_loop_kp   (i_loop_kp),
      .i_loop_ki   (i_loop_ki),
      .i_runaway   (i_runaway),
      .o_t2_valid  (o_t2_valid),
      .o_t2_ch     (o_t2_ch),
      .o_t2        (o_t2),
      .o_loop_valid(o_loop_valid),
      .o_loop      (o_loop)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  sdm_spacing_check #(
      .SPACING(SAMPLE_SPACING),
      .UNIT   ("sdm_timing")
  ) u_spacing (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_ch   (i_flow.ch)
  );
  a_repeat_delivers_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_flow.repeat_job |-> i_flow.nco.farrow_new == 2'd0);
  a_one_injection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pinj_done_r |-> !pinj_hit);
  a_loop_only_with_ontime :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_loop_valid |-> $past(
      o_t2_valid, LAT_LOOP - LAT_T2
  ) && $past(
      o_t2.ontime, LAT_LOOP - LAT_T2
  ));
`endif

endmodule
