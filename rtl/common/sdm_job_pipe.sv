// Channel, reinit and parity-injection marks of the jobs in a symbol-side unit.
module sdm_job_pipe
  import sdm_pkg::*;
#(
    parameter int DEPTH     = 48,  // stages, stage k holds the job issued k cycles ago
    parameter int INJECT_AT = 1    // stage of the context write that takes an injection
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_job_valid,
    input  logic [      CH_W-1:0] i_job_ch,
    input  logic                  i_job_reinit,
    input  logic                  i_inject_arm,
    input  logic [      CH_W-1:0] i_inject_ch,
    output logic [     DEPTH-1:0] o_valid_at,
    output logic [      CH_W-1:0] o_ch          [1:DEPTH-1],
    output logic                  o_reinit      [1:DEPTH-1],
    output logic                  o_inject      [1:DEPTH-1],
    output logic                  o_inject_take
);

  logic [DEPTH-1:1] valid_r;

  assign o_valid_at = {valid_r, i_job_valid};
  assign o_inject_take = o_valid_at[INJECT_AT] && i_inject_arm && i_inject_ch == o_ch[INJECT_AT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[DEPTH-2:1], i_job_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    o_ch[1]     <= i_job_ch;
    o_reinit[1] <= i_job_reinit;
    o_inject[1] <= 1'b0;
    for (int stage = 2; stage < DEPTH; stage++) begin
      o_ch[stage]     <= o_ch[stage-1];
      o_reinit[stage] <= o_reinit[stage-1];
      o_inject[stage] <= (stage - 1 == INJECT_AT) ? o_inject_take : o_inject[stage-1];
    end
  end

endmodule
