module tb_top;

  import sdm_pkg::*;
  import sdm_regs_pkg::*;
  import sdm_tb_pkg::*;
  import top_harness_pkg::*;

  localparam int CH = 5;
  localparam int VALID_BIT = 81;

  int samples;
  int watchdog;

  top_harness harness ();

  // RECORD ORDER
  // Records are taken where they enter the output unit and must leave in
  // that order, whole, with VALID only ever cleared
  logic [OUT_TDATA_W-1:0] arrived[$];
  int arrivals = 0;
  int departures = 0;
  int valid_out = 0;

  always @(posedge harness.clk) begin
    if (harness.rst_n) begin
      if (harness.dut.u_symbol_path.record_valid) begin
        arrived.push_back(harness.dut.u_symbol_path.record);
        arrivals++;
      end
      if (harness.m_tvalid && harness.m_tready) begin
        logic [OUT_TDATA_W-1:0] want;
        departures++;
        if (harness.m_tdata[VALID_BIT]) valid_out++;
        if (arrived.size() == 0) begin
          harness.fail("record out with none arrived");
        end else begin
          want = arrived.pop_front();
          if (((harness.m_tdata ^ want) & ~(OUT_TDATA_W'(1) << VALID_BIT)) != '0 ||
              (harness.m_tdata[VALID_BIT] && !want[VALID_BIT]))
            harness.fail($sformatf(
                         "record %0d is %024h, expected %024h", departures, harness.m_tdata, want));
        end
      end
    end
  end

  initial begin
    channel_cfg_t cfg;
    stream_cfg_t stream;
    logic [31:0] state;
    int expected;
    longint limit;

    if (!$value$plusargs("samples=%d", samples)) samples = 5000;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 60 * samples + 200000;
    harness.start("tb_top", watchdog);

    // Channel set-up through the pending copy
    cfg = recommended_cfg(MOD_QAM256, 5.0e6);
    harness.add_channel(CH, cfg);

    stream = default_stream(CH + 1);
    harness.start_stream(CH, cfg, stream);
    harness.source.set_noise_off(CH);
    harness.sink.set_allowed_channels(NUM_CH'(1) << CH);
    harness.sink.set_random_ready(0.3);

    // Traffic
    limit = harness.cycle + 60 * samples;
    while (harness.source.delivered[CH] < samples && harness.cycle < limit) @(posedge harness.clk);
    harness.read_state(CH, state);
    harness.stop_stream(CH);
    repeat (2000) @(posedge harness.clk);

    // Every symbol of the stream must have reached the output unit
    expected = int'(real'(harness.source.delivered[CH]) * cfg.symbol_rate / SAMPLE_RATE);
    if (arrivals < expected * 98 / 100 || arrivals > expected * 102 / 100 + 2)
      harness.fail($sformatf(
                   "%0d records for %0d samples, expected about %0d",
                   arrivals,
                   harness.source.delivered[CH],
                   expected
                   ));

    // Removal empties the hold-back through the stream
    harness.remove_channel(CH);
    limit = harness.cycle + 20000;
    while (departures < arrivals && harness.cycle < limit) @(posedge harness.clk);
    repeat (200) @(posedge harness.clk);
    if (departures != arrivals)
      harness.fail($sformatf("%0d records out of %0d", departures, arrivals));

    $display("%0d samples, %0d records, %0d valid, STATE 0x%08h, %0d cycles",
             harness.source.delivered[CH], departures, valid_out, state, harness.cycle);
    harness.finish();
  end

endmodule
