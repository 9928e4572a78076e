// Prints the reference tap angle of one channel as its FFE taps are written back.
module eq_tap_probe
  import sdm_pkg::*;
  import sdm_eq_pkg::*;
(
    input logic            i_clk,
    input logic            i_write,
    input logic [CH_W-1:0] i_ch,
    input tap_t            i_tap
);

  int channel;
  int every;
  int writes;

  initial begin
    if (!$value$plusargs("probe_ch=%d", channel)) channel = 9;
    if (!$value$plusargs("probe_every=%d", every)) every = 2000;
    writes = 0;
  end

  always @(posedge i_clk) begin
    if (i_write && int'(i_ch) == channel) begin
      writes++;
      if (writes % every == 0)
        $display("probe: job %0d of channel %0d, tap 8 at %0.3f degrees, magnitude %0.4f", writes,
                 channel, $atan2(real'(i_tap.im), real'(i_tap.re)) * 180.0 / 3.14159265358979,
                 $sqrt(real'(i_tap.re) ** 2 + real'(i_tap.im) ** 2) / real'(1 << (TAP_ACC_W - 2)));
    end
  end

endmodule

bind sdm_eq eq_tap_probe u_tap_probe (
    .i_clk  (i_clk),
    .i_write(tap_write),
    .i_ch   (tap_write_ch),
    .i_tap  (ffe_wdata.taps[REF_TAP])
);
