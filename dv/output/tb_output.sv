// Testbench for the record hold-back, output FIFO and stream master.
module tb_output;
  import sdm_pkg::*;

  localparam int CYCLES = 200000;
  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic                   valid;
  out_record_t            record;
  logic                   invalidate;
  logic [NUM_CH-1:0]      remove;
  logic [NUM_CH-1:0]      busy;
  logic [NUM_CH-1:0]      restart_hold;
  logic [$clog2(OUT_FIFO_DEPTH):0] fifo_free;
  logic                   tvalid;
  logic                   tready;
  logic [OUT_TDATA_W-1:0] tdata;

  sdm_output dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_valid         (valid),
    .i_record        (record),
    .i_invalidate    (invalidate),
    .i_remove        (remove),
    .i_restart_hold  (restart_hold),
    .o_busy          (busy),
    .o_fifo_free     (fifo_free),
    .o_m_axis_tvalid (tvalid),
    .i_m_axis_tready (tready),
    .o_m_axis_tdata  (tdata)
  );

  // REFERENCE
  // Per channel: records not yet out, whether each must leave invalid, and
  // the invalidate count as the hold-back rules define it. A record pushed
  // out while a restart of its channel waits for the copy leaves invalid.
  out_record_t expected   [NUM_CH][$];
  int          held       [NUM_CH];
  int          inv_count  [NUM_CH];
  bit          removing   [NUM_CH];
  int          errors = 0;
  int          received = 0;
  int          sent = 0;
  int          invalid_seen = 0;

  // restart hold cases met
  int          hold_only = 0;       // departure invalid by the restart hold alone
  int          hold_counted = 0;    // restart hold while the invalidate count runs
  int          hold_events = 0;     // event on a record that arrives in a restart hold
  int          hold_removals = 0;   // removal in a restart hold
  int          pulse_high = 0;      // one-cycle restart hold on a departure
  int          pulse_low = 0;       // one-cycle gap in a restart hold on a departure
  int          late_valid = 0;      // valid record taken in a restart hold of its channel

  function automatic void fail(string text);
    errors++;
    if (errors < 10) $display("FAIL: %s", text);
  endfunction

  // Arrival: the record joins the ring, the oldest departs when the ring is full
  task automatic arrive(input out_record_t rec, input bit event_here, input bit hold_here);
    int ch;
    ch = rec.ch;
    if (held[ch] == HOLD_DEPTH) begin
      int  oldest;
      bit  counted;
      oldest = expected[ch].size() - held[ch];
      counted = inv_count[ch] != 0;
      if (hold_here && !event_here && !counted && expected[ch][oldest].valid) hold_only++;
      if (hold_here && counted) hold_counted++;
      if (event_here || counted || hold_here) expected[ch][oldest].valid = 1'b0;
      if (counted && !event_here) inv_count[ch]--;
      held[ch]--;
    end
    expected[ch].push_back(rec);
    held[ch]++;
    if (event_here) inv_count[ch] = held[ch];
  endtask

  // STIMULUS
  int phase;
  int cycle;
  int stall;
  int profile;
  int hold_profile;
  bit  draining = 0;
  bit  [NUM_CH-1:0] live;
  int  hold_left   [NUM_CH];  // cycles left in the present restart hold
  int  hold_delay  [NUM_CH];  // cycles to a directed restart hold, -1 for none
  int  hold_length [NUM_CH];
  logic [1:0] pulse;          // 1: hold raised for this arrival only, 2: dropped

  function automatic int hold_span();
    return ($urandom_range(0, 1) == 0) ? $urandom_range(1, 16) : $urandom_range(17, 1500);
  endfunction

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("profile=%d", profile)) profile = 0;
    if (!$value$plusargs("hold=%d", hold_profile)) hold_profile = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      held[ch] = 0;
      inv_count[ch] = 0;
      removing[ch] = 0;
      hold_left[ch] = 0;
      hold_delay[ch] = -1;
      hold_length[ch] = 0;
    end
    live = '1;
    valid = 1'b0;
    record = '0;
    invalidate = 1'b0;
    remove = '0;
    restart_hold = '0;
    pulse = '0;
    tready = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  // The sink: random, full-stall bursts or always ready
  always @(posedge clk) begin
    case (profile)
      0: tready <= ($urandom_range(0, 9) != 0);
      1: tready <= (($urandom_range(0, 999) < 20) ? 1'b0 : (stall == 0));
      default: tready <= 1'b1;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stall <= 0;
    end else if (stall > 0) begin
      stall <= stall - 1;
    end else if ($urandom_range(0, 4999) == 0) begin
      stall <= $urandom_range(200, 2000);
    end
  end

  // Arrivals on phase 0 of each slot, when the FIFO has room for a departure.
  // Profile 1 of +hold raises each channel's restart hold in random spans,
  // flips it for single arrivals, and queues spans around events and
  // removals. Profile 0 keeps it low and draws no random numbers for it, so
  // the traffic of the other tests does not change.
  always @(posedge clk) begin
    logic [NUM_CH-1:0] hold_next;
    valid <= 1'b0;
    invalidate <= 1'b0;
    remove <= '0;
    pulse <= '0;
    hold_next = '0;
    if (rst_n && hold_profile != 0) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (hold_delay[ch] == 0 && hold_left[ch] < hold_length[ch]) hold_left[ch] = hold_length[ch];
        if (hold_delay[ch] >= 0) hold_delay[ch]--;
        if (hold_left[ch] == 0 && $urandom_range(0, 2999) == 0) hold_left[ch] = hold_span();
        hold_next[ch] = hold_left[ch] != 0;
        if (hold_left[ch] != 0) hold_left[ch]--;
      end
    end
    if (rst_n) begin
      cycle <= cycle + 1;
      if ((cycle % 2) == 1 && cycle < CYCLES && fifo_free > 2 && $urandom_range(0, 3) != 0) begin
        out_record_t rec;
        int ch;
        bit event_now;
        ch = $urandom_range(0, NUM_CH - 1);
        if (live[ch] && !busy[ch]) begin
          rec = '0;
          rec.ch = CH_W'(ch);
          rec.eq_i = DATA_W'($urandom);
          rec.eq_q = DATA_W'($urandom);
          rec.err_i = ERR_W'($urandom);
          rec.err_q = ERR_W'($urandom);
          rec.dec_i = DEC_W'($urandom);
          rec.dec_q = DEC_W'($urandom);
          rec.valid = $urandom_range(0, 3) != 0;
          rec.carrier_lock = 1'($urandom);
          rec.timing_lock = 1'($urandom);
          rec.eq_dd = 1'($urandom);
          rec.gap = 1'($urandom);
          rec.cycle_slip = 1'($urandom);
          rec.quad_jump = 1'($urandom);
          event_now = $urandom_range(0, 299) == 0;
          valid <= 1'b1;
          record <= rec;
          invalidate <= event_now;
          sent++;

          // restart hold for this arrival
          if (hold_profile != 0) begin
            if (event_now) begin
              case ($urandom_range(0, 3))
                0: begin
                  hold_left[ch] = $urandom_range(1, 2000);
                  hold_next[ch] = 1'b1;
                end
                1, 2: begin
                  hold_delay[ch] = $urandom_range(1, 4000);
                  hold_length[ch] = $urandom_range(1, 2000);
                end
                default: ;
              endcase
            end else if ($urandom_range(0, 15) == 0) begin
              hold_next[ch] = !hold_next[ch];
              pulse <= hold_next[ch] ? 2'd1 : 2'd2;
            end
          end
        end
      end else if ((cycle % 2) == 1 &&
                   (draining || $urandom_range(0, (hold_profile != 0) ? 999 : 3999) == 0)) begin
        int ch;
        ch = $urandom_range(0, NUM_CH - 1);
        if (live[ch] && !busy[ch]) begin
          remove[ch] <= 1'b1;
          live[ch] <= 1'b0;

          // restart hold around the removal
          if (hold_profile != 0) begin
            case ($urandom_range(0, 2))
              0: begin
                hold_left[ch] = $urandom_range(1, 3000);
                hold_next[ch] = 1'b1;
              end
              1: begin
                hold_delay[ch] = $urandom_range(1, 600);
                hold_length[ch] = $urandom_range(1, 3000);
              end
              default: ;
            endcase
          end
        end
      end
      // a removed channel comes back once its flush is over
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!draining && !live[ch] && !busy[ch] && !remove[ch] && $urandom_range(0, 199) == 0) begin
          live[ch] <= 1'b1;
        end
      end
    end
    restart_hold <= hold_next;
  end

  // Reference updates, sampled as the DUT samples its inputs
  always @(posedge clk) begin
    if (rst_n && valid) begin
      if (held[record.ch] == HOLD_DEPTH && pulse == 2'd1) pulse_high++;
      if (held[record.ch] == HOLD_DEPTH && pulse == 2'd2) pulse_low++;
      if (invalidate && restart_hold[record.ch]) hold_events++;
      arrive(record, invalidate, restart_hold[record.ch]);
    end
    if (rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (remove[ch] && restart_hold[ch]) hold_removals++;
        if (remove[ch]) begin
          // every held record leaves invalid
          for (int index = expected[ch].size() - held[ch]; index < expected[ch].size(); index++) begin
            expected[ch][index].valid = 1'b0;
          end
          held[ch] = 0;
          inv_count[ch] = 0;
        end
      end
    end
  end

  // CHECKS
  out_record_t got;
  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      got = out_record_t'(tdata);
      received++;
      if (!got.valid) invalid_seen++;
      if (got.valid && restart_hold[got.ch]) late_valid++;
      if (expected[got.ch].size() == 0) begin
        fail($sformatf("channel %0d record out with none expected", got.ch));
      end else if (expected[got.ch].size() <= held[got.ch]) begin
        fail($sformatf("channel %0d record out while still held", got.ch));
      end else begin
        out_record_t want;
        want = expected[got.ch].pop_front();
        if (got !== want) begin
          fail($sformatf("channel %0d: expected %h seen %h", got.ch, want, got));
        end
      end
    end
  end

  // AXI4-Stream: data held stable while not accepted
  logic                   tvalid_q;
  logic                   tready_q;
  logic [OUT_TDATA_W-1:0] tdata_q;
  always @(posedge clk) begin
    tvalid_q <= tvalid;
    tready_q <= tready;
    tdata_q <= tdata;
    if (rst_n && tvalid_q && !tready_q && (!tvalid || tdata !== tdata_q)) begin
      fail("TVALID dropped or TDATA changed before acceptance");
    end
  end

  // END: remove every channel to flush the rings, then drain
  initial begin
    int waited;
    int quiet;
    wait (rst_n);
    wait (cycle >= CYCLES);
    draining = 1;
    profile = 2;
    waited = 0;
    quiet = 0;
    while (waited < 40000 && quiet < 20) begin
      @(posedge clk);
      waited++;
      quiet = (live == '0 && busy == '0 && !tvalid) ? quiet + 1 : 0;
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (expected[ch].size() != 0) begin
        fail($sformatf("channel %0d: %0d records never came out", ch, expected[ch].size()));
      end
    end
    $display("sent %0d received %0d invalid %0d", sent, received, invalid_seen);
    if (received < 1000 || invalid_seen == 0) fail("too little traffic to mean anything");
    if (hold_profile != 0) begin
      $display("restart hold: %0d departures by it alone, %0d with a count, %0d events, %0d removals",
               hold_only, hold_counted, hold_events, hold_removals);
      $display("restart hold: %0d raised and %0d dropped for one departure, %0d valid taken in one",
               pulse_high, pulse_low, late_valid);
      if (hold_only < 100 || hold_counted == 0 || hold_events == 0 || hold_removals == 0 ||
          pulse_high == 0 || pulse_low == 0 || late_valid == 0) begin
        fail("restart hold cases not all met");
      end
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $display("FAIL: watchdog at %0d cycles", WATCHDOG);
    $finish;
  end

endmodule
