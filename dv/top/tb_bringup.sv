module tb_bringup;

  import sdm_pkg::*;
  import sdm_tb_pkg::*;
  import top_harness_pkg::*;

  // SETTINGS
  localparam int CH = 5;
  localparam real SYMBOL_RATE = 5.0e6;
  localparam logic [31:0] NCO_INC = 32'd375809638;  // round(2^28 x 2 x 14 / (4 x 5))
  localparam int VALID_BIT = 81;
  localparam int MATCH_WINDOW = 64;  // valid records used to find delay and rotation
  localparam int DELAY_SPAN = 400;  // records either side searched for the delay

  // REGISTER MAP
  localparam logic [13:0] REG_CH_ACTIVE = 14'h008;
  localparam logic [13:0] REG_APPLY = 14'h00C;
  localparam logic [13:0] REG_APPLY_PENDING = 14'h010;
  localparam logic [13:0] REG_TIMING_LOOP = 14'h028;
  localparam logic [13:0] REG_EQ_STEP = 14'h02C;
  localparam logic [13:0] REG_AGC_LOOP = 14'h034;
  localparam logic [13:0] REG_PROFILE0 = 14'h040;
  localparam logic [13:0] REG_STICKY = 14'h100 + 14'(CH * 4);
  localparam logic [13:0] CFG_BASE = 14'h400 + 14'(CH * 'h40);
  localparam logic [13:0] STATUS_BASE = 14'hC00 + 14'(CH * 'h40);

  int samples;
  int watchdog;
  int poll_cycles;
  int min_valid;
  real offset_hz;
  real esn0_db;
  int settle;
  int dwell;
  int mer_lock;
  logic [31:0] profile;
  logic [31:0] eq_step;
  logic [31:0] timing_loop;
  logic [31:0] agc_loop;
  int agc_raise;

  top_harness harness ();

  function automatic void fail(string text);
    harness.fail(text);
  endfunction

  // TRANSMITTED SYMBOLS
  // Copied out of the generator before it drops them
  int sent_i[$];
  int sent_q[$];

  always @(posedge harness.clk) begin
    longint base;
    int held;
    base = harness.source.generator[CH].symbol_base;
    held = harness.source.generator[CH].symbol_i.size();
    while (longint'(sent_i.size()) < base + held) begin
      if (longint'(sent_i.size()) < base) begin
        fail("transmitted symbol dropped before it was copied");
        sent_i.push_back(0);
        sent_q.push_back(0);
      end else begin
        sent_i.push_back(harness.source.generator[CH].symbol_i[sent_i.size()-base]);
        sent_q.push_back(harness.source.generator[CH].symbol_q[sent_q.size()-base]);
      end
    end
  end

  // RECORD ORDER AND DECISIONS
  // Records are taken where they enter the output unit and must leave in
  // that order, whole, with VALID only ever cleared
  logic [OUT_TDATA_W-1:0] arrived[$];
  int arrivals = 0;
  int departures = 0;
  int valid_out = 0;
  int valid_index[$];  // record number of each valid record
  int valid_dec_i[$];
  int valid_dec_q[$];

  always @(posedge harness.clk) begin
    if (harness.rst_n) begin
      if (harness.dut.u_symbol_path.record_valid) begin
        arrived.push_back(harness.dut.u_symbol_path.record);
        arrivals++;
      end
      if (harness.m_tvalid && harness.m_tready) begin
        logic [OUT_TDATA_W-1:0] want;
        record_t record;
        departures++;
        record = decode_record(harness.m_tdata);
        if (record.valid) begin
          valid_out++;
          valid_index.push_back(departures - 1);
          valid_dec_i.push_back(record.dec_i);
          valid_dec_q.push_back(record.dec_q);
        end
        if (arrived.size() == 0) begin
          fail("record out with none arrived");
        end else begin
          want = arrived.pop_front();
          if (((harness.m_tdata ^ want) & ~(OUT_TDATA_W'(1) << VALID_BIT)) != '0 ||
              (harness.m_tdata[VALID_BIT] && !want[VALID_BIT])) begin
            fail($sformatf("record %0d is %024h, expected %024h", departures, harness.m_tdata, want
                 ));
          end
        end
      end
    end
  end

  // STATE SEQUENCE
  // Taken from the recovery controller's decisions, so short visits are seen
  state_e job_state = ST_INIT;
  bit seen_track = 1'b0;

  always @(posedge harness.clk) begin
    if (harness.rst_n && harness.dut.u_symbol_path.rec_out_valid && harness.dut.u_symbol_path.rec_out_ch == CH_W'(CH)) begin
      state_e next;
      next = state_e'(harness.dut.u_symbol_path.rec_status.state);
      if (next != job_state) begin
        $display("cycle %0d: %s -> %s, %0d symbols sent", harness.cycle, job_state.name(),
                 next.name(), sent_i.size());
        if (next == ST_TRACK) seen_track = 1'b1;
      end
      job_state = next;
    end
  end

  // INTERNAL TRACE
  // With +trace=FILE every job of the channel is written out at issue, at the
  // equalizer output (stage 17), at the slicer input (stage 22) and at the
  // slicer output, for diagnosis only
  int trace_fd = 0;
  string trace_name;

  initial if ($value$plusargs("trace=%s", trace_name)) trace_fd = $fopen(trace_name, "w");

  always @(posedge harness.clk) begin
    if (trace_fd != 0 && harness.rst_n) begin
      if (harness.dut.u_symbol_path.job_valid && harness.dut.u_symbol_path.job.ch == CH_W'(CH))
        $fdisplay(
            trace_fd,
            "j %0d %0d %0d %0d %0d %0d %0d %0d",
            harness.cycle,
            int'($signed(
                harness.dut.u_symbol_path.job.mid.i
            )),
            int'($signed(
                harness.dut.u_symbol_path.job.mid.q
            )),
            int'($signed(
                harness.dut.u_symbol_path.job.ontime.i
            )),
            int'($signed(
                harness.dut.u_symbol_path.job.ontime.q
            )),
            harness.dut.u_symbol_path.job.mid.ontime,
            harness.dut.u_symbol_path.job.ontime.ontime,
            int'($signed(
                harness.dut.u_symbol_path.job.ontime.tsnap
            ))
        );
      if (harness.dut.u_symbol_path.y_valid && harness.dut.u_symbol_path.ch_r[17] == CH_W'(CH))
        $fdisplay(
            trace_fd,
            "y %0d %0d %0d %0d %0d",
            harness.cycle,
            int'($signed(
                harness.dut.u_symbol_path.y.i
            )),
            int'($signed(
                harness.dut.u_symbol_path.y.q
            )),
            int'($signed(
                harness.dut.u_symbol_path.x_centre_mid.i
            )),
            int'($signed(
                harness.dut.u_symbol_path.x_centre_mid.q
            ))
        );
      if (harness.dut.u_symbol_path.q_valid && harness.dut.u_symbol_path.ch_r[22] == CH_W'(CH))
        $fdisplay(
            trace_fd,
            "q %0d %0d %0d %0d",
            harness.cycle,
            int'($signed(
                harness.dut.u_symbol_path.q.i
            )),
            int'($signed(
                harness.dut.u_symbol_path.q.q
            )),
            job_state
        );
      if (harness.dut.u_symbol_path.slice_valid && harness.dut.u_symbol_path.slice_ch == CH_W'(CH))
        $fdisplay(
            trace_fd,
            "a %0d %0d %0d %0d %0d",
            harness.cycle,
            int'($signed(
                harness.dut.u_symbol_path.dec.i
            )),
            int'($signed(
                harness.dut.u_symbol_path.dec.q
            )),
            int'($signed(
                harness.dut.u_symbol_path.err.i
            )),
            int'($signed(
                harness.dut.u_symbol_path.err.q
            ))
        );
    end
  end

  initial begin
    if (!$value$plusargs("samples=%d", samples)) samples = 150000;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 60 * samples + 200000;
    if (!$value$plusargs("poll=%d", poll_cycles)) poll_cycles = 100000;
    if (!$value$plusargs("min_valid=%d", min_valid)) min_valid = 2000;
    if (!$value$plusargs("offset=%f", offset_hz)) offset_hz = 5.0e3;
    if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = 30.0;
    if (!$value$plusargs("settle=%d", settle)) settle = 4000;
    if (!$value$plusargs("dwell=%d", dwell)) dwell = 64;
    if (!$value$plusargs("mer_lock=%d", mer_lock)) mer_lock = 6400;
    // The PROFILE reset value is far below the gains the carrier unit was
    // verified with (ACQ 0/1, NARROW 2/6, TRACK 3/9), so those are written
    if (!$value$plusargs("profile=%h", profile)) profile = 32'h1233_0820;
    if (!$value$plusargs("eq_step=%h", eq_step)) eq_step = '0;
    if (!$value$plusargs("timing_loop=%h", timing_loop)) timing_loop = '0;
    if (!$value$plusargs("agc_loop=%h", agc_loop)) agc_loop = 32'h0000_CEEE;
    if (!$value$plusargs("agc_raise=%d", agc_raise)) agc_raise = 1000;
    harness.start("tb_bringup", watchdog);
    run();
  end

  task automatic apply_and_wait();
    harness.apb.write(REG_APPLY, 32'(CH));
    harness.apb.poll(REG_APPLY_PENDING, 32'(1) << CH, '0);
  endtask

  // STATUS OVER APB
  task automatic report_status();
    logic [31:0] state, mer, coarse, loop, sticky, relocks;
    logic error;
    harness.apb.read(STATUS_BASE, state, error);
    harness.apb.read(STATUS_BASE + 14'h04, mer, error);
    harness.apb.read(STATUS_BASE + 14'h08, coarse, error);
    harness.apb.read(STATUS_BASE + 14'h0C, loop, error);
    harness.apb.read(STATUS_BASE + 14'h28, relocks, error);
    harness.apb.read(REG_STICKY, sticky, error);
    $display(
        "cycle %0d: STATE 0x%04h (%s) MER %.2f dB COARSE %.0f Hz LOOP %.0f Hz RELOCKS 0x%08h STICKY 0x%04h",
        harness.cycle, state[15:0], state_e'(state[2:0]), real'(mer[15:0]) / 256.0, real'($signed
        (coarse)) * SYMBOL_RATE / 4294967296.0, real'($signed(loop)) * SYMBOL_RATE / 4294967296.0,
        relocks, sticky[15:0]);
    harness.apb.write(REG_STICKY, sticky);
  endtask

  // DECISIONS AGAINST THE TRANSMITTED SYMBOLS
  // Delay and quarter-turn rotation are found on the first valid records and
  // then held for every later one.
  function automatic void rotate(int turns, int level_i, int level_q, output int out_i,
                                 output int out_q);
    case (turns)
      0: begin
        out_i = level_i;
        out_q = level_q;
      end
      1: begin
        out_i = -level_q;
        out_q = level_i;
      end
      2: begin
        out_i = -level_i;
        out_q = -level_q;
      end
      default: begin
        out_i = level_q;
        out_q = -level_i;
      end
    endcase
  endfunction

  task automatic check_decisions();
    int best_delay, best_turns, best_hits, hits, symbol, wrong, checked, rot_i, rot_q;
    longint allowed;
    if (valid_out < MATCH_WINDOW) return;
    best_hits  = -1;
    best_delay = 0;
    best_turns = 0;
    for (int delay = -DELAY_SPAN; delay <= DELAY_SPAN; delay++) begin
      for (int turns = 0; turns < 4; turns++) begin
        hits = 0;
        for (int n = 0; n < MATCH_WINDOW; n++) begin
          symbol = valid_index[n] + delay;
          if (symbol < 0 || symbol >= sent_i.size()) continue;
          rotate(turns, sent_i[symbol], sent_q[symbol], rot_i, rot_q);
          if (rot_i == valid_dec_i[n] && rot_q == valid_dec_q[n]) hits++;
        end
        if (hits > best_hits) begin
          best_hits  = hits;
          best_delay = delay;
          best_turns = turns;
        end
      end
    end
    wrong   = 0;
    checked = 0;
    foreach (valid_index[n]) begin
      symbol = valid_index[n] + best_delay;
      if (symbol < 0 || symbol >= sent_i.size()) begin
        wrong++;
        continue;
      end
      rotate(best_turns, sent_i[symbol], sent_q[symbol], rot_i, rot_q);
      checked++;
      if (rot_i != valid_dec_i[n] || rot_q != valid_dec_q[n]) begin
        wrong++;
        $display(
            "wrong valid record: channel %0d record %0d symbol %0d expected %0d %0d seen %0d %0d",
            CH, valid_index[n], symbol, rot_i, rot_q, valid_dec_i[n], valid_dec_q[n]);
      end
    end
    allowed = wrong_allowance(MOD_QAM256, esn0_db, valid_out);
    $display(
        "decisions: delay %0d records, rotation %0d x 90 degrees, %0d of %0d valid wrong, %0.1f expected and %0d allowed at Es/N0 %0.1f dB",
        best_delay, best_turns, wrong, valid_out, expected_wrong(MOD_QAM256, esn0_db, valid_out),
        allowed, esn0_db);
    if (wrong > allowed)
      fail($sformatf(
           "%0d of %0d valid decisions wrong, at most %0d allowed by the noise",
           wrong,
           valid_out,
           allowed
           ));
  endtask

  task automatic run();
    logic   [31:0] state;
    logic          error;
    int            expected;
    longint        limit;
    longint        next_poll;

    // Global settings other than the reset values
    if (profile != '0) harness.apb.write_check(REG_PROFILE0, profile);
    if (eq_step != '0) harness.apb.write_check(REG_EQ_STEP, eq_step);
    if (timing_loop != '0) harness.apb.write_check(REG_TIMING_LOOP, timing_loop);

    // Channel set-up through the pending copy
    harness.apb.write_check(CFG_BASE + 14'h04, NCO_INC);
    harness.apb.write_check(CFG_BASE + 14'h10, {16'd5120, 16'(mer_lock)});  // MER_LOSS 20 dB
    harness.apb.write_check(CFG_BASE + 14'h14, {16'(settle), 16'(dwell)});
    harness.apb.write_check(CFG_BASE + 14'h18, 32'd4000);
    harness.apb.write_check(CFG_BASE + 14'h20, 32'd1 << 27);
    harness.apb.write_check(CFG_BASE + 14'h24, 32'd257698038);
    harness.apb.write_check(CFG_BASE + 14'h00, {28'd0, 3'(MOD_QAM256), 1'b1});
    apply_and_wait();
    harness.apb.read_check(REG_CH_ACTIVE, 32'(1) << CH);

    harness.source.set_modulation(CH, MOD_QAM256);
    harness.source.set_symbol_rate(CH, SYMBOL_RATE);
    harness.source.set_noise(CH, esn0_db);
    harness.source.set_carrier(CH, offset_hz);
    harness.source.set_enable(CH, 1'b1);
    harness.sink.set_allowed_channels(NUM_CH'(1) << CH);
    harness.sink.set_modulation(CH, MOD_QAM256);
    harness.sink.set_random_ready(0.3);
    $display("offset %.0f Hz, Es/N0 %.1f dB, %0d samples", offset_hz, esn0_db, samples);

    // Traffic with status polling
    limit = harness.cycle + 60 * samples;
    next_poll = harness.cycle + poll_cycles;
    while (harness.source.delivered[CH] < samples && harness.cycle < limit) begin
      @(posedge harness.clk);

      // The blind DC and I/Q loops acquire at the reset shifts and must then
      // be slowed, because at shift 10 their own jitter limits 256-QAM to
      // about 27 dB
      if (agc_raise >= 0 && sent_i.size() >= agc_raise) begin
        harness.apb.write_check(REG_AGC_LOOP, agc_loop);
        agc_raise = -1;
      end

      if (harness.cycle >= next_poll) begin
        report_status();
        next_poll = harness.cycle + poll_cycles;
      end
    end
    report_status();
    harness.apb.read(STATUS_BASE, state, error);
    harness.source.set_enable(CH, 1'b0);
    repeat (2000) @(posedge harness.clk);

    // Every symbol of the stream must have reached the output unit
    expected = int'(real'(harness.source.delivered[CH]) * SYMBOL_RATE / SAMPLE_RATE);
    if (arrivals < expected * 98 / 100 || arrivals > expected * 102 / 100 + 2) begin
      fail($sformatf(
           "%0d records for %0d samples, expected about %0d",
           arrivals,
           harness.source.delivered[CH],
           expected
           ));
    end

    // Removal empties the hold-back through the stream
    harness.apb.write_check(CFG_BASE + 14'h00, 32'd0);
    apply_and_wait();
    limit = harness.cycle + 20000;
    while (departures < arrivals && harness.cycle < limit) @(posedge harness.clk);
    repeat (200) @(posedge harness.clk);
    if (departures != arrivals) fail($sformatf("%0d records out of %0d", departures, arrivals));

    // Tracking reached with enough valid records
    if (!seen_track) fail("channel never reached TRACK");
    if (state[2:0] != 3'(ST_TRACK) || !state[6])
      fail($sformatf("STATE 0x%08h at the end, expected TRACK with records valid", state));
    if (valid_out < min_valid)
      fail($sformatf("%0d valid records, expected %0d", valid_out, min_valid));
    check_decisions();

    $display("%0d samples, %0d records, %0d valid, STATE 0x%08h, %0d cycles",
             harness.source.delivered[CH], departures, valid_out, state, harness.cycle);
    harness.finish();
  endtask

endmodule
