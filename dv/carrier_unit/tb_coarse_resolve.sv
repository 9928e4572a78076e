// Testbench of the coarse resolver alone, one input vector per cycle from a file.
module tb_coarse_resolve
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
  logic signed [FOURTH_W-1:0] line_i;
  logic signed [FOURTH_W-1:0] line_q;
  logic about;
  logic signed [FINE_W-1:0] fine;
  logic signed [PHASE_W-1:0] freq;
  logic near;

  sdm_carrier_coarse_resolve u_dut (
      .i_clk   (i_clk),
      .i_r1_i  (r1_i),
      .i_r1_q  (r1_q),
      .i_r3_i  (r3_i),
      .i_r3_q  (r3_q),
      .i_line_i(line_i),
      .i_line_q(line_q),
      .i_about (about),
      .i_fine  (fine),
      .o_freq  (freq),
      .o_near  (near)
  );

  // STIMULUS AND RESULTS
  // Vector n is applied ahead of edge n + 1, and its result is read after
  // edge n + RESOLVE_LATENCY.
  string in_name;
  string out_name;
  int in_file;
  int out_file;
  int code;
  int count;
  int index;
  longint values[8];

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
    {r1_i, r1_q, r3_i, r3_q, line_i, line_q, about, fine} = '0;
    for (int cycle = 0; cycle < MAX_VECTORS + RESOLVE_LATENCY; cycle++) begin
      @(negedge i_clk);
      index = cycle - RESOLVE_LATENCY;
      if (index >= count) break;
      if (index >= 0) $fdisplay(out_file, "%0d %0d %0d", index, freq, near);

      if (count == cycle) begin
        code = $fscanf(in_file, "%d %d %d %d %d %d %d %d", values[0], values[1], values[2],
                       values[3], values[4], values[5], values[6], values[7]);
        if (code == 8) begin
          r1_i   = CORR_W'(values[0]);
          r1_q   = CORR_W'(values[1]);
          r3_i   = CORR_W'(values[2]);
          r3_q   = CORR_W'(values[3]);
          line_i = FOURTH_W'(values[4]);
          line_q = FOURTH_W'(values[5]);
          about  = values[6] != 0;
          fine   = FINE_W'(values[7]);
          count++;
        end
      end
    end

    $fclose(out_file);
    $display("%0d vectors", count);
    $finish;
  end

endmodule
