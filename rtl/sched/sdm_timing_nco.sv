// Timing NCO step of one job, two register stages.
module sdm_timing_nco
  import sdm_pkg::*;
  import sdm_sched_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic signed [NCO_POS_W-1:0] i_pos,
    input  logic        [          1:0] i_farrow_new,
    input  logic        [   TNCO_W-1:0] i_nco_inc,
    input  logic signed [  TLOOP_W-1:0] i_loop,
    input  logic                        i_t4_phase,
    output logic                        o_valid,
    output nco_step_t                   o_step,
    output logic signed [NCO_POS_W-1:0] o_pos,
    output logic                        o_owe_repeat,
    output logic                        o_t2,
    output logic                        o_t4_phase
);

  localparam int INC_SUM_W = TNCO_W + 2;
  localparam int INT_W = NCO_POS_W - TNCO_FRAC_W;

  // STAGE A, INCREMENT AND NEW FARROW INPUTS
  logic signed [INC_SUM_W-1:0] inc_sum;
  logic        [   TNCO_W-1:0] inc_sat;
  logic signed [NCO_POS_W-1:0] pos0;

  logic                        a_valid_r;
  logic        [   TNCO_W-1:0] a_inc_r;
  logic signed [NCO_POS_W-1:0] a_pos0_r;
  logic        [          1:0] a_farrow_new_r;
  logic                        a_t4_phase_r;

  assign inc_sum = $signed({2'b00, i_nco_inc}) + INC_SUM_W'(i_loop);

  // The sum is clamped to UQ4.28, so a loop output larger than the nominal
  // increment stops the NCO instead of running it backwards.
  always_comb begin
    if (inc_sum[INC_SUM_W-1]) inc_sat = '0;
    else if (inc_sum[TNCO_W]) inc_sat = '1;
    else inc_sat = inc_sum[TNCO_W-1:0];
  end

  assign pos0 = i_pos - $signed({{(INT_W - 2) {1'b0}}, i_farrow_new, {TNCO_FRAC_W{1'b0}}});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    a_inc_r <= inc_sat;
    a_pos0_r <= pos0;
    a_farrow_new_r <= i_farrow_new;
    a_t4_phase_r <= i_t4_phase;
  end

  // STAGE B, FIRST AND SECOND TAKE
  // Both sums are 32-bit adds with carry out. They are used only when the
  // position is already negative, where it lies in [-2, 0) and fits 32 bits,
  // and the second only when inc < 2, where twice inc fits too.
  logic signed [NCO_POS_W-1:0] pos0_short;
  logic signed [NCO_POS_W-1:0] pos1;
  logic signed [NCO_POS_W-1:0] pos2;

  logic                        b_valid_r;
  logic signed [NCO_POS_W-1:0] b_pos0_r;
  logic signed [NCO_POS_W-1:0] b_pos1_r;
  logic signed [NCO_POS_W-1:0] b_pos2_r;
  logic        [          1:0] b_farrow_new_r;
  logic                        b_t4_phase_r;

  assign pos0_short = NCO_POS_W'($signed(a_pos0_r[TNCO_W-1:0]));
  assign pos1 = pos0_short + $signed({1'b0, a_inc_r});
  assign pos2 = pos0_short + $signed({1'b0, a_inc_r[TNCO_W-2:0], 1'b0});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b_pos0_r <= a_pos0_r;
    b_pos1_r <= pos1;
    b_pos2_r <= pos2;
    b_farrow_new_r <= a_farrow_new_r;
    b_t4_phase_r <= a_t4_phase_r;
  end

  // STAGE C, SELECT INTO THE CALLER'S REGISTERS
  logic take0;
  logic take1;
  logic [1:0] owed;

  assign take0 = b_pos0_r[NCO_POS_W-1];
  assign take1 = take0 && b_pos1_r[NCO_POS_W-1];
  assign owed = {take1, take0 && !take1};

  assign o_valid = b_valid_r;
  assign o_owe_repeat = take1 && b_pos2_r[NCO_POS_W-1];
  assign o_t2 = owed[1] || (owed[0] && b_t4_phase_r);
  assign o_t4_phase = b_t4_phase_r ^ owed[0];

  always_comb begin
    if (take1) o_pos = b_pos2_r;
    else if (take0) o_pos = b_pos1_r;
    else o_pos = b_pos0_r;
  end

  // Base is 3 where the integer part is -2, and the position is never below -2
  always_comb begin
    o_step = '0;
    o_step.farrow_new = b_farrow_new_r;
    o_step.t4_phase = b_t4_phase_r;
    o_step.owed = owed;
    if (take0) begin
      o_step.mu0   = b_pos0_r[TNCO_FRAC_W-1-:MU_W];
      o_step.base0 = {1'b0, !b_pos0_r[TNCO_FRAC_W]};
    end
    if (take1) begin
      o_step.mu1   = b_pos1_r[TNCO_FRAC_W-1-:MU_W];
      o_step.base1 = {1'b0, !b_pos1_r[TNCO_FRAC_W]};
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  localparam logic signed [NCO_POS_W-1:0] POS_MIN = -(NCO_POS_W'(2) <<< TNCO_FRAC_W);

  a_pos_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_pos >= POS_MIN);

  a_farrow_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_farrow_new <= 2'd2);

  a_take_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_valid_r && take0 |-> b_pos0_r >= POS_MIN);
`endif

endmodule
