module tb_ideal_esn0;

  import sdm_pkg::*;
  import sdm_tb_pkg::*;
  import top_harness_pkg::*;

  real rolloffs[3] = '{0.12, 0.15, 0.25};
  real levels[2] = '{30.0, 40.0};
  real delays[2] = '{0.5, 2.0};
  real amplitudes[4] = '{0.0, 0.1, 0.2, 0.316};

  initial begin
    real delay[$], gain_re[$], gain_im[$], radians;
    foreach (rolloffs[r])
      foreach (levels[l])
        foreach (delays[d])
          foreach (amplitudes[a])
            for (int degrees = 0; degrees < 360; degrees += 45) begin
              radians = real'(degrees) * PI / 180.0;
              delay   = '{0.0, delays[d]};
              gain_re = '{1.0, amplitudes[a] * $cos(radians)};
              gain_im = '{0.0, amplitudes[a] * $sin(radians)};
              $display("ideal %0.2f %0.1f %0.1f %0d %0.3f %0.10f", rolloffs[r], levels[l],
                       delays[d], degrees, amplitudes[a],
                       ideal_esn0_db(levels[l], rolloffs[r], delay, gain_re, gain_im));
            end
    $finish;
  end

endmodule
