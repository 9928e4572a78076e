// Carrier sin and cos from the top bits of the phase, octant table.
module sdm_carrier_sincos
  import sdm_carrier_pkg::*;
(
    input  logic                         i_clk,
    input  logic        [TRIG_INDEX_W:0] i_phase,  // top bits of the carrier phase
    output logic signed [    TRIG_W-1:0] o_sin,
    output logic signed [    TRIG_W-1:0] o_cos
);

  localparam int QUARTER_W = TRIG_INDEX_W - 2;
  localparam logic [QUARTER_W-1:0] OCTANT_EDGE = QUARTER_W'(2 ** OCTANT_W);

  // ROUND TO THE TABLE GRID
  logic [TRIG_INDEX_W-1:0] index_r;

  always_ff @(posedge i_clk) begin
    index_r <= i_phase[TRIG_INDEX_W:1] + TRIG_INDEX_W'(i_phase[0]);
  end

  // FOLD INTO THE FIRST OCTANT
  logic [QUARTER_W-1:0] position;
  logic upper;
  logic [OCTANT_W:0] octant_r;
  logic upper_r;
  logic [1:0] quadrant_r;

  always_comb begin
    position = index_r[QUARTER_W-1:0];
    upper = position > OCTANT_EDGE;
  end

  always_ff @(posedge i_clk) begin
    octant_r   <= upper ? (OCTANT_W + 1)'(-position) : position[OCTANT_W:0];
    upper_r    <= upper;
    quadrant_r <= index_r[TRIG_INDEX_W-1-:2];
  end

  // TABLE
  // The octant swap and the odd-quadrant swap are merged into one select.
  logic signed [TRIG_W-1:0] table_sin;
  logic signed [TRIG_W-1:0] table_cos;
  logic signed [TRIG_W-1:0] sin_base_r;
  logic signed [TRIG_W-1:0] cos_base_r;
  logic [1:0] quadrant_d_r;

  sdm_sincos_rom u_rom (
      .i_index(octant_r),
      .o_sin  (table_sin),
      .o_cos  (table_cos)
  );

  always_ff @(posedge i_clk) begin
    sin_base_r   <= (upper_r ^ quadrant_r[0]) ? table_cos : table_sin;
    cos_base_r   <= (upper_r ^ quadrant_r[0]) ? table_sin : table_cos;
    quadrant_d_r <= quadrant_r;
  end

  // QUADRANT SIGNS
  always_ff @(posedge i_clk) begin
    o_sin <= quadrant_d_r[1] ? -sin_base_r : sin_base_r;
    o_cos <= (quadrant_d_r[1] ^ quadrant_d_r[0]) ? -cos_base_r : cos_base_r;
  end

endmodule
