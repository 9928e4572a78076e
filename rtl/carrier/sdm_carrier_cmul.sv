// Complex multiply of a sample by a carrier phasor, rounded to the grid.
module sdm_carrier_cmul
  import sdm_pkg::*;
  import sdm_carrier_pkg::*;
#(
    parameter bit CONJ = 1'b1  // multiply by cos - j sin
) (
    input  logic                     i_clk,
    input  logic signed [DATA_W-1:0] i_x_i,
    input  logic signed [DATA_W-1:0] i_x_q,
    input  logic signed [TRIG_W-1:0] i_sin,
    input  logic signed [TRIG_W-1:0] i_cos,
    output logic signed [DATA_W-1:0] o_y_i,
    output logic signed [DATA_W-1:0] o_y_q
);

  localparam int PRODUCT_W = DATA_W + TRIG_W;
  localparam int SUM_W = PRODUCT_W;
  localparam logic signed [SUM_W-1:0] HALF = 2 ** (TRIG_FRAC_W - 1);
  localparam logic signed [SUM_W-1:0] DATA_MAX = 2 ** (DATA_W - 1) - 1;
  localparam logic signed [SUM_W-1:0] DATA_MIN = -(2 ** (DATA_W - 1));

  // INPUT REGISTERS
  // Every multiplier has its own copy of both operands, because a register
  // shared by two multipliers misses the period on its fanout. The keep
  // attribute stops synthesis from merging the copies back.
  logic signed [DATA_W-1:0] x_i_cos_r;
  logic signed [DATA_W-1:0] x_i_sin_r;
  logic signed [DATA_W-1:0] x_q_cos_r;
  logic signed [DATA_W-1:0] x_q_sin_r;
  logic signed [TRIG_W-1:0] sin_i_r;
  logic signed [TRIG_W-1:0] sin_q_r;
  logic signed [TRIG_W-1:0] cos_i_r;
  logic signed [TRIG_W-1:0] cos_q_r;

  (* keep *)
  always_ff @(posedge i_clk) begin
    x_i_cos_r <= i_x_i;
    x_i_sin_r <= i_x_i;
    x_q_cos_r <= i_x_q;
    x_q_sin_r <= i_x_q;
    sin_i_r   <= i_sin;
    sin_q_r   <= i_sin;
    cos_i_r   <= i_cos;
    cos_q_r   <= i_cos;
  end

  // PRODUCTS
  logic signed [PRODUCT_W-1:0] i_cos_r;
  logic signed [PRODUCT_W-1:0] q_sin_r;
  logic signed [PRODUCT_W-1:0] q_cos_r;
  logic signed [PRODUCT_W-1:0] i_sin_r;

  always_ff @(posedge i_clk) begin
    i_cos_r <= x_i_cos_r * cos_i_r;
    q_sin_r <= x_q_sin_r * sin_q_r;
    q_cos_r <= x_q_cos_r * cos_q_r;
    i_sin_r <= x_i_sin_r * sin_i_r;
  end

  // SUMS
  logic signed [SUM_W-1:0] sum_i_r;
  logic signed [SUM_W-1:0] sum_q_r;

  always_ff @(posedge i_clk) begin
    if (CONJ) begin
      sum_i_r <= i_cos_r + q_sin_r;
      sum_q_r <= q_cos_r - i_sin_r;
    end else begin
      sum_i_r <= i_cos_r - q_sin_r;
      sum_q_r <= q_cos_r + i_sin_r;
    end
  end

  // ROUND AND SATURATE
  function automatic logic signed [DATA_W-1:0] round_sat(logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-1:0] rounded;
    rounded = (value + HALF) >>> TRIG_FRAC_W;
    if (rounded > DATA_MAX) begin
      return DATA_W'(DATA_MAX);
    end else if (rounded < DATA_MIN) begin
      return DATA_W'(DATA_MIN);
    end
    return DATA_W'(rounded);
  endfunction

  always_ff @(posedge i_clk) begin
    o_y_i <= round_sat(sum_i_r);
    o_y_q <= round_sat(sum_q_r);
  end

endmodule
