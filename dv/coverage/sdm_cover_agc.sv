// Cover points of the AGC, bound into sdm_agc.
`include "sdm_cover.svh"

module sdm_cover_agc (
    input logic i_clk
);

  // LEVEL STEP DETECTED
  c_level_step : cover property (@(posedge i_clk) sdm_agc.valid_r[17] && sdm_agc.detect17);

  // CONTEXT RAM 0
  `SDM_COVER_PARITY_1R1W(parity_ram0, i_clk, sdm_agc.u_ctx_ram)

endmodule
