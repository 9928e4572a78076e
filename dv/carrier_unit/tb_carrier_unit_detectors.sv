// Open-loop testbench of the three phase detectors, driven from a vector file.
module tb_carrier_unit_detectors;

  import sdm_pkg::*;
  import sdm_carrier_pkg::*;

  localparam int MAX_CYCLES = 2_000_000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #1 i_clk = ~i_clk;

  logic valid;
  logic signed [DATA_W-1:0] q_i;
  logic signed [DATA_W-1:0] q_q;
  logic [TAU_W-1:0] tau;
  mod_e modulation;
  logic signed [DEC_W-1:0] dec_i;
  logic signed [DEC_W-1:0] dec_q;
  ring_weights_t weights;

  logic pd_valid;
  logic pd_active;
  logic signed [PERR_W-1:0] pd_err;
  logic dd_valid;
  logic signed [PERR_W-1:0] dd_err;
  logic cpd_valid;
  logic cpd_active;
  logic signed [PERR_W-1:0] cpd_err;

  sdm_pd_detector u_pd (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid),
      .i_q_i   (q_i),
      .i_q_q   (q_q),
      .i_tau   (tau),
      .i_mod   (modulation),
      .o_valid (pd_valid),
      .o_active(pd_active),
      .o_err   (pd_err)
  );

  sdm_dd_detector u_dd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid),
      .i_q_i  (q_i),
      .i_q_q  (q_q),
      .i_dec_i(dec_i),
      .i_dec_q(dec_q),
      .i_mod  (modulation),
      .o_valid(dd_valid),
      .o_err  (dd_err)
  );

  sdm_cpd_detector u_cpd (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (valid),
      .i_q_i    (q_i),
      .i_q_q    (q_q),
      .i_mod    (modulation),
      .i_weights(weights),
      .o_valid  (cpd_valid),
      .o_active (cpd_active),
      .o_err    (cpd_err)
  );

  // OUTPUT LOG
  int out_file;
  int pd_count = 0;
  int dd_count = 0;
  int cpd_count = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && pd_valid) begin
      $fwrite(out_file, "pd %0d %0d\n", pd_active, pd_err);
      pd_count++;
    end
    if (i_rst_n && dd_valid) begin
      $fwrite(out_file, "dd %0d\n", dd_err);
      dd_count++;
    end
    if (i_rst_n && cpd_valid) begin
      $fwrite(out_file, "cpd %0d %0d\n", cpd_active, cpd_err);
      cpd_count++;
    end
  end

  // STIMULUS
  initial begin
    string in_name;
    string out_name;
    int in_file;
    int code;
    int value_q_i;
    int value_q_q;
    int value_tau;
    int value_mod;
    int value_dec_i;
    int value_dec_q;
    longint value_weights;
    int jobs;

    if (!$value$plusargs("in=%s", in_name) || !$value$plusargs("out=%s", out_name)) begin
      $display("FAIL: +in= and +out= are needed");
      $finish;
    end
    in_file = $fopen(in_name, "r");
    out_file = $fopen(out_name, "w");
    valid = 1'b0;
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    jobs = 0;
    while (!$feof(
        in_file
    )) begin
      code = $fscanf(
          in_file,
          "%d %d %d %d %d %d %d\n",
          value_q_i,
          value_q_q,
          value_tau,
          value_mod,
          value_dec_i,
          value_dec_q,
          value_weights
      );
      if (code != 7) break;
      // random idle cycles between jobs
      while ($urandom_range(
          3
      ) == 0) begin
        valid <= 1'b0;
        q_i   <= DATA_W'($urandom);
        @(posedge i_clk);
      end
      valid      <= 1'b1;
      q_i        <= DATA_W'(value_q_i);
      q_q        <= DATA_W'(value_q_q);
      tau        <= TAU_W'(value_tau);
      modulation <= mod_e'(value_mod);
      dec_i      <= DEC_W'(value_dec_i);
      dec_q      <= DEC_W'(value_dec_q);
      weights    <= ring_weights_t'(value_weights);
      jobs++;
      @(posedge i_clk);
    end
    valid <= 1'b0;
    repeat (10) @(posedge i_clk);
    $fclose(out_file);
    if (pd_count != jobs || dd_count != jobs || cpd_count != jobs) begin
      $display("FAIL: %0d jobs, %0d PD, %0d DD and %0d CPD outputs", jobs, pd_count, dd_count,
               cpd_count);
    end else begin
      $display("detectors: %0d jobs logged", jobs);
    end
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (MAX_CYCLES) @(posedge i_clk);
    $display("FAIL: watchdog after %0d cycles", MAX_CYCLES);
    $finish;
  end

endmodule
