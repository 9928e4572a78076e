// Simulation check that a unit never sees two jobs of a channel closer than its spacing.
module sdm_spacing_check
  import sdm_pkg::*;
#(
    parameter int    SPACING = SYMBOL_SPACING,
    parameter string UNIT    = "unit"
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_valid,
    input logic [CH_W-1:0] i_ch
);

`ifndef SYNTHESIS
  // ASSERTIONS
  // A job must not read a slice before the channel's previous job has written it.
  int since_issue[NUM_CH];

  always_ff @(posedge i_clk) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!i_rst_n) since_issue[ch] <= SPACING;
      else if (i_valid && i_ch == CH_W'(ch)) since_issue[ch] <= 1;
      else if (since_issue[ch] < SPACING) since_issue[ch] <= since_issue[ch] + 1;
    end
  end

  a_channel_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> since_issue[i_ch] >= SPACING)
  else $error("%s: channel %0d issued within the spacing of %0d cycles", UNIT, i_ch, SPACING);
`else
  logic unused;
  assign unused = ^{i_clk, i_rst_n, i_valid, i_ch};
`endif

endmodule
