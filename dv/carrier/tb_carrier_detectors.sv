module tb_carrier_detectors;
  import sdm_pkg::*;

  localparam int PD_LATENCY = 5;
  localparam int DD_LATENCY = 6;
  localparam int HISTORY = 8;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DETECTOR INPUTS
  logic valid = 1'b0;
  logic signed [DATA_W-1:0] q_i = '0;
  logic signed [DATA_W-1:0] q_q = '0;
  logic [TAU_W-1:0] tau = '0;
  logic [2:0] modulation = '0;
  logic signed [DEC_W-1:0] dec_i = 6'sd1;
  logic signed [DEC_W-1:0] dec_q = 6'sd1;

  // DETECTOR OUTPUTS
  logic pd_valid;
  logic pd_active;
  logic signed [15:0] pd_err;
  logic dd_valid;
  logic signed [15:0] dd_err;

  sdm_pd_detector u_pd (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (valid),
      .i_q_i   (q_i),
      .i_q_q   (q_q),
      .i_tau   (tau),
      .i_mod   (mod_e'(modulation)),
      .o_valid (pd_valid),
      .o_active(pd_active),
      .o_err   (pd_err)
  );

  sdm_dd_detector u_dd (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(valid),
      .i_q_i  (q_i),
      .i_q_q  (q_q),
      .i_dec_i(dec_i),
      .i_dec_q(dec_q),
      .i_mod  (mod_e'(modulation)),
      .o_valid(dd_valid),
      .o_err  (dd_err)
  );

  // FILES AND COUNTERS
  string stim_path;
  string pd_path;
  string dd_path;
  int stim_file;
  int pd_file;
  int dd_file;
  int jobs = 0;
  int pd_outputs = 0;
  int dd_outputs = 0;
  int latency_errors = 0;
  int bubble_percent = 12;
  longint cycles = 0;
  longint cycle_limit;
  logic [HISTORY-1:0] valid_history = '0;
  int cycles_out_of_reset = 0;

  // VALID LATENCY AND CAPTURE
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (!rst_n) begin
      valid_history <= '0;
      cycles_out_of_reset <= 0;
    end else begin
      valid_history <= {valid_history[HISTORY-2:0], valid};
      cycles_out_of_reset <= cycles_out_of_reset + 1;
      if (cycles_out_of_reset > 0) begin
        if (pd_valid !== valid_history[PD_LATENCY-1]) begin
          latency_errors++;
          if (latency_errors < 5)
            $display("latency error: PD o_valid %b at cycle %0d", pd_valid, cycles);
        end
        if (dd_valid !== valid_history[DD_LATENCY-1]) begin
          latency_errors++;
          if (latency_errors < 5)
            $display("latency error: DD o_valid %b at cycle %0d", dd_valid, cycles);
        end
      end
      if (pd_valid === 1'b1) begin
        $fdisplay(pd_file, "%0d %0d", pd_active, pd_err);
        pd_outputs++;
      end
      if (dd_valid === 1'b1) begin
        $fdisplay(dd_file, "%0d", dd_err);
        dd_outputs++;
      end
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycles > cycle_limit) begin
      $display("FAIL: watchdog after %0d cycles, %0d jobs, %0d PD and %0d DD outputs", cycles,
               jobs, pd_outputs, dd_outputs);
      $fatal(1);
    end
  end

  // STIMULUS
  initial begin
    int field_i;
    int field_q;
    int field_tau;
    int field_mod;
    int field_dec_i;
    int field_dec_q;
    int lines;

    if (!$value$plusargs("STIM=%s", stim_path)) $fatal(1, "FAIL: no +STIM");
    if (!$value$plusargs("PD_OUT=%s", pd_path)) $fatal(1, "FAIL: no +PD_OUT");
    if (!$value$plusargs("DD_OUT=%s", dd_path)) $fatal(1, "FAIL: no +DD_OUT");
    void'($value$plusargs("BUBBLE=%d", bubble_percent));
    if (!$value$plusargs("JOBS=%d", lines)) $fatal(1, "FAIL: no +JOBS");
    cycle_limit = 64'(lines) * 4 + 1000;
    stim_file = $fopen(stim_path, "r");
    pd_file = $fopen(pd_path, "w");
    dd_file = $fopen(dd_path, "w");
    if (stim_file == 0 || pd_file == 0 || dd_file == 0) $fatal(1, "FAIL: cannot open the files");

    // Inputs stay random through reset, so only the valid pipeline may depend on it.
    q_i   = DATA_W'($urandom);
    q_q   = DATA_W'($urandom);
    valid = 1'($urandom);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    valid <= 1'b0;

    while (jobs < lines) begin
      @(posedge clk);
      if (32'($urandom % 100) < bubble_percent) begin
        valid <= 1'b0;
        q_i   <= DATA_W'($urandom);
        q_q   <= DATA_W'($urandom);
      end else begin
        if ($fscanf(
                stim_file,
                "%d %d %d %d %d %d\n",
                field_i,
                field_q,
                field_tau,
                field_mod,
                field_dec_i,
                field_dec_q
            ) != 6) begin
          $fatal(1, "FAIL: stimulus line %0d unreadable", jobs + 1);
        end
        valid <= 1'b1;
        q_i <= DATA_W'(field_i);
        q_q <= DATA_W'(field_q);
        tau <= TAU_W'(field_tau);
        modulation <= 3'(field_mod);
        dec_i <= DEC_W'(field_dec_i);
        dec_q <= DEC_W'(field_dec_q);
        jobs++;
      end
    end
    @(posedge clk);
    valid <= 1'b0;

    // DRAIN
    repeat (DD_LATENCY + 4) @(posedge clk);
    $fclose(pd_file);
    $fclose(dd_file);
    $display("tb: %0d jobs, %0d PD outputs, %0d DD outputs, %0d latency errors, %0d cycles", jobs,
             pd_outputs, dd_outputs, latency_errors, cycles);
    if (latency_errors != 0 || pd_outputs != jobs || dd_outputs != jobs) begin
      $display("FAIL: valid pipeline does not match the stated latencies");
      $fatal(1);
    end
    $finish;
  end

endmodule
