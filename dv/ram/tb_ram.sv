// Every RAM shape class under random traffic against its own scoreboard.
module tb_ram;

  localparam int NUM_1R1W = 7;
  localparam int NUM_1P = 8;
  localparam int WATCHDOG_CYCLES = 200_000;

  logic clk = 0;
  logic start = 0;
  int cycles;
  logic [NUM_1R1W-1:0] done_1r1w;
  logic [NUM_1P-1:0] done_1p;
  int errors_1r1w[NUM_1R1W];
  int errors_1p[NUM_1P];

  always #1 clk = ~clk;

  // 1R1W INSTANCES
  tb_ram_check_1r1w #(
      .DEPTH(16),
      .WIDTH(8),
      .EXPECT_SHAPE("flops")
  ) u_1r1w_flop_small (
      .i_clk(clk),
      .i_start(start),
      .i_cycles(cycles),
      .o_done(done_1r1w[0]),
      .o_errors(errors_1r1w[0])
  );
  tb_ram_check_1r1w #(
      .DEPTH(100),
      .WIDTH(39),
      .EXPECT_SHAPE("flops")
  ) u_1r1w_flop_odd (
      .i_clk(clk),
      .i_start(start),
      .i_cycles(cycles),
      .o_done(done_1r1w[1]),
      .o_errors(errors_1r1w[1])
  );
  tb_ram_check_1r1w #(
      .DEPTH(1024),
      .WIDTH(26),
      .EXPECT_SHAPE("fakeregfile_128x64")
  ) u_1r1w_ingest (
      .i_clk(clk),
      .i_start(start),
      .i_cycles(cycles),
      .o_done(done_1r1w[2]),
      .o_errors(errors_1r1w[2])
  );
  tb_ram_check_1r1w #(
      .DEPTH(200),
      .WIDTH(70),
      .EXPECT_SHAPE("fakeregfile_128x64")
  ) u_1r1w_tiled (
      .i_clk(clk),
      .i_start(start),
      .i_cycles(cycles),
      .o_done(done_1r1w[3]),
      .o_errors(errors_1r1w[3])
  );
  tb_ram_check_1r1w #(
      .DEPTH(64),
      .WIDTH(90),
      .EXPECT_SHAPE("fakeregfile_64x64")
  ) u_1r1w_64 (
      .i_clk(clk),
      .i_start(start),
      .i_cycles(cycles),
      .o_done(done_1r1w[4]),
      .o_errors(errors_1r1w[4])
  );
  tb_ram_check_1r1w #(
      .DEPTH(32),
      .WIDTH(130),
      .EXPECT_SHAPE("fakeregfile_32x46")
  ) u_1r1w_32 (
      .i_clk(clk),
      .i_start(start),
      .i_cycles(cycles),
      .o_done(done_1r1w[5]),
      .o_errors(errors_1r1w[5])
  );
  tb_ram_check_1r1w #(
      .DEPTH(300),
      .WIDTH(40),
      .EXPECT_SHAPE("fakeregfile_128x64")
  ) u_1r1w_odd_rows (
      .i_clk(clk),
      .i_start(start),
      .i_cycles(cycles),
      .o_done(done_1r1w[6]),
      .o_errors(errors_1r1w[6])
  );

  // ONE-PORT INSTANCES
  tb_ram_check_1p #(
      .DEPTH(16),
      .WIDTH(40),
      .EXPECT_SHAPE("flops")
  ) u_1p_flop_small (
      .i_clk(clk),
      .i_start(start),
      .i_cycles(cycles),
      .o_done(done_1p[0]),
      .o_errors(errors_1p[0])
  );
  tb_ram_check_1p #(
      .DEPTH(60),
      .WIDTH(50),
      .EXPECT_SHAPE("flops")
  ) u_1p_flop_odd (
      .i_clk(clk),
      .i_start(start),
      .i_cycles(cycles),
      .o_done(done_1p[1]),
      .o_errors(errors_1p[1])
  );
  tb_ram_check_1p #(
      .DEPTH(48),
      .WIDTH(100),
      .EXPECT_SHAPE("fakeram_32x46")
  ) u_1p_tiled (
      .i_clk(clk),
      .i_start(start),
      .i_cycles(cycles),
      .o_done(done_1p[2]),
      .o_errors(errors_1p[2])
  );
  tb_ram_check_1p #(
      .DEPTH(256),
      .WIDTH(60),
      .EXPECT_SHAPE("fakeram7_128x64")
  ) u_1p_128 (
      .i_clk(clk),
      .i_start(start),
      .i_cycles(cycles),
      .o_done(done_1p[3]),
      .o_errors(errors_1p[3])
  );
  tb_ram_check_1p #(
      .DEPTH(512),
      .WIDTH(31),
      .EXPECT_SHAPE("fakeram7_256x32")
  ) u_1p_256x32 (
      .i_clk(clk),
      .i_start(start),
      .i_cycles(cycles),
      .o_done(done_1p[4]),
      .o_errors(errors_1p[4])
  );
  tb_ram_check_1p #(
      .DEPTH(256),
      .WIDTH(250),
      .EXPECT_SHAPE("fakeram7_256x256")
  ) u_1p_256x256 (
      .i_clk(clk),
      .i_start(start),
      .i_cycles(cycles),
      .o_done(done_1p[5]),
      .o_errors(errors_1p[5])
  );
  tb_ram_check_1p #(
      .DEPTH(2048),
      .WIDTH(38),
      .EXPECT_SHAPE("fakeram7_2048x39")
  ) u_1p_2048 (
      .i_clk(clk),
      .i_start(start),
      .i_cycles(cycles),
      .o_done(done_1p[6]),
      .o_errors(errors_1p[6])
  );
  tb_ram_check_1p #(
      .DEPTH(300),
      .WIDTH(40),
      .EXPECT_SHAPE("fakeram_32x46")
  ) u_1p_many_rows (
      .i_clk(clk),
      .i_start(start),
      .i_cycles(cycles),
      .o_done(done_1p[7]),
      .o_errors(errors_1p[7])
  );

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  // RUN
  initial begin
    int total;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20_000;
    repeat (4) @(posedge clk);
    start = 1;
    wait (&done_1r1w && &done_1p);
    total = 0;
    for (int index = 0; index < NUM_1R1W; index++) total += errors_1r1w[index];
    for (int index = 0; index < NUM_1P; index++) total += errors_1p[index];
    if (total == 0) $display("PASS tb_ram");
    else $display("FAIL tb_ram with %0d errors", total);
    $finish;
  end

endmodule
