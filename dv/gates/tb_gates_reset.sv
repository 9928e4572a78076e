`timescale 1ns / 1ps
// Reset of the sdm_top netlist from an unknown state, every control output known after it.
module tb_gates_reset;

  import sdm_pkg::*;
  import sdm_regs_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int IDLE_CYCLES = 32;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  int                     errors = 0;
  int                     cycle = 0;

  logic                   s_tvalid = 1'b0;
  logic [           31:0] s_tdata = '0;
  logic [       CH_W-1:0] s_tuser = '0;
  logic                   m_tready = 1'b0;
  logic                   psel = 1'b0;
  logic                   penable = 1'b0;
  logic                   pwrite = 1'b0;
  logic [ADDR_W-1:0]      paddr = '0;
  logic [           31:0] pwdata = '0;
  logic [            3:0] pstrb = '0;
  logic [            2:0] pprot = '0;

  wire                    s_tready;
  wire                    m_tvalid;
  wire  [OUT_TDATA_W-1:0] m_tdata;
  wire                    pready;
  wire  [           31:0] prdata;
  wire                    pslverr;
  wire                    irq;

  always #1 clk = ~clk;

  sdm_top dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_s_axis_tvalid(s_tvalid),
      .o_s_axis_tready(s_tready),
      .i_s_axis_tdata (s_tdata),
      .i_s_axis_tuser (s_tuser),
      .o_m_axis_tvalid(m_tvalid),
      .i_m_axis_tready(m_tready),
      .o_m_axis_tdata (m_tdata),
      .i_apb_psel     (psel),
      .i_apb_penable  (penable),
      .i_apb_pwrite   (pwrite),
      .i_apb_paddr    (paddr),
      .i_apb_pwdata   (pwdata),
      .i_apb_pstrb    (pstrb),
      .i_apb_pprot    (pprot),
      .o_apb_pready   (pready),
      .o_apb_prdata   (prdata),
      .o_apb_pslverr  (pslverr),
      .o_irq          (irq)
  );

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("FAIL: tb_gates_reset at cycle %0d: %s", cycle, text);
  endtask

  // CONTROL OUTPUTS
  // Checked at the falling edge, half a cycle after the cells have switched
  task automatic check_known(input string phase);
    if ($isunknown(s_tready)) fail({"o_s_axis_tready unknown ", phase});
    if ($isunknown(m_tvalid)) fail({"o_m_axis_tvalid unknown ", phase});
    if ($isunknown(pready)) fail({"o_apb_pready unknown ", phase});
    if ($isunknown(pslverr)) fail({"o_apb_pslverr unknown ", phase});
    if ($isunknown(irq)) fail({"o_irq unknown ", phase});
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
  endtask

  initial begin
    logic [31:0] id;
    int          wait_cycles;

    // RESET
    // The outputs are checked from the second edge of reset, as in the RTL benches
    step();
    for (int n = 1; n < RESET_CYCLES; n++) begin
      step();
      check_known("in reset");
      if (s_tready !== 1'b0 || m_tvalid !== 1'b0 || pready !== 1'b0 || irq !== 1'b0)
        fail("a control output is high in reset");
    end
    rst_n = 1'b1;

    // IDLE AFTER RESET
    step();
    check_known("in the first cycle after reset");
    if (s_tready !== 1'b1) fail("TREADY low in the first cycle after reset");
    for (int n = 0; n < IDLE_CYCLES; n++) begin
      step();
      check_known("after reset");
      if (m_tvalid !== 1'b0) fail("TVALID high with no channel");
      if (irq !== 1'b0) fail("interrupt with no channel");
    end

    // ID READ OVER APB
    psel = 1'b1;
    paddr = REG_ID;
    step();
    penable = 1'b1;
    wait_cycles = 0;
    do begin
      step();
      check_known("in the ID read");
      wait_cycles++;
    end while (pready !== 1'b1 && wait_cycles < 16);
    id = prdata;
    if (pready !== 1'b1) fail("no PREADY on the ID read");
    if (id !== ID_VALUE) fail($sformatf("ID reads %08h, expected %08h", id, ID_VALUE));
    if (pslverr !== 1'b0) fail("PSLVERR on the ID read");
    psel = 1'b0;
    penable = 1'b0;
    step();
    check_known("after the ID read");

    if (errors == 0) begin
      $display("PASS tb_gates_reset: %0d cycles, outputs known from the second reset edge, ID %08h",
               cycle, id);
    end else begin
      $display("FAIL tb_gates_reset: %0d errors", errors);
    end
    $finish;
  end

endmodule
