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
    .i_restart_hold  ('0),
    .o_busy          (busy),
    .o_fifo_free     (fifo_free),
    .o_m_axis_tvalid (tvalid),
    .i_m_axis_tready (tready),
    .o_m_axis_tdata  (tdata)
  );

  // REFERENCE
  // Per channel: records not yet out, whether each must leave invalid, and
  // the invalidate count as the hold-back rules define it.
  out_record_t expected   [NUM_CH][$];
  int          held       [NUM_CH];
  int          inv_count  [NUM_CH];
  bit          removing   [NUM_CH];
  int          errors = 0;
  int          received = 0;
  int          sent = 0;
  int          invalid_seen = 0;

  function automatic void fail(string text);
    errors++;
    if (errors < 10) $display("FAIL: %s", text);
  endfunction

  // Arrival: the record joins the ring, the oldest departs when the ring is full
  task automatic arrive(input out_record_t rec, input bit event_here);
    int ch;
    ch = rec.ch;
    if (held[ch] == HOLD_DEPTH) begin
      out_record_t oldest;
      oldest = expected[ch][expected[ch].size() - held[ch]];
      if (event_here || inv_count[ch] != 0) begin
        expected[ch][expected[ch].size() - held[ch]].valid = 1'b0;
        if (!event_here) inv_count[ch]--;
      end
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
  bit  draining = 0;
  bit  [NUM_CH-1:0] live;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("profile=%d", profile)) profile = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      held[ch] = 0;
      inv_count[ch] = 0;
      removing[ch] = 0;
    end
    live = '1;
    valid = 1'b0;
    record = '0;
    invalidate = 1'b0;
    remove = '0;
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

  // Arrivals on phase 0 of each slot, when the FIFO has room for a departure
  always @(posedge clk) begin
    valid <= 1'b0;
    invalidate <= 1'b0;
    remove <= '0;
    if (rst_n) begin
      cycle <= cycle + 1;
      if ((cycle % 2) == 1 && cycle < CYCLES && fifo_free > 2 && $urandom_range(0, 3) != 0) begin
        out_record_t rec;
        int ch;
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
          valid <= 1'b1;
          record <= rec;
          invalidate <= ($urandom_range(0, 299) == 0);
          sent++;
        end
      end else if ((cycle % 2) == 1 && (draining || $urandom_range(0, 3999) == 0)) begin
        int ch;
        ch = $urandom_range(0, NUM_CH - 1);
        if (live[ch] && !busy[ch]) begin
          remove[ch] <= 1'b1;
          live[ch] <= 1'b0;
        end
      end
      // a removed channel comes back once its flush is over
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!draining && !live[ch] && !busy[ch] && !remove[ch] && $urandom_range(0, 199) == 0) begin
          live[ch] <= 1'b1;
        end
      end
    end
  end

  // Reference updates, sampled as the DUT samples its inputs
  always @(posedge clk) begin
    if (rst_n && valid) arrive(record, invalidate);
    if (rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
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
