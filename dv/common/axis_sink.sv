module axis_sink
  import sdm_pkg::*;
  import sdm_tb_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_tvalid,
    output logic                   o_tready,
    input  logic [OUT_TDATA_W-1:0] i_tdata
);

  // BACKPRESSURE
  backpressure_e profile = READY_ALWAYS;
  real low_probability = 0.1;
  int stall_length = 100;
  int stall_period = 1000;
  int burst_max = 64;
  int stall_max = 32;
  tb_rng rng;
  bit ready_next;
  int run_left = 0;
  int period_phase = 0;

  // CAPTURE
  record_t records[NUM_CH][$];
  int received[NUM_CH];

  int total = 0;
  bit keep_records = 1'b1;
  int log_fd = 0;

  // CHECKS
  bit [NUM_CH-1:0] allowed = '1;  // channels that may send
  bit mod_known[NUM_CH];
  mod_e modulation[NUM_CH];

  bit check_fields = 1'b1;
  int errors = 0;
  longint cycle = -1;  // 0 at the first edge out of reset
  longint ready_low_cycles = 0;
  int reset_edges = 0;
  bit waiting = 1'b0;
  logic [OUT_TDATA_W-1:0] held_data;

  initial begin
    string name;
    rng = new(64'd1);
    foreach (received[c]) begin
      received[c]   = 0;
      mod_known[c]  = 1'b0;
      modulation[c] = MOD_QPSK;
    end
    if ($value$plusargs("sink_log=%s", name)) begin
      log_fd = $fopen(name, "w");
      if (log_fd == 0) fail($sformatf("cannot open %s", name));
    end
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= 10) $display("FAIL: axis_sink at cycle %0d: %s", cycle, text);
  endfunction

  // SETTINGS
  task automatic set_seed(longint unsigned seed);
    rng.reseed(seed);
  endtask

  task automatic set_always_ready();
    profile = READY_ALWAYS;
  endtask

  task automatic set_random_ready(real probability_low);
    profile = READY_RANDOM;
    low_probability = probability_low;
  endtask

  task automatic set_stalls(int length, int period);
    profile      = READY_STALLS;
    stall_length = length;
    stall_period = period;
    period_phase = 0;
  endtask

  task automatic set_bursts(int longest_ready, int longest_stall);
    profile   = READY_BURSTS;
    burst_max = longest_ready;
    stall_max = longest_stall;
    run_left  = 0;
  endtask

  task automatic set_allowed_channels(bit [NUM_CH-1:0] mask);
    allowed = mask;
  endtask

  task automatic set_modulation(int ch, mod_e mod);
    mod_known[ch]  = 1'b1;
    modulation[ch] = mod;
  endtask

  task automatic clear_modulation(int ch);
    mod_known[ch] = 1'b0;
  endtask

  task automatic set_field_checks(bit on);
    check_fields = on;
  endtask

  function automatic bit next_ready();
    case (profile)
      READY_RANDOM: return rng.uniform() >= low_probability;
      READY_STALLS: begin
        period_phase = (period_phase + 1) % stall_period;
        return period_phase >= stall_length;
      end
      READY_BURSTS: begin
        if (run_left == 0) begin
          ready_next = !ready_next;
          run_left   = 1 + int'(rng.below(ready_next ? burst_max : stall_max));
        end
        run_left--;
        return ready_next;
      end
      default: return 1'b1;
    endcase
  endfunction

  // ACCEPTED RECORD
  function automatic void accept(logic [OUT_TDATA_W-1:0] data);
    record_t record;
    string   problem;
    record = decode_record(data);
    record.cycle = cycle;
    if (record.reserved != 0)
      fail($sformatf("reserved bits 0x%02h, %s", record.reserved, record_text(record)));
    if (!allowed[record.ch])
      fail($sformatf("record of channel %0d, which may not send", record.ch));
    if (check_fields) begin
      problem = record_problem(record);
      if (problem != "") fail($sformatf("%s, %s", problem, record_text(record)));
      if (mod_known[record.ch] && !on_constellation(
              modulation[record.ch], record.dec_i, record.dec_q
          ))
        fail($sformatf(
             "decision off the %s constellation, %s",
             modulation[record.ch].name(),
             record_text(
                 record
             )
             ));
    end
    received[record.ch]++;
    total++;
    if (keep_records) records[record.ch].push_back(record);
    if (log_fd != 0) $fdisplay(log_fd, "%0d %024h %s", cycle, data, record_text(record));
  endfunction

  // STREAM RULES
  // Reset is synchronous, so TVALID is checked from the second edge of a reset on.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (reset_edges > 0 && i_tvalid !== 1'b0) fail("TVALID high during reset");
      reset_edges++;
      waiting = 1'b0;
      cycle   = -1;
    end else begin
      cycle++;
      reset_edges = 0;
      if ($isunknown(i_tvalid)) fail("TVALID unknown");
      if (waiting) begin
        if (i_tvalid !== 1'b1) fail("TVALID dropped before the transfer");
        else if (i_tdata !== held_data) fail("TDATA changed while TVALID waited");
      end
      if (!o_tready) ready_low_cycles++;
      if (i_tvalid === 1'b1 && o_tready) accept(i_tdata);
      waiting   = i_tvalid === 1'b1 && !o_tready;
      held_data = i_tdata;
    end
    o_tready <= next_ready();
  end

  function automatic void close_log();
    if (log_fd != 0) $fclose(log_fd);
    log_fd = 0;
  endfunction

endmodule
