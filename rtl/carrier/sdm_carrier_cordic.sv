// Vectoring CORDIC giving twice the angle of the coarse correlation.
module sdm_carrier_cordic
  import sdm_pkg::*;
  import sdm_carrier_pkg::*;
(
    input  logic                      i_clk,
    input  logic signed [ CORR_W-1:0] i_x,
    input  logic signed [ CORR_W-1:0] i_y,
    output logic        [PHASE_W-1:0] o_angle  // one half turn is 2^32
);

  // round(2^32 atan(2^-i) / pi), so that z counts half turns
  localparam logic [PHASE_W-1:0] ATAN[CORDIC_STEPS] = '{
      32'd1073741824,
      32'd633866811,
      32'd334917815,
      32'd170009512,
      32'd85334662,
      32'd42708931,
      32'd21359677,
      32'd10680490,
      32'd5340327,
      32'd2670173,
      32'd1335088,
      32'd667544,
      32'd333772,
      32'd166886,
      32'd83443,
      32'd41722
  };

  logic signed [CORDIC_W-1:0] x_r[CORDIC_STEPS+1];
  logic signed [CORDIC_W-1:0] y_r[CORDIC_STEPS+1];
  logic [PHASE_W-1:0] z_r[CORDIC_STEPS+1];

  // FOLD INTO THE RIGHT HALF PLANE
  // A half turn is a whole count of 2^32, so the fold leaves z at zero.
  logic signed [CORDIC_W-1:0] x_in;
  logic signed [CORDIC_W-1:0] y_in;

  always_comb begin
    x_in = CORDIC_W'(i_x);
    y_in = CORDIC_W'(i_y);
  end

  always_ff @(posedge i_clk) begin
    if (i_x < 0) begin
      x_r[0] <= (-x_in) >>> 1;
      y_r[0] <= (-y_in) >>> 1;
    end else begin
      x_r[0] <= x_in >>> 1;
      y_r[0] <= y_in >>> 1;
    end
    z_r[0] <= '0;
  end

  // MICRO-ROTATIONS
  for (genvar step = 0; step < CORDIC_STEPS; step++) begin : g_step
    always_ff @(posedge i_clk) begin
      if (y_r[step] >= 0) begin
        x_r[step+1] <= x_r[step] + (y_r[step] >>> step);
        y_r[step+1] <= y_r[step] - (x_r[step] >>> step);
        z_r[step+1] <= z_r[step] + ATAN[step];
      end else begin
        x_r[step+1] <= x_r[step] - (y_r[step] >>> step);
        y_r[step+1] <= y_r[step] + (x_r[step] >>> step);
        z_r[step+1] <= z_r[step] - ATAN[step];
      end
    end
  end

  assign o_angle = z_r[CORDIC_STEPS];

endmodule
