// Top-level test that sees sdm_top only through its ports, for the synthesized netlist.
module tb_gates;

  import sdm_pkg::*;
  import sdm_regs_pkg::*;
  import sdm_tb_pkg::*;
  import top_harness_pkg::*;

  localparam int CH = 5;
  localparam int VALID_BIT = 81;

  int samples;
  int watchdog;

  top_harness harness ();

  int departures = 0;
  int valid_out = 0;

  always @(posedge harness.clk) begin
    if (harness.rst_n && harness.m_tvalid && harness.m_tready) begin
      departures++;
      if (harness.m_tdata[VALID_BIT]) valid_out++;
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
    harness.start("tb_gates", watchdog);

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

    // Removal empties the hold-back, so every symbol of the stream is out
    harness.remove_channel(CH);
    repeat (20000) @(posedge harness.clk);
    expected = int'(real'(harness.source.delivered[CH]) * cfg.symbol_rate / SAMPLE_RATE);
    if (departures < expected * 98 / 100 || departures > expected * 102 / 100 + 2)
      harness.fail($sformatf(
                   "%0d records for %0d samples, expected about %0d",
                   departures,
                   harness.source.delivered[CH],
                   expected
                   ));

    $display("%0d samples, %0d records, %0d valid, STATE 0x%08h, %0d cycles",
             harness.source.delivered[CH], departures, valid_out, state, harness.cycle);
    harness.finish();
  end

endmodule
