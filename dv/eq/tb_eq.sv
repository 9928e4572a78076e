// Equalizer testbench with a behavioural rotator, slicer and back-rotation closing the loop.
module tb_eq;

  import sdm_pkg::*;
  import sdm_eq_pkg::*;

  localparam int ROT_LAT = 6;
  localparam int SLICE_LAT = 3;
  localparam int BACK_LAT = 6;
  localparam int PIPE = 64;
  localparam int SPIKE_BIT = 8;  // EQ_ANCHOR.SPIKE

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT
  logic job_valid;
  symbol_job_t job;
  mod_e modulation;
  logic [31:0] eq_step;
  logic [31:0] eq_diverge;
  logic [SHIFT_W-1:0] eq_anchor;
  logic eq_spike;
  logic [STEP_W-1:0] eq_fine;
  eq_mode_e eq_mode;
  logic y_valid;
  cplx_t y;
  cplx_t x_centre;
  cplx_t x_centre_mid;
  cplx_t z;
  logic q_valid;
  cplx_t q;
  dec_t dec;
  cplx_t err;
  cplx_t err_back;
  cplx_t err_ffe;
  logic status_valid;
  logic eq_dd;
  logic parity_err;
  logic diverge;
  logic mma_select;
  logic inject_arm;
  logic [3:0] inject_ram;
  logic [CH_W-1:0] inject_ch;
  logic inject_done;

  sdm_eq #(
      .ROT_LAT  (ROT_LAT),
      .SLICE_LAT(SLICE_LAT),
      .BACK_LAT (BACK_LAT)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_job_valid   (job_valid),
      .i_job         (job),
      .i_modulation  (modulation),
      .i_eq_step     (eq_step),
      .i_eq_diverge  (eq_diverge),
      .i_eq_anchor   (eq_anchor),
      .i_eq_spike    (eq_spike),
      .i_eq_fine     (eq_fine),
      .i_eq_mode     (eq_mode),
      .o_y_valid     (y_valid),
      .o_y           (y),
      .o_x           (x_centre),
      .o_x_mid       (x_centre_mid),
      .i_z           (z),
      .o_q_valid     (q_valid),
      .o_q           (q),
      .i_dec         (dec),
      .i_err         (err),
      .o_err_back    (err_back),
      .i_err_ffe     (err_ffe),
      .o_status_valid(status_valid),
      .o_eq_dd       (eq_dd),
      .o_parity_err  (parity_err),
      .o_diverge     (diverge),
      .o_mma_select  (mma_select),
      .i_inject_arm  (inject_arm),
      .i_inject_ram  (inject_ram),
      .i_inject_ch   (inject_ch),
      .o_inject_done (inject_done)
  );

  // PER-CHANNEL LOOP SETTINGS
  int rot_cos[NUM_CH];
  int rot_sin[NUM_CH];
  int levels [NUM_CH];

  function automatic int rnd14(longint value);
    return int'((value + 64'sd8192) >>> 14);
  endfunction

  function automatic logic signed [15:0] sat16(longint value);
    if (value > 32767) return 16'sd32767;
    if (value < -32768) return -16'sd32768;
    return 16'(value);
  endfunction

  // JOB HISTORY BY CYCLE
  eq_mode_e issue_mode;
  logic [PIPE-1:1] issued_r;
  logic [PIPE-1:1][CH_W-1:0] ch_r;
  logic [PIPE-1:1][2:0] mode_r;
  logic [PIPE-1:0] issued;
  logic [PIPE-1:0][CH_W-1:0] ch_at;
  logic [PIPE-1:0][2:0] mode_at;

  assign issued  = {issued_r, job_valid};
  assign ch_at   = {ch_r, job.ch};
  assign mode_at = {mode_r, issue_mode};

  always_ff @(posedge clk) begin
    issued_r <= rst_n ? issued[PIPE-2:0] : '0;
    ch_r <= ch_at[PIPE-2:0];
    mode_r <= mode_at[PIPE-2:0];
  end

  // ROTATOR, SLICER, BACK-ROTATION
  cplx_t z_pipe[ROT_LAT];
  dec_t dec_pipe[SLICE_LAT];
  cplx_t err_pipe[SLICE_LAT];
  cplx_t err_ffe_pipe[BACK_LAT];
  cplx_t z_now;
  dec_t dec_now;
  cplx_t err_now;
  cplx_t err_ffe_now;

  always_comb begin
    int ch_y;
    int ch_q;
    int ch_e;
    int top;
    int level;
    ch_y = int'(ch_at[Y_OFFSET]);
    ch_q = int'(ch_at[Y_OFFSET+ROT_LAT+1]);
    ch_e = int'(ch_at[Y_OFFSET+ROT_LAT+1+BACK_FROM_Q]);
    z_now.i = sat16(rnd14(longint'(y.i) * rot_cos[ch_y] - longint'(y.q) * rot_sin[ch_y]));
    z_now.q = sat16(rnd14(longint'(y.i) * rot_sin[ch_y] + longint'(y.q) * rot_cos[ch_y]));
    top = levels[ch_q] - 1;
    level = 2 * (int'(q.i) >>> 10) + 1;
    if (level > top) level = top;
    if (level < -top) level = -top;
    dec_now.i = 6'(level);
    err_now.i = sat16(longint'(q.i) - 512 * level);
    level = 2 * (int'(q.q) >>> 10) + 1;
    if (level > top) level = top;
    if (level < -top) level = -top;
    dec_now.q = 6'(level);
    err_now.q = sat16(longint'(q.q) - 512 * level);
    err_ffe_now.i =
        sat16(rnd14(longint'(err_back.i) * rot_cos[ch_e] + longint'(err_back.q) * rot_sin[ch_e]));
    err_ffe_now.q =
        sat16(rnd14(longint'(err_back.q) * rot_cos[ch_e] - longint'(err_back.i) * rot_sin[ch_e]));
  end

  always_ff @(posedge clk) begin
    z_pipe[0] <= z_now;
    for (int stage = 1; stage < ROT_LAT; stage++) z_pipe[stage] <= z_pipe[stage-1];
    dec_pipe[0] <= dec_now;
    err_pipe[0] <= err_now;
    for (int stage = 1; stage < SLICE_LAT; stage++) begin
      dec_pipe[stage] <= dec_pipe[stage-1];
      err_pipe[stage] <= err_pipe[stage-1];
    end
    err_ffe_pipe[0] <= err_ffe_now;
    for (int stage = 1; stage < BACK_LAT; stage++) err_ffe_pipe[stage] <= err_ffe_pipe[stage-1];
  end

  assign z = z_pipe[ROT_LAT-1];
  assign dec = dec_pipe[SLICE_LAT-1];
  assign err = err_pipe[SLICE_LAT-1];
  assign err_ffe = err_ffe_pipe[BACK_LAT-1];
  assign eq_mode = eq_mode_e'(mode_at[MODE_OFFSET]);

  // RECORD QUEUES
  // Records are queued as plain integers.
  int y_queue[$];
  int x_queue[$];
  int q_queue[$];
  int dec_queue[$];
  int err_queue[$];
  int ch_queue[$];

  // FINAL CONTEXT WORDS, FROM THE RAM WRITE PORTS
  logic [FFE_WORD_W-1:0] last_ffe[NUM_CH];
  logic [LINE_WORD_W-1:0] last_line[NUM_CH];
  logic [ERR_WORD_W-1:0] last_err[NUM_CH];
  bit written[NUM_CH];

  always @(posedge clk) begin
    if (dut.u_ffe_ram.i_en && dut.u_ffe_ram.i_we)
      last_ffe[dut.u_ffe_ram.i_addr] <= dut.u_ffe_ram.i_wdata;
    if (dut.u_line_ram.i_en && dut.u_line_ram.i_we)
      last_line[dut.u_line_ram.i_addr] <= dut.u_line_ram.i_wdata;
    if (dut.u_err_ram.i_en && dut.u_err_ram.i_we) begin
      last_err[dut.u_err_ram.i_addr] <= dut.u_err_ram.i_wdata;
      written[dut.u_err_ram.i_addr]  <= 1'b1;
    end
  end

  // CYCLE WATCHDOG
  longint cycles = 0;
  longint max_cycles = 64'd4000000;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > max_cycles) begin
      $display("FAIL: watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  // STIMULUS AND RESULTS
  int stim_fd;
  int out_fd;
  int records;
  int jobs;
  int failures;
  string stim_path;
  string out_path;

  int first;
  int second;

  always @(posedge clk) begin
    if (!rst_n) begin
      // outputs are not watched in reset
    end else begin
      if (y_valid) begin
        y_queue.push_back(int'(y.i));
        y_queue.push_back(int'(y.q));
        x_queue.push_back(int'(x_centre.i));
        x_queue.push_back(int'(x_centre.q));
        x_queue.push_back(int'(x_centre_mid.i));
        x_queue.push_back(int'(x_centre_mid.q));
      end
      if (q_valid) begin
        q_queue.push_back(int'(q.i));
        q_queue.push_back(int'(q.q));
      end
      if (issued[Y_OFFSET+ROT_LAT+1+SLICE_LAT]) begin
        dec_queue.push_back(int'(dec.i));
        dec_queue.push_back(int'(dec.q));
        err_queue.push_back(int'(err.i));
        err_queue.push_back(int'(err.q));
      end
      if (status_valid) begin
        if (y_queue.size() == 0 || q_queue.size() == 0 || dec_queue.size() == 0) begin
          $display("FAIL: status without a record");
          failures++;
        end else begin
          $fwrite(out_fd, "R %0d", ch_queue.pop_front());
          first  = y_queue.pop_front();
          second = y_queue.pop_front();
          $fwrite(out_fd, " %0d %0d", first, second);
          for (int part = 0; part < 2; part++) begin
            first  = x_queue.pop_front();
            second = x_queue.pop_front();
            $fwrite(out_fd, " %0d %0d", first, second);
          end
          first  = q_queue.pop_front();
          second = q_queue.pop_front();
          $fwrite(out_fd, " %0d %0d", first, second);
          first  = dec_queue.pop_front();
          second = dec_queue.pop_front();
          $fwrite(out_fd, " %0d %0d", first, second);
          first  = err_queue.pop_front();
          second = err_queue.pop_front();
          $fwrite(out_fd, " %0d %0d", first, second);
          $fdisplay(out_fd, " %0d %0d %0d %0d", eq_dd, parity_err, diverge, mma_select);
        end
        records++;
      end
    end
  end

  task automatic tick();
    @(posedge clk);
    if (inject_done) inject_arm <= 1'b0;
  endtask

  initial begin
    string kind;
    int ch;
    int value_cos;
    int value_sin;
    int value_levels;
    int reinit;
    int mode;
    int mod_code;
    int step;
    int div;
    int anchor;
    int fine;
    int inject;
    int mid_i;
    int mid_q;
    int on_i;
    int on_q;
    int count;

    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("out=%s", out_path)) begin
      $display("FAIL: +stim and +out are needed");
      $finish;
    end
    void'($value$plusargs("max_cycles=%d", max_cycles));
    stim_fd = $fopen(stim_path, "r");
    out_fd  = $fopen(out_path, "w");
    if (stim_fd == 0 || out_fd == 0) begin
      $display("FAIL: cannot open %s or %s", stim_path, out_path);
      $finish;
    end
    for (int index = 0; index < NUM_CH; index++) begin
      count = $fscanf(stim_fd, "C %d %d %d %d\n", ch, value_cos, value_sin, value_levels);
      rot_cos[ch] = value_cos;
      rot_sin[ch] = value_sin;
      levels[ch] = value_levels;
      written[index] = 1'b0;
    end

    job_valid = 1'b0;
    job = '0;
    modulation = MOD_QPSK;
    eq_step = '0;
    eq_diverge = '0;
    eq_anchor = '0;
    eq_spike = 1'b1;
    inject_arm = 1'b0;
    inject_ram = '0;
    inject_ch = '0;
    issue_mode = EQ_FREEZE;
    repeat (PIPE) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    while (!$feof(
        stim_fd
    )) begin
      count = $fscanf(stim_fd, "%s", kind);
      if (count != 1) break;
      job_valid <= 1'b0;
      if (kind == "J") begin
        count = $fscanf(
            stim_fd,
            "%d %d %d %d %h %h %d %d %d %d %d %d %d\n",
            ch,
            reinit,
            mode,
            mod_code,
            step,
            div,
            anchor,
            fine,
            inject,
            mid_i,
            mid_q,
            on_i,
            on_q
        );
        job_valid <= 1'b1;
        job.ch <= CH_W'(ch);
        job.reinit <= reinit[0];
        job.mid.i <= 16'(mid_i);
        job.mid.q <= 16'(mid_q);
        job.ontime.i <= 16'(on_i);
        job.ontime.q <= 16'(on_q);
        issue_mode <= eq_mode_e'(mode);
        modulation <= mod_e'(mod_code);
        eq_step <= step;
        eq_diverge <= div;
        eq_anchor <= SHIFT_W'(anchor);
        eq_spike <= anchor[SPIKE_BIT];
        eq_fine <= STEP_W'(fine);
        if (inject != 0) begin
          if (inject_arm) begin
            $display("FAIL: parity injection still armed at the next request");
            failures++;
          end
          inject_arm <= 1'b1;
          inject_ram <= 4'(inject);
          inject_ch  <= CH_W'(ch);
        end
        ch_queue.push_back(ch);
        jobs++;
      end
      tick();
      job_valid <= 1'b0;
      tick();
    end

    // drain, the last record is due LAST cycles after its issue
    repeat (PIPE) tick();
    if (records != jobs) begin
      $display("FAIL: %0d jobs issued but %0d records", jobs, records);
      failures++;
    end
    if (inject_arm) begin
      $display("FAIL: parity injection never happened");
      failures++;
    end
    for (int index = 0; index < NUM_CH; index++) begin
      if (written[index])
        $fdisplay(
            out_fd, "W %0d %h %h %h", index, last_ffe[index], last_line[index], last_err[index]
        );
    end
    $fclose(out_fd);
    $display("tb_eq: %0d jobs, %0d records, %0d cycles, %0d testbench failures", jobs, records,
             cycles, failures);
    $finish;
  end

endmodule
