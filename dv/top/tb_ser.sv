module tb_ser;

  import sdm_pkg::*;
  import sdm_tb_pkg::*;
  import top_harness_pkg::*;

  // Es/N0 points of each constellation, about where its error rate crosses
  // 1e-2, 1e-3 and 1e-5
  real means[6] = '{0.0, 0.01, 1.0, 11.9, 250.0, 3000.0};

  initial begin
    mod_e modulation;
    real low_db;
    for (int m = 0; m < 8; m++) begin
      modulation = mod_e'(m);
      low_db = 3.0 * real'(bits_per_symbol(modulation)) + 1.0;
      for (real esn0_db = low_db; esn0_db <= low_db + 6.0; esn0_db += 3.0)
        $display("ser %0d %0.2f %0.10e", m, esn0_db, symbol_error_rate(modulation, esn0_db));
    end
    foreach (means[n])
      $display("quantile %0.6e %0d", means[n], poisson_quantile(means[n], ALLOWANCE_TAIL));
    $display("erfc 0.5 %0.10e", erfc(0.5));
    $display("erfc 3.0 %0.10e", erfc(3.0));
    $display("erfc -1.0 %0.10e", erfc(-1.0));
    $finish;
  end

endmodule
