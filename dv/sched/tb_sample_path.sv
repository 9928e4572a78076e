// Testbench of the sample path wiring: ingest, scheduler, AGC, timing and interpolant FIFOs.
module tb_sample_path;

  import sdm_pkg::*;
  import sdm_sched_pkg::*;

  localparam real CLOCK_MHZ = 575.0;
  localparam int NUM_ACTIVE = 8;
  localparam int POP_SPACING = 48;

  longint run_cycles;
  bit     track_mode;  // tracking commands, with the AGC and timing gears checked

  // Gears of the track mode: AGC_LOOP with GEAR 3, AGC_TRACK fields DC 19, gain 20, phase 21
  // and AGC 17 packed as on the port, KP 10 + 2 and KI 18 + 3
  localparam logic [18:0] TRACK_AGC_LOOP = 19'h3_8888;
  localparam logic [19:0] TRACK_AGC_TRACK = {5'd17, 5'd21, 5'd20, 5'd19};
  localparam logic [7:0] TRACK_KP = {3'd2, 5'd10};
  localparam logic [7:0] TRACK_KI = {3'd3, 5'd18};
  logic [18:0] agc_loop = 19'h0_8888;
  logic [19:0] agc_track = '0;
  logic [7:0] loop_kp = 8'd10;
  logic [7:0] loop_ki = 8'd18;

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
  sample_cmd_t               restart = '0;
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
      .i_agc_loop     (agc_loop),
      .i_agc_track    (agc_track),
      .i_level_step   ('0),
      .i_loop_kp      (loop_kp),
      .i_loop_ki      (loop_ki),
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
      .i_cmd_valid    (restart_valid),
      .i_cmd          (restart),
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

  // TRACKING MODEL
  // Landings (T/2 count, new bit) in the order the commands were sent, written from the sample
  // scheduler section. Each job's expected bit follows the scheduler, the AGC and the timing loop.
  typedef struct {
    int count;
    bit value;
  } landing_t;

  landing_t landings[NUM_CH][$];
  int t2_count[NUM_CH];  // T/2 samples since add, not wrapped
  bit track_expected[NUM_CH];
  bit agc_queue[NUM_CH][$];
  bit loop_queue[NUM_CH][$];
  int agc_age[NUM_CH];
  int jobs_tracked = 0;
  int landed = 0;
  int agc_checked[2];  // by tracking bit
  int loop_narrowed_by_track = 0;  // on-time loop updates narrowed by the bit alone

  function automatic int bit_length(input int value);
    int length;
    length = 0;
    while (value > 0) begin
      length++;
      value = value >> 1;
    end
    return length;
  endfunction

  function automatic int agc_expected(input int field, input int gear, input int age,
                                      input bit tracking, input int track_field);
    int length;
    if (tracking && track_field != 0) return track_field > 22 ? 22 : track_field;
    length = bit_length(age);
    if (length <= field) return field;
    return length < field + gear ? length : field + gear;
  endfunction

  function automatic int loop_expected(input logic [7:0] field, input bit narrow);
    int sum;
    sum = int'(field[4:0]) + (narrow ? int'(field[7:5]) : 0);
    return sum > 31 ? 31 : sum;
  endfunction

  // Scheduler: the landing job is the first whose step produces the named T/2 count
  always @(posedge clk) begin
    if (rst_n && u_dut.job_valid) begin
      int ch;
      bit has_t2;
      ch = u_dut.job.ch;
      has_t2 = u_dut.job.nco.owed == 2'd2 || (u_dut.job.nco.owed == 2'd1 && u_dut.job.nco.t4_phase);
      if (has_t2 && landings[ch].size() > 0 && landings[ch][0].count == t2_count[ch]) begin
        track_expected[ch] = landings[ch][0].value;
        void'(landings[ch].pop_front());
        landed++;
      end
      if (u_dut.job.restart && track_expected[ch]) fail("restart job while the bit is set");
      if (u_dut.job.track !== track_expected[ch])
        fail($sformatf("channel %0d job at T/2 count %0d carries track %b, expected %b", ch,
                       t2_count[ch], u_dut.job.track, track_expected[ch]));
      if (has_t2) t2_count[ch]++;
      jobs_tracked += int'(track_expected[ch]);
      agc_queue[ch].push_back(track_expected[ch]);
      loop_queue[ch].push_back(track_expected[ch]);
    end
  end

  // AGC: TRACK shifts on a tracking job, else the geared ones of the age as read
  always @(posedge clk) begin
    if (rst_n && u_dut.u_agc.valid_r[4]) begin
      sdm_agc_pkg::agc_carry_t carry;
      int ch;
      int age;
      bit tracking;
      carry = u_dut.u_agc.carry_r[4];
      ch = carry.job.ch;
      tracking = agc_queue[ch].pop_front();
      age = carry.job.reinit ? 0 : agc_age[ch];
      if (carry.job.track !== tracking) fail($sformatf("channel %0d AGC job track bit", ch));
      if (int'(carry.shift.dc) != agc_expected(
              int'(agc_loop[3:0]), int'(agc_loop[18:16]), age, tracking, int'(agc_track[4:0])) ||
          int'(carry.shift.gain) != agc_expected(
              int'(agc_loop[7:4]), int'(agc_loop[18:16]), age, tracking, int'(agc_track[9:5])) ||
          int'(carry.shift.phase) != agc_expected(
              int'(agc_loop[11:8]), int'(agc_loop[18:16]), age, tracking, int'(agc_track[14:10])) ||
          int'(carry.shift.agc) != agc_expected(
              int'(agc_loop[15:12]), int'(agc_loop[18:16]), age, tracking, int'(agc_track[19:15])))
        fail($sformatf("channel %0d AGC shifts %0d %0d %0d %0d at age %0d, track %b", ch,
                       carry.shift.dc, carry.shift.gain, carry.shift.phase, carry.shift.agc, age,
                       tracking));
      agc_checked[tracking]++;
      if (!carry.job.repeat_job && !carry.job.word.los) agc_age[ch] = age < 2 ** 20 - 1 ? age + 1 : age;
      else if (!carry.job.repeat_job) agc_age[ch] = 0;
      else agc_age[ch] = age;
    end
  end

  // Timing loop: the lock gear while the stored lock or the job's bit is set
  always @(posedge clk) begin
    if (rst_n && u_dut.u_timing.u_loop.valid_r[8]) begin
      int ch;
      bit tracking;
      bit lock;
      ch = u_dut.u_timing.u_loop.job_r[8].ch;
      tracking = loop_queue[ch].pop_front();
      lock = u_dut.u_timing.u_loop.word_r[8].lock;
      if (int'(u_dut.u_timing.u_loop.kp_shift_r) != loop_expected(loop_kp, lock || tracking) ||
          int'(u_dut.u_timing.u_loop.ki_shift_r) != loop_expected(loop_ki, lock || tracking))
        fail($sformatf("channel %0d loop shifts %0d %0d, lock %b, track %b", ch,
                       u_dut.u_timing.u_loop.kp_shift_r, u_dut.u_timing.u_loop.ki_shift_r, lock,
                       tracking));
      if (tracking && !lock && u_dut.u_timing.u_loop.update_r[8]) loop_narrowed_by_track++;
    end
  end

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
    t2_count[ch] = 0;
    track_expected[ch] = 0;
    landings[ch].delete();
    agc_queue[ch].delete();
    loop_queue[ch].delete();
    agc_age[ch] = 0;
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
          restart.kind <= CMD_RESTART;
          restart.ch <= CH_W'(ch);
          restart.count <= ICOUNT_W'(2 * pairs[ch] + 16);
          restart_named[ch] = 2 * pairs[ch] + 16;
          if (track_mode) landings[ch].push_back('{count: 2 * pairs[ch] + 16, value: 1'b0});
        end
        // Track on, off and on again, the off at 170 replaced by the on at 171 before it lands
        if (track_mode && (pairs[ch] == 40 || pairs[ch] == 130 || pairs[ch] == 170 ||
                           pairs[ch] == 171 || pairs[ch] == 220)) begin
          bit value;
          value = pairs[ch] == 40 || pairs[ch] == 130 || pairs[ch] == 171;
          restart_valid <= 1'b1;
          restart.kind <= value ? CMD_TRACK_ON : CMD_TRACK_OFF;
          restart.ch <= CH_W'(ch);
          restart.count <= ICOUNT_W'(2 * pairs[ch] + 16);
          if (pairs[ch] == 171) void'(landings[ch].pop_back());
          landings[ch].push_back('{count: 2 * pairs[ch] + 16, value: value});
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
    track_mode = $test$plusargs("track");
    if (track_mode) begin
      agc_loop  = TRACK_AGC_LOOP;
      agc_track = TRACK_AGC_TRACK;
      loop_kp   = TRACK_KP;
      loop_ki   = TRACK_KI;
    end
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
      if (track_mode && (landings[ch].size() != 0 || track_expected[ch]))
        fail($sformatf("channel %0d: %0d tracking changes did not land", ch, landings[ch].size()));
    end
    if (track_mode) begin
      $display("%0d landings, %0d jobs with the bit, AGC jobs checked %0d tracking and %0d not, %0d loop updates narrowed by the bit alone",
               landed, jobs_tracked, agc_checked[1], agc_checked[0], loop_narrowed_by_track);
      if (landed != 5 * NUM_ACTIVE || agc_checked[1] == 0 || loop_narrowed_by_track == 0)
        fail("the tracking changes were not all exercised");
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
