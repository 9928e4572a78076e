// Multimodulus error, error product and wide saturation, one vector per cycle.
module tb_eq_mma_products;

  import sdm_pkg::*;
  import sdm_eq_pkg::*;

  localparam int MAX_VECTORS = 1_000_000;
  localparam int PRODUCT_LAT = 3;

  logic i_clk = 1'b0;

  always #1 i_clk = ~i_clk;

  // DUTS
  cplx_t q;
  cplx_t mma_error;
  cplx_t value;
  cplx_t scale;
  cplx_t product_error;
  data_wide_t wide;

  sdm_eq_mma u_mma (
      .i_clk  (i_clk),
      .i_q    (q),
      .o_error(mma_error)
  );

  sdm_eq_error_product u_product (
      .i_clk  (i_clk),
      .i_value(value),
      .i_scale(scale),
      .o_error(product_error)
  );

  // STIMULUS AND RESULTS
  // Vector n is applied ahead of edge n + 1. The MMA error is read after edge
  // n + MMA_LATENCY, the product after edge n + PRODUCT_LAT, and the
  // saturation at once. The parts are printed through int, because Verilator
  // printed the whole struct word for a bare part.
  string in_name;
  string out_name;
  int in_file;
  int out_file;
  int code;
  int count;
  longint values[7];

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
    q = '0;
    value = '0;
    scale = '0;
    wide = '0;
    for (int cycle = 0; cycle < MAX_VECTORS + MMA_LATENCY; cycle++) begin
      @(negedge i_clk);
      if (cycle - MMA_LATENCY >= count) break;
      if (cycle >= MMA_LATENCY)
        $fdisplay(
            out_file, "M %0d %0d %0d", cycle - MMA_LATENCY, int'(mma_error.i), int'(mma_error.q)
        );
      if (cycle >= PRODUCT_LAT && cycle - PRODUCT_LAT < count)
        $fdisplay(
            out_file,
            "P %0d %0d %0d",
            cycle - PRODUCT_LAT,
            int'(product_error.i),
            int'(product_error.q)
        );

      if (count == cycle) begin
        code = $fscanf(
            in_file,
            "%d %d %d %d %d %d %d",
            values[0],
            values[1],
            values[2],
            values[3],
            values[4],
            values[5],
            values[6]
        );
        if (code == 7) begin
          q.i = DATA_W'(values[0]);
          q.q = DATA_W'(values[1]);
          value.i = DATA_W'(values[2]);
          value.q = DATA_W'(values[3]);
          scale.i = DATA_W'(values[4]);
          scale.q = DATA_W'(values[5]);
          wide = DATA_WIDE_W'(values[6]);
          $fdisplay(out_file, "S %0d %0d", count, sat_wide(wide));
          count++;
        end
      end
    end

    $fclose(out_file);
    $display("%0d vectors", count);
    $finish;
  end

endmodule
