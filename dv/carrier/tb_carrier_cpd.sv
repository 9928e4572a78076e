module tb_carrier_cpd;
  import sdm_pkg::*;
  import sdm_carrier_pkg::*;

  localparam int LATENCY = 6;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DETECTOR
  logic valid = 1'b0;
  logic signed [DATA_W-1:0] q_i = '0;
  logic signed [DATA_W-1:0] q_q = '0;
  logic [2:0] modulation = '0;
  ring_weights_t weights = '0;
  logic cpd_valid;
  logic cpd_active;
  logic signed [PERR_W-1:0] cpd_err;

  sdm_cpd_detector u_cpd (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (valid),
      .i_q_i    (q_i),
      .i_q_q    (q_q),
      .i_mod    (mod_e'(modulation)),
      .i_weights(weights),
      .o_valid  (cpd_valid),
      .o_active (cpd_active),
      .o_err    (cpd_err)
  );

  // FILES AND COUNTERS
  string stim_path;
  string out_path;
  int stim_file;
  int out_file;
  int jobs = 0;
  int outputs = 0;
  int latency_errors = 0;
  int bubble_percent = 12;
  longint cycles = 0;
  longint cycle_limit;
  logic [LATENCY-1:0] valid_history = '0;
  int cycles_out_of_reset = 0;

  // VALID LATENCY AND CAPTURE
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (!rst_n) begin
      valid_history <= '0;
      cycles_out_of_reset <= 0;
    end else begin
      valid_history <= {valid_history[LATENCY-2:0], valid};
      cycles_out_of_reset <= cycles_out_of_reset + 1;
      if (cycles_out_of_reset > 0 && cpd_valid !== valid_history[LATENCY-1]) begin
        latency_errors++;
        if (latency_errors < 5)
          $display("latency error: o_valid %b at cycle %0d", cpd_valid, cycles);
      end
      if (cpd_valid === 1'b1) begin
        $fdisplay(out_file, "%0d %0d", cpd_active, cpd_err);
        outputs++;
      end
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycles > cycle_limit) begin
      $display("FAIL: watchdog after %0d cycles, %0d jobs, %0d outputs", cycles, jobs, outputs);
      $fatal(1);
    end
  end

  // STIMULUS
  initial begin
    int field_i;
    int field_q;
    int field_mod;
    longint field_weights;
    int lines;

    if (!$value$plusargs("STIM=%s", stim_path)) $fatal(1, "FAIL: no +STIM");
    if (!$value$plusargs("OUT=%s", out_path)) $fatal(1, "FAIL: no +OUT");
    void'($value$plusargs("BUBBLE=%d", bubble_percent));
    if (!$value$plusargs("JOBS=%d", lines)) $fatal(1, "FAIL: no +JOBS");
    cycle_limit = 64'(lines) * 4 + 1000;
    stim_file = $fopen(stim_path, "r");
    out_file = $fopen(out_path, "w");
    if (stim_file == 0 || out_file == 0) $fatal(1, "FAIL: cannot open the files");

    // Inputs stay random through reset, so only the valid pipeline may depend on it.
    q_i     = DATA_W'($urandom);
    q_q     = DATA_W'($urandom);
    weights = $urandom;
    valid   = 1'($urandom);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    valid <= 1'b0;

    while (jobs < lines) begin
      @(posedge clk);
      if (32'($urandom % 100) < bubble_percent) begin
        valid   <= 1'b0;
        q_i     <= DATA_W'($urandom);
        q_q     <= DATA_W'($urandom);
        weights <= $urandom;
      end else begin
        if ($fscanf(
                stim_file, "%d %d %d %d\n", field_i, field_q, field_mod, field_weights
            ) != 4) begin
          $fatal(1, "FAIL: stimulus line %0d unreadable", jobs + 1);
        end
        valid <= 1'b1;
        q_i <= DATA_W'(field_i);
        q_q <= DATA_W'(field_q);
        modulation <= 3'(field_mod);
        weights <= ring_weights_t'(field_weights);
        jobs++;
      end
    end
    @(posedge clk);
    valid <= 1'b0;

    // DRAIN
    repeat (LATENCY + 4) @(posedge clk);
    $fclose(out_file);
    $display("tb: %0d jobs, %0d outputs, %0d latency errors, %0d cycles", jobs, outputs,
             latency_errors, cycles);
    if (latency_errors != 0 || outputs != jobs) begin
      $display("FAIL: valid pipeline does not match the stated latency");
      $fatal(1);
    end
    $finish;
  end

endmodule
