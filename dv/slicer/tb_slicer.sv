// Testbench of the slicer, driven from a stimulus file and logging every output.
module tb_slicer;
  import sdm_pkg::*;

  localparam int TAG_W = 24;

  logic clk = 1'b0;
  logic rst_n;
  logic valid;
  mod_e modulation;
  logic signed [DATA_W-1:0] q_i;
  logic signed [DATA_W-1:0] q_q;
  logic [TAG_W-1:0] tag;
  logic out_valid;
  logic [TAG_W-1:0] out_tag;
  logic signed [DEC_W-1:0] dec_i;
  logic signed [DEC_W-1:0] dec_q;
  logic signed [ERR_W-1:0] err_i;
  logic signed [ERR_W-1:0] err_q;

  always #1 clk = ~clk;

  sdm_slicer #(
      .TAG_W(TAG_W)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(valid),
      .i_mod  (modulation),
      .i_q_i  (q_i),
      .i_q_q  (q_q),
      .i_tag  (tag),
      .o_valid(out_valid),
      .o_tag  (out_tag),
      .o_dec_i(dec_i),
      .o_dec_q(dec_q),
      .o_err_i(err_i),
      .o_err_q(err_q)
  );

  initial begin
    string stim_path;
    string log_path;
    int stim_file;
    int log_file;
    int cycle;
    int drain;
    int fields;
    int max_cycles;
    logic [31:0] line_valid;
    logic [31:0] line_mod;
    logic [31:0] line_i;
    logic [31:0] line_q;

    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("log=%s", log_path)) begin
      $display("FAIL: +stim= and +log= are needed");
      $fatal(1);
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 10_000_000;
    stim_file = $fopen(stim_path, "r");
    log_file  = $fopen(log_path, "w");
    if (stim_file == 0 || log_file == 0) begin
      $display("FAIL: cannot open %s or %s", stim_path, log_path);
      $fatal(1);
    end

    rst_n = 1'b0;
    valid = 1'b0;
    modulation = MOD_QPSK;
    q_i = '0;
    q_q = '0;
    tag = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    cycle = 0;
    drain = 0;
    while (drain < 8) begin
      @(negedge clk);
      if (out_valid) begin
        $fdisplay(log_file, "%0d %0d %0d %0d %0d %0d", cycle, out_tag, dec_i, dec_q, err_i, err_q);
      end

      fields = $fscanf(stim_file, "%h %h %h %h\n", line_valid, line_mod, line_i, line_q);
      if (fields == 4) begin
        valid = line_valid[0];
        modulation = mod_e'(line_mod[2:0]);
        q_i = line_i[DATA_W-1:0];
        q_q = line_q[DATA_W-1:0];
        tag = TAG_W'(cycle);
      end else begin
        valid = 1'b0;
        drain++;
      end

      cycle++;
      if (cycle > max_cycles) begin
        $display("FAIL: watchdog at cycle %0d", cycle);
        $fatal(1);
      end
    end
    $fclose(log_file);
    $display("tb_slicer: %0d cycles", cycle);
    $finish;
  end

endmodule
