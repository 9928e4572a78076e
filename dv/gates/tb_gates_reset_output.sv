`timescale 1ns / 1ps
// Reset of the sdm_output netlist from an unknown state, every control output known after it.
module tb_gates_reset_output;

  import sdm_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int IDLE_CYCLES = 32;
  localparam int FREE_W = $clog2(OUT_FIFO_DEPTH) + 1;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  int                     errors = 0;
  int                     cycle = 0;

  wire  [     NUM_CH-1:0] busy;
  wire  [     FREE_W-1:0] fifo_free;
  wire                    tvalid;
  wire  [OUT_TDATA_W-1:0] tdata;

  always #1 clk = ~clk;

  sdm_output dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_valid        (1'b0),
      .i_record       ('0),
      .i_invalidate   (1'b0),
      .i_remove       ('0),
      .i_restart_hold ('0),
      .o_busy         (busy),
      .o_fifo_free    (fifo_free),
      .o_m_axis_tvalid(tvalid),
      .i_m_axis_tready(1'b1),
      .o_m_axis_tdata (tdata)
  );

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("FAIL: tb_gates_reset_output at cycle %0d: %s", cycle, text);
  endtask

  // Checked at the falling edge, half a cycle after the cells have switched
  task automatic check(input string phase);
    if ($isunknown(tvalid) || tvalid !== 1'b0) fail({"TVALID not low ", phase});
    if ($isunknown(busy) || busy !== '0) fail({"busy not clear ", phase});
    if (fifo_free !== FREE_W'(OUT_FIFO_DEPTH)) fail({"FIFO credits not full ", phase});
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
  endtask

  initial begin
    step();
    for (int n = 1; n < RESET_CYCLES; n++) begin
      step();
      check("in reset");
    end
    rst_n = 1'b1;
    for (int n = 0; n < IDLE_CYCLES; n++) begin
      step();
      check("after reset");
    end

    if (errors == 0) begin
      $display("PASS tb_gates_reset: %0d cycles, outputs known from the second reset edge", cycle);
    end else begin
      $display("FAIL tb_gates_reset: %0d errors", errors);
    end
    $finish;
  end

endmodule
