// Control context word of the recovery controller, read at issue.
module sdm_recovery_issue
  import sdm_pkg::*;
  import sdm_recovery_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // read at issue
    input  logic                     i_job_valid,
    input  logic          [CH_W-1:0] i_job_ch,
    // job at CTRL_OFFSET - 1
    input  logic                     i_valid,
    input  logic                     i_reinit,
    // write-back
    input  logic                     i_write,
    input  logic          [CH_W-1:0] i_write_ch,
    input  logic                     i_write_flip,
    input  control_word_t            i_write_data,
    // job control, at CTRL_OFFSET
    output logic                     o_ctl_valid,
    output recovery_ctl_t            o_ctl,
    output logic                     o_control_err
);

  // CONTROL RAM
  control_word_t control_rdata;
  logic          control_rpar_err;

  // Reads land on even offsets and writes on odd ones, so the two never meet
  sdm_ram_1p #(
      .DEPTH(NUM_CH),
      .WIDTH($bits(control_word_t))
  ) u_control_ram (
      .i_clk      (i_clk),
      .i_en       (i_job_valid | i_write),
      .i_we       (i_write),
      .i_addr     (i_write ? i_write_ch : i_job_ch),
      .i_wdata    (i_write_data),
      .i_wpar_flip(i_write_flip),
      .o_rdata    (control_rdata),
      .o_rpar_err (control_rpar_err)
  );

  // JOB CONTROL
  control_word_t control_r;
  logic          control_par_r;
  control_word_t control_use;

  always_ff @(posedge i_clk) begin
    control_r <= control_rdata;
    control_par_r <= control_rpar_err;
  end

  assign o_control_err = i_valid & control_par_r & ~i_reinit;
  assign control_use   = (i_reinit || control_par_r) ? '0 : control_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ctl_valid <= 1'b0;
    end else begin
      o_ctl_valid <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_ctl <= control_of(control_use);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_control_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_job_valid && i_write));
`endif

endmodule
