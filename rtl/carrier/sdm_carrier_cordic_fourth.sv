// Short vectoring CORDIC for the fourth-power line and the lag-T/2 check, with the fold kept.
module sdm_carrier_cordic_fourth
  import sdm_pkg::*;
  import sdm_carrier_pkg::*;
#(
    parameter int IN_W  = FOURTH_W,
    parameter int STEPS = FOURTH_STEPS
) (
    input  logic                      i_clk,
    input  logic signed [   IN_W-1:0] i_x,
    input  logic signed [   IN_W-1:0] i_y,
    output logic        [PHASE_W-1:0] o_angle,  // one half turn is 2^32
    output logic                      o_fold    // i_x was negative
);

  // round(2^32 atan(2^-i) / pi)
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

  if (STEPS > CORDIC_STEPS) begin : g_steps_check
    $error("sdm_carrier_cordic_fourth: more steps than constants");
  end

  logic signed [CORDIC_W-1:0] x_r[STEPS+1];
  logic signed [CORDIC_W-1:0] y_r[STEPS+1];
  logic [PHASE_W-1:0] z_r[STEPS+1];
  logic fold_r[STEPS+1];

  // FOLD INTO THE RIGHT HALF PLANE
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
    fold_r[0] <= i_x < 0;
  end

  // MICRO-ROTATIONS
  for (genvar step = 0; step < STEPS; step++) begin : g_step
    always_ff @(posedge i_clk) begin
      fold_r[step+1] <= fold_r[step];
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

  assign o_angle = z_r[STEPS];
  assign o_fold  = fold_r[STEPS];

endmodule
