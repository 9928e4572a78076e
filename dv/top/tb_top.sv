// Smoke test of the demodulator top level with one 256-QAM channel.
module tb_top;

  import sdm_pkg::*;
  import sdm_tb_pkg::*;

  // SETTINGS
  localparam int CH = 5;
  localparam int IDLE_CH = 7;  // receives the transfer of the first cycle
  localparam real SYMBOL_RATE = 5.0e6;
  localparam logic [31:0] NCO_INC = 32'd375809638;  // round(2^28 x 2 x 14 / (4 x 5))
  localparam logic [31:0] ID_VALUE = 32'h5D4D0100;
  localparam int VALID_BIT = 81;

  // REGISTER MAP
  localparam logic [13:0] REG_ID = 14'h000;
  localparam logic [13:0] REG_CH_ACTIVE = 14'h008;
  localparam logic [13:0] REG_APPLY = 14'h00C;
  localparam logic [13:0] REG_APPLY_PENDING = 14'h010;
  localparam logic [13:0] CFG_BASE = 14'h400 + 14'(CH * 'h40);
  localparam logic [13:0] STATUS_BASE = 14'hC00 + 14'(CH * 'h40);

  int samples;
  int watchdog;
  int errors = 0;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // BUS MODELS
  logic                   source_tvalid;
  logic [           31:0] source_tdata;
  logic [       CH_W-1:0] source_tuser;
  logic                   poke = 1'b0;
  logic [           31:0] poke_data = '0;
  logic                   s_tready;
  logic                   m_tvalid;
  logic                   m_tready;
  logic [OUT_TDATA_W-1:0] m_tdata;

  apb_bfm #(
      .ADDR_W(14)
  ) apb (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  axis_source source (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_tvalid(source_tvalid),
      .i_tready(s_tready),
      .o_tdata (source_tdata),
      .o_tuser (source_tuser)
  );

  axis_sink sink (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_tvalid(m_tvalid),
      .o_tready(m_tready),
      .i_tdata (m_tdata)
  );

  sdm_top dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_s_axis_tvalid(source_tvalid || poke),
      .o_s_axis_tready(s_tready),
      .i_s_axis_tdata (poke ? poke_data : source_tdata),
      .i_s_axis_tuser (poke ? CH_W'(IDLE_CH) : source_tuser),
      .o_m_axis_tvalid(m_tvalid),
      .i_m_axis_tready(m_tready),
      .o_m_axis_tdata (m_tdata),
      .i_apb_psel     (apb.psel),
      .i_apb_penable  (apb.penable),
      .i_apb_pwrite   (apb.pwrite),
      .i_apb_paddr    (apb.paddr),
      .i_apb_pwdata   (apb.pwdata),
      .i_apb_pstrb    (apb.pstrb),
      .i_apb_pprot    (apb.pprot),
      .o_apb_pready   (apb.pready),
      .o_apb_prdata   (apb.prdata),
      .o_apb_pslverr  (apb.pslverr),
      .o_irq          ()
  );

  function automatic void fail(string text);
    errors++;
    if (errors <= 10) $display("FAIL: cycle %0d: %s", cycle, text);
  endfunction

  // RECORD ORDER
  // Records are taken where they enter the output unit and must leave in
  // that order, whole, with VALID only ever cleared
  logic [OUT_TDATA_W-1:0] arrived[$];
  int arrivals = 0;
  int departures = 0;
  int valid_out = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_symbol_path.record_valid) begin
        arrived.push_back(dut.u_symbol_path.record);
        arrivals++;
      end
      if (m_tvalid && m_tready) begin
        logic [OUT_TDATA_W-1:0] want;
        departures++;
        if (m_tdata[VALID_BIT]) valid_out++;
        if (arrived.size() == 0) begin
          fail("record out with none arrived");
        end else begin
          want = arrived.pop_front();
          if (((m_tdata ^ want) & ~(OUT_TDATA_W'(1) << VALID_BIT)) != '0 ||
              (m_tdata[VALID_BIT] && !want[VALID_BIT])) begin
            fail($sformatf("record %0d is %024h, expected %024h", departures, m_tdata, want));
          end
        end
      end
    end
  end

  // FIRST CYCLE AFTER RESET
  initial begin
    if (!$value$plusargs("samples=%d", samples)) samples = 5000;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 60 * samples + 200000;
    repeat (8) @(posedge clk);
    poke_data = $urandom;
    rst_n <= 1'b1;
    poke  <= 1'b1;
    fork
      apb.read_check(REG_ID, ID_VALUE);
      begin
        @(posedge clk);
        if (s_tready !== 1'b1) fail("TREADY low in the first cycle after reset");
        poke <= 1'b0;
      end
    join
    run();
  end

  task automatic apply_and_wait();
    apb.write(REG_APPLY, 32'(CH));
    apb.poll(REG_APPLY_PENDING, 32'(1) << CH, '0);
  endtask

  task automatic run();
    logic   [31:0] state;
    logic          error;
    int            expected;
    longint        limit;

    // Channel set-up through the pending copy
    apb.write_check(CFG_BASE + 14'h04, NCO_INC);
    apb.write_check(CFG_BASE + 14'h10, {16'd5120, 16'd6400});  // MER_LOSS 20 dB, MER_LOCK 25 dB
    apb.write_check(CFG_BASE + 14'h14, {16'd500, 16'd64});  // SETTLE, DWELL
    apb.write_check(CFG_BASE + 14'h18, 32'd4000);
    apb.write_check(CFG_BASE + 14'h20, 32'd1 << 27);
    apb.write_check(CFG_BASE + 14'h24, 32'd257698038);
    apb.write_check(CFG_BASE + 14'h00, {28'd0, 3'(MOD_QAM256), 1'b1});
    apply_and_wait();
    apb.read_check(REG_CH_ACTIVE, 32'(1) << CH);

    source.set_modulation(CH, MOD_QAM256);
    source.set_symbol_rate(CH, SYMBOL_RATE);
    source.set_noise_off(CH);
    source.set_enable(CH, 1'b1);
    sink.set_allowed_channels(NUM_CH'(1) << CH);
    sink.set_modulation(CH, MOD_QAM256);
    sink.set_random_ready(0.3);

    // Traffic
    limit = cycle + 60 * samples;
    while (source.delivered[CH] < samples && cycle < limit) @(posedge clk);
    apb.read(STATUS_BASE, state, error);
    source.set_enable(CH, 1'b0);
    repeat (2000) @(posedge clk);

    // Every symbol of the stream must have reached the output unit
    expected = int'(real'(source.delivered[CH]) * SYMBOL_RATE / SAMPLE_RATE);
    if (arrivals < expected * 98 / 100 || arrivals > expected * 102 / 100 + 2) begin
      fail($sformatf(
           "%0d records for %0d samples, expected about %0d",
           arrivals,
           source.delivered[CH],
           expected
           ));
    end

    // Removal empties the hold-back through the stream
    apb.write_check(CFG_BASE + 14'h00, 32'd0);
    apply_and_wait();
    limit = cycle + 20000;
    while (departures < arrivals && cycle < limit) @(posedge clk);
    repeat (200) @(posedge clk);
    if (departures != arrivals) fail($sformatf("%0d records out of %0d", departures, arrivals));

    errors += apb.errors + source.errors + sink.errors;
    $display("%0d samples, %0d records, %0d valid, STATE 0x%08h, %0d cycles", source.delivered[CH],
             departures, valid_out, state, cycle);
    if (errors == 0) begin
      $display("PASS tb_top");
      $finish;
    end else begin
      $fatal(1, "FAIL tb_top: %0d errors", errors);
    end
  endtask

  // Cycle watchdog
  initial begin
    #1;
    wait (cycle >= watchdog);
    $fatal(1, "FAIL tb_top: watchdog at cycle %0d", cycle);
  end

endmodule
