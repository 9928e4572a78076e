// Ring occupancy of the outer decisions and the false lock it reveals.
module sdm_monitor_occupancy
  import sdm_pkg::*;
  import sdm_monitor_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // context, at A + 2
    input  logic   [            7:0] i_occupancy,
    input  logic   [OCC_COUNT_W-1:0] i_occ_outer,
    input  logic   [OCC_COUNT_W-1:0] i_occ_within,
    // error power and outer decision, at A + 3
    input  logic   [    POWER_W-1:0] i_power,
    input  logic                     i_outer,
    // job settings, at A + 3
    input  logic   [RADIUS_SQ_W-1:0] i_square,
    // job settings, at A + 5
    input  state_e                   i_state,
    input  logic   [            7:0] i_thresh,
    // new context and events, at A + 6
    output logic   [            7:0] o_occupancy,
    output logic   [OCC_COUNT_W-1:0] o_occ_outer,
    output logic   [OCC_COUNT_W-1:0] o_occ_within,
    output logic                     o_false_lock,
    output logic                     o_update
);

  // CONTEXT AT A + 4
  logic [7:0] occupancy_4;
  logic [OCC_COUNT_W-1:0] occ_outer_4;
  logic [OCC_COUNT_W-1:0] occ_within_4;

  sdm_delay #(
      .WIDTH(8 + 2 * OCC_COUNT_W),
      .DEPTH(2)
  ) u_ctx_delay (
      .i_clk (i_clk),
      .i_data({i_occupancy, i_occ_outer, i_occ_within}),
      .o_data({occupancy_4, occ_outer_4, occ_within_4})
  );

  // INSIDE THE RADIUS
  logic within_r;
  logic outer_4_r;

  always_ff @(posedge i_clk) begin
    within_r  <= i_outer && i_power < i_square;
    outer_4_r <= i_outer;
  end

  // COUNT
  logic [OCC_COUNT_W:0] occ_outer_sum;
  logic [OCC_COUNT_W:0] occ_within_sum;
  logic occ_end_r;
  logic [OCC_COUNT_W:0] occ_within_r;
  logic [OCC_COUNT_W-1:0] occ_outer_5_r;
  logic [7:0] occupancy_5_r;

  assign occ_outer_sum  = {1'b0, occ_outer_4} + (OCC_COUNT_W + 1)'(outer_4_r);
  assign occ_within_sum = {1'b0, occ_within_4} + (OCC_COUNT_W + 1)'(within_r);

  always_ff @(posedge i_clk) begin
    occ_end_r <= occ_outer_sum == (OCC_COUNT_W + 1)'(OCC_WINDOW);
    occ_within_r <= occ_within_sum;
    occ_outer_5_r <= OCC_COUNT_W'(occ_outer_sum);
    occupancy_5_r <= occupancy_4;
  end

  // WINDOW END
  logic [OCC_COUNT_W+OCC_SCALE_SHIFT:0] occ_scaled;
  logic [7:0] occupancy_new;

  assign occ_scaled = {occ_within_r, OCC_SCALE_SHIFT'(0)};
  assign occupancy_new = occ_scaled > 'd255 ? 8'd255 : occ_scaled[7:0];

  always_ff @(posedge i_clk) begin
    o_false_lock <= occ_end_r && (i_state == ST_TRACK || i_state == ST_NARROW) &&
        occupancy_new < i_thresh;
    o_update <= occ_end_r;
    if (occ_end_r) begin
      o_occupancy  <= occupancy_new;
      o_occ_outer  <= '0;
      o_occ_within <= '0;
    end else begin
      o_occupancy  <= occupancy_5_r;
      o_occ_outer  <= occ_outer_5_r;
      o_occ_within <= OCC_COUNT_W'(occ_within_r);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  within_is_outer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) within_r |-> outer_4_r);
  false_lock_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_false_lock |-> o_update);
`endif

endmodule
