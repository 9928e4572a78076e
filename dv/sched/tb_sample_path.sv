// Testbench of the sample path wiring: ingest, scheduler, AGC, timing and interpolant FIFOs.
module tb_sample_path;

  import sdm_pkg::*;
  import sdm_sched_pkg::*;

  localparam real CLOCK_MHZ = 575.0;
  localparam int NUM_ACTIVE = 8;
  localparam int POP_SPACING = 48;

  longint run_cycles;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic                      axis_valid = 1'b0;
  logic                      axis_ready;
  logic         [      31:0] axis_data = '0;
  logic         [  CH_W-1:0] axis_user = '0;
  ch_cfg_t                   cfg                  [NUM_CH];
  logic         [NUM_CH-1:0] add = '0;
  logic         [NUM_CH-1:0] remove = '0;
  logic         [NUM_CH-1:0] hold = '0;
  logic         [NUM_CH-1:0] busy;
  logic                      inject_done;
  logic         [NUM_CH-1:0] overflow_evt;
  logic         [NUM_CH-1:0] los_evt;
  logic         [NUM_CH-1:0] los_status;
  logic                      restart_valid = 1'b0;
  restart_cmd_t              restart = '0;
  logic         [NUM_CH-1:0] pair_ready;
  logic                      pop_valid = 1'b0;
  logic         [  CH_W-1:0] pop_ch = '0;
  logic                      pair_valid;
  logic         [  CH_W-1:0] pair_ch;
  t2_sample_t                mid;
  t2_sample_t                ontime;

  sdm_sample_path u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_s_axis_tvalid(axis_valid),
      .o_s_axis_tready(axis_ready),
      .i_s_axis_tdata (axis_data),
      .i_s_axis_tuser (axis_user),
      .i_cfg          (cfg),
      .i_agc_loop     (16'h8888),
      .i_loop_kp      (5'd10),
      .i_loop_ki      (5'd18),
      .i_runaway      (16'hFFFF),
      .i_add          (add),
      .i_remove       (remove),
      .i_hold         (hold),
      .o_busy         (busy),
      .i_inject_arm   (1'b0),
      .i_inject_ch    ('0),
      .i_inject_ram   ('0),
      .o_inject_done  (inject_done),
      .o_overflow_evt (overflow_evt),
      .o_los_evt      (los_evt),
      .o_los_status   (los_status),
      .i_restart_valid(restart_valid),
      .i_restart      (restart),
      .o_pair_ready   (pair_ready),
      .i_pop_valid    (pop_valid),
      .i_pop_ch       (pop_ch),
      .o_pair_valid   (pair_valid),
      .o_pair_ch      (pair_ch),
      .o_mid          (mid),
      .o_ontime       (ontime)
  );

  // ERRORS
  int errors = 0;

  function automatic void fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  // CHANNELS
  real    symbol_rate  [NUM_CH];
  real    phase        [NUM_CH];
  int     pairs        [NUM_CH];
  longint last_pop     [NUM_CH];
  int     restart_named[NUM_CH];
  int     restart_flags[NUM_CH];
  int     pop_queue    [     $];
  int     arrivals     [     $];
  longint count_start;
  int     pairs_start  [NUM_CH];

  function automatic void configure(input int ch, input real rate);
    real fs;
    fs = 14.0;
    symbol_rate[ch] = rate;
    cfg[ch] = '0;
    cfg[ch].modulation = MOD_QAM256;
    if (rate > 3.5) begin
      cfg[ch].rate_plan = RATE_UP2;
      cfg[ch].nco_inc   = TNCO_W'(longint'(2.0 ** 28 * 2.0 * fs / (4.0 * rate) + 0.5));
    end else if (rate >= 1.75) begin
      cfg[ch].rate_plan = RATE_BYPASS;
      cfg[ch].nco_inc   = TNCO_W'(longint'(2.0 ** 28 * fs / (4.0 * rate) + 0.5));
    end else begin
      cfg[ch].rate_plan = RATE_DOWN2;
      cfg[ch].nco_inc   = TNCO_W'(longint'(2.0 ** 28 * fs / (8.0 * rate) + 0.5));
    end
  endfunction

  // Apply through hold and busy, as the register unit does
  task automatic add_channel(input int ch, input real rate);
    hold[ch] <= 1'b1;
    @(posedge clk);
    while (busy[ch]) @(posedge clk);
    configure(ch, rate);
    cfg[ch].enable <= 1'b1;
    add[ch] <= 1'b1;
    hold[ch] <= 1'b0;
    @(posedge clk);
    add[ch] <= 1'b0;
    pairs[ch] = 0;
    restart_named[ch] = -1;
  endtask

  // Input at 14 Msample/s per channel, noise-like samples
  always @(posedge clk) begin
    if (rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!cfg[ch].enable) continue;
        phase[ch] += 14.0 / CLOCK_MHZ;
        if (phase[ch] >= 1.0) begin
          phase[ch] -= 1.0;
          arrivals.push_back(ch);
        end
      end
      axis_valid <= 1'b0;
      if (arrivals.size() > 0) begin
        int ch;
        logic [11:0] sample_i;
        logic [11:0] sample_q;
        ch = arrivals.pop_front();
        sample_i = 12'($urandom_range(1600)) - 12'd800;
        sample_q = 12'($urandom_range(1600)) - 12'd800;
        axis_valid <= 1'b1;
        axis_user  <= CH_W'(ch);
        axis_data  <= {4'h0, sample_q, 4'h0, sample_i};
      end
    end
  end

  // Symbol side: one pop every two cycles at most, a channel every 48 cycles
  always @(posedge clk) begin
    pop_valid <= 1'b0;
    restart_valid <= 1'b0;
    if (rst_n) begin
      if (overflow_evt != '0) fail("input overflow");
      if (los_evt != '0) fail("LOS");

      if (pair_valid) begin
        int ch;
        int count;
        ch = pop_queue.pop_front();
        count = 2 * pairs[ch];
        if (pair_ch !== CH_W'(ch))
          fail($sformatf("pair of channel %0d, expected %0d", pair_ch, ch));
        if (mid.ontime !== 1'b0 || ontime.ontime !== 1'b1) fail("pair out of phase");
        if (mid.sparity || ontime.sparity) fail($sformatf("channel %0d parity flag", ch));
        if (mid.gap || ontime.gap) fail($sformatf("channel %0d gap flag", ch));
        if (ontime.restart) fail("restart flag on an on-time sample");
        if (count == restart_named[ch]) begin
          if (!mid.restart) fail($sformatf("channel %0d restart missing at %0d", ch, count));
          restart_flags[ch]++;
        end else if (mid.restart) begin
          fail($sformatf("channel %0d restart flag at %0d, named %0d", ch, count, restart_named[ch]
               ));
        end
        pairs[ch]++;
        // One restart per channel, named at the pair in hand plus 16
        if (pairs[ch] == 100 && restart_named[ch] < 0) begin
          restart_valid <= 1'b1;
          restart.ch <= CH_W'(ch);
          restart.count <= ICOUNT_W'(2 * pairs[ch] + 16);
          restart_named[ch] = 2 * pairs[ch] + 16;
        end
      end

      if (!pop_valid) begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (pair_ready[ch] && cycle - last_pop[ch] >= POP_SPACING) begin
            pop_valid <= 1'b1;
            pop_ch <= CH_W'(ch);
            last_pop[ch] = cycle;
            pop_queue.push_back(ch);
            break;
          end
        end
      end
    end
  end

  // RUN
  initial begin
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 60000;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      cfg[ch] = '0;
      phase[ch] = $urandom_range(999) / 1000.0;
      pairs[ch] = 0;
      last_pop[ch] = -100;
      restart_named[ch] = -1;
      restart_flags[ch] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (!axis_ready) fail("TREADY low after reset");

    for (int k = 0; k < NUM_ACTIVE; k++) add_channel(k * 4, 1.0 + 6.0 * k / (NUM_ACTIVE - 1));

    repeat (run_cycles / 4) @(posedge clk);
    count_start = cycle;
    for (int ch = 0; ch < NUM_CH; ch++) pairs_start[ch] = pairs[ch];
    repeat (run_cycles) @(posedge clk);

    // T/2 pair rate against the symbol rate, within the loop's pull
    for (int k = 0; k < NUM_ACTIVE; k++) begin
      int  ch;
      real expected;
      real measured;
      ch = k * 4;
      expected = symbol_rate[ch] * real'(cycle - count_start) / CLOCK_MHZ;
      measured = real'(pairs[ch] - pairs_start[ch]);
      $display("channel %0d at %0.2f Msym/s: %0.0f pairs, expected %0.1f, %0d restart flags", ch,
               symbol_rate[ch], measured, expected, restart_flags[ch]);
      if (measured < 0.95 * expected - 2.0 || measured > 1.05 * expected + 2.0) begin
        fail($sformatf("channel %0d pair rate", ch));
      end
      if (restart_flags[ch] != 1) fail($sformatf("channel %0d restart did not land", ch));
    end

    if (errors == 0) begin
      $display("PASS tb_sample_path");
      $finish;
    end else begin
      $fatal(1, "FAIL tb_sample_path: %0d errors", errors);
    end
  end

  // Cycle watchdog
  initial begin
    wait (cycle >= 10 * run_cycles + 100000);
    $fatal(1, "FAIL tb_sample_path: watchdog at cycle %0d", cycle);
  end

endmodule
