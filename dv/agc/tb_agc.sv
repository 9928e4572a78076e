// Testbench of the AGC, driven from a stimulus file and logging every output.
module tb_agc;
  import sdm_pkg::*;

  logic clk = 1'b0;
  logic rst_n;
  logic valid;
  sample_job_t job;
  mod_e modulation;
  logic [18:0] agc_loop;
  logic [19:0] agc_track;
  logic [19:0] level_step;
  logic inject_arm;
  logic [CH_W-1:0] inject_ch;
  logic inject_done;
  logic out_valid;
  sample_flow_t flow;

  always #1 clk = ~clk;

  sdm_agc u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_valid      (valid),
      .i_job        (job),
      .i_mod        (modulation),
      .i_agc_loop   (agc_loop),
      .i_agc_track  (agc_track),
      .i_level_step (level_step),
      .i_inject_arm (inject_arm),
      .i_inject_ch  (inject_ch),
      .o_inject_done(inject_done),
      .o_valid      (out_valid),
      .o_flow       (flow)
  );

  // PARITY_INJECT.ARM, cleared by the acknowledge
  logic arm_set;
  logic [CH_W-1:0] arm_ch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_arm <= 1'b0;
    end else if (arm_set) begin
      inject_arm <= 1'b1;
      inject_ch  <= arm_ch;
    end else if (inject_done) begin
      inject_arm <= 1'b0;
    end
  end

  // STIMULUS AND LOG
  initial begin
    string stim_path;
    string log_path;
    int stim_file;
    int log_file;
    int cycle;
    int fields;
    int drain;
    int max_cycles;
    logic [31:0] line_valid;
    logic [31:0] line_mod;
    logic [31:0] line_arm;
    logic [31:0] line_arm_ch;
    logic [31:0] line_loop;
    logic [31:0] line_track;
    logic [31:0] line_level;
    logic [$bits(sample_job_t)-1:0] line_job;

    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("log=%s", log_path)) begin
      $display("FAIL: +stim= and +log= are needed");
      $fatal(1);
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    stim_file = $fopen(stim_path, "r");
    log_file  = $fopen(log_path, "w");
    if (stim_file == 0 || log_file == 0) begin
      $display("FAIL: cannot open %s or %s", stim_path, log_path);
      $fatal(1);
    end

    rst_n = 1'b0;
    valid = 1'b0;
    arm_set = 1'b0;
    arm_ch = '0;
    job = '0;
    modulation = MOD_QPSK;
    agc_loop = '0;
    agc_track = '0;
    level_step = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    cycle = 0;
    drain = 0;
    while (drain < 40) begin
      @(negedge clk);
      if (out_valid) $fdisplay(log_file, "O %0d %h", cycle, flow);
      if (inject_done) $fdisplay(log_file, "D %0d", cycle);

      fields = $fscanf(
          stim_file,
          "%h %h %h %h %h %h %h %h\n",
          line_valid,
          line_job,
          line_mod,
          line_loop,
          line_track,
          line_arm,
          line_arm_ch,
          line_level
      );
      if (fields == 8) begin
        valid = line_valid[0];
        job = line_job;
        modulation = mod_e'(line_mod[2:0]);
        agc_loop = line_loop[18:0];
        agc_track = line_track[19:0];
        level_step = line_level[19:0];
        arm_set = line_arm[0];
        arm_ch = line_arm_ch[CH_W-1:0];
      end else begin
        valid   = 1'b0;
        arm_set = 1'b0;
        drain++;
      end

      cycle++;
      if (cycle > max_cycles) begin
        $display("FAIL: watchdog at cycle %0d", cycle);
        $fatal(1);
      end
    end
    $fclose(log_file);
    $display("tb_agc: %0d cycles", cycle);
    $finish;
  end

endmodule
