// Testbench of the lag-3T/2 estimate alone, one pair of correlations per cycle from a file.
module tb_coarse_r3
  import sdm_pkg::*;
  import sdm_carrier_pkg::*;
;

  localparam int MAX_VECTORS = 1_000_000;

  logic i_clk = 1'b0;

  always #1 i_clk = ~i_clk;

  // DUT
  logic signed [CORR_W-1:0] r1_i;
  logic signed [CORR_W-1:0] r1_q;
  logic signed [CORR_W-1:0] r3_i;
  logic signed [CORR_W-1:0] r3_q;
  logic [PHASE_W-1:0] angle;
  logic signed [PHASE_W-1:0] freq;
  logic [PHASE_W-1:0] angle_d;

  sdm_carrier_coarse_r3 u_dut (
      .i_clk  (i_clk),
      .i_r1_i (r1_i),
      .i_r1_q (r1_q),
      .i_r3_i (r3_i),
      .i_r3_q (r3_q),
      .o_angle(angle),
      .o_freq (freq)
  );

  sdm_delay #(
      .WIDTH(PHASE_W),
      .DEPTH(R3_LATENCY - CORDIC_LATENCY)
  ) u_angle_delay (
      .i_clk (i_clk),
      .i_data(angle),
      .o_data(angle_d)
  );

  // STIMULUS AND RESULTS
  // Vector n is applied ahead of edge n + 1, and both results are read after
  // edge n + R3_LATENCY.
  string in_name;
  string out_name;
  int in_file;
  int out_file;
  int code;
  int count;
  int index;
  longint values[4];

  initial begin
    if (!$value$plusargs("in=%s", in_name) || !$value$plusargs("out=%s", out_name)) begin
      $display("FAIL: +in= and +out= are needed");
      $finish;
    end
    in_file  = $fopen(in_name, "r");
    out_file = $fopen(out_name, "w");
    if (in_file == 0 || out_file == 0) begin
      $display("FAIL: cannot open the vector files");
      $finish;
    end

    count = 0;
    {r1_i, r1_q, r3_i, r3_q} = '0;
    for (int cycle = 0; cycle < MAX_VECTORS + R3_LATENCY; cycle++) begin
      @(negedge i_clk);
      index = cycle - R3_LATENCY;
      if (index >= count) break;
      if (index >= 0) $fdisplay(out_file, "%0d %0d %0d", index, angle_d, freq);

      if (count == cycle) begin
        code = $fscanf(in_file, "%d %d %d %d", values[0], values[1], values[2], values[3]);
        if (code == 4) begin
          r1_i = CORR_W'(values[0]);
          r1_q = CORR_W'(values[1]);
          r3_i = CORR_W'(values[2]);
          r3_q = CORR_W'(values[3]);
          count++;
        end
      end
    end

    $fclose(out_file);
    $display("%0d vectors", count);
    $finish;
  end

endmodule
