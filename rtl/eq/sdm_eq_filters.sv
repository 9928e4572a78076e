// The on-time and DFE filters with their operand registers, and the FFE's centre pair.
module sdm_eq_filters
  import sdm_pkg::*;
  import sdm_eq_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // FILTER_OFFSET - 1 and FILTER_OFFSET
    input  logic                    i_operand_half,
    input  new_line_t               i_line_low,
    input  new_line_t               i_line_high,
    // FILTER_OFFSET and FILTER_OFFSET + 1
    input  logic                    i_valid,
    input  logic                    i_half,
    input  logic signed [TAP_W-1:0] i_ffe_coef_re [HALF_TAPS],  // copies of the top bits
    input  logic signed [TAP_W-1:0] i_ffe_coef_im [HALF_TAPS],
    input  logic signed [TAP_W-1:0] i_dfe_coef_re [HALF_TAPS],
    input  logic signed [TAP_W-1:0] i_dfe_coef_im [HALF_TAPS],
    // FILTER_OFFSET + 4
    input  tap_t                    i_ffe_bias,
    // Y_OFFSET
    output logic                    o_valid,
    output cplx_t                   o_y,
    output cplx_t                   o_x,
    output cplx_t                   o_x_mid,
    output cplx_t                   o_dfe
);

  // FILTER OPERANDS
  logic signed [DATA_W-1:0] ontime_data_re_r[HALF_TAPS];
  logic signed [DATA_W-1:0] ontime_data_im_r[HALF_TAPS];
  logic signed [DATA_W-1:0] ontime_data_re_copy_r[HALF_TAPS];
  logic signed [DATA_W-1:0] ontime_data_im_copy_r[HALF_TAPS];
  logic signed [DEC_W-1:0] dec_data_re_r[HALF_TAPS];
  logic signed [DEC_W-1:0] dec_data_im_r[HALF_TAPS];
  new_line_t operand_line;
  logic operand_half;

  assign operand_half = i_operand_half;
  assign operand_line = operand_half ? i_line_high : i_line_low;

  // Every on-time multiplier has its own data register, because a register shared by two
  // 16 x 16 multipliers missed 575 MHz. The keep attribute stops synthesis from merging the
  // copies.
  // The offset is a module-level net, because a variable declared in a kept process keeps
  // an initial value that the elaboration check rejects.
  int operand_base;

  assign operand_base = operand_half ? HALF_TAPS : 0;

  (* keep *)
  always_ff @(posedge i_clk) begin
    for (int tap = 0; tap < HALF_TAPS; tap++) begin
      ontime_data_re_r[tap] <= operand_line.x[operand_base+tap].i;
      ontime_data_im_r[tap] <= operand_line.x[operand_base+tap].q;
      ontime_data_re_copy_r[tap] <= operand_line.x[operand_base+tap].i;
      ontime_data_im_copy_r[tap] <= operand_line.x[operand_base+tap].q;
      dec_data_re_r[tap] <= operand_line.dec[operand_base+tap].i;
      dec_data_im_r[tap] <= operand_line.dec[operand_base+tap].q;
    end
  end

  // FILTERS
  logic  filter_valid;
  logic  filter_half;
  logic  y_valid;
  logic  dfe_valid;
  cplx_t y;
  cplx_t dfe_out;

  assign filter_valid = i_valid;
  assign filter_half  = i_half;

  sdm_eq_fir #(
      .COEF_W       (TAP_W),
      .DIN_W        (DATA_W),
      .PRODUCT_TRUNC(FFE_PRODUCT_TRUNC),
      .OUT_SHIFT    (FFE_OUT_SHIFT)
  ) u_ontime_fir (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (filter_valid),
      .i_half        (filter_half),
      .i_coef_re     (i_ffe_coef_re),
      .i_coef_im     (i_ffe_coef_im),
      .i_data_re     (ontime_data_re_r),
      .i_data_im     (ontime_data_im_r),
      .i_data_re_copy(ontime_data_re_copy_r),
      .i_data_im_copy(ontime_data_im_copy_r),
      .i_offset      (i_ffe_bias),
      .o_valid       (y_valid),
      .o_out         (y)
  );

  sdm_eq_fir #(
      .COEF_W       (TAP_W),
      .DIN_W        (DEC_W),
      .PRODUCT_TRUNC(0),
      .OUT_SHIFT    (DFE_OUT_SHIFT)
  ) u_dfe_fir (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (filter_valid),
      .i_half        (filter_half),
      .i_coef_re     (i_dfe_coef_re),
      .i_coef_im     (i_dfe_coef_im),
      .i_data_re     (dec_data_re_r),
      .i_data_im     (dec_data_im_r),
      .i_data_re_copy(dec_data_re_r),
      .i_data_im_copy(dec_data_im_r),
      .i_offset      ('0),
      .o_valid       (dfe_valid),
      .o_out         (dfe_out)
  );

  assign o_valid = y_valid;
  assign o_y = y;
  assign o_dfe = dfe_out;

  // CENTRE PAIR
  // The inputs that tap 8 weights, on-time then mid, taken with the second half's operands.
  cplx_t centre_r[2];
  logic [2 * $bits(cplx_t)-1:0] centre_at_y;

  always_ff @(posedge i_clk) begin
    if (operand_half) begin
      centre_r[0] <= i_line_high.x[REF_TAP];
      centre_r[1] <= i_line_high.x[REF_TAP+1];
    end
  end

  sdm_delay #(
      .WIDTH(2 * $bits(cplx_t)),
      .DEPTH(CENTRE_DELAY)
  ) u_centre_delay (
      .i_clk (i_clk),
      .i_data({centre_r[1], centre_r[0]}),
      .o_data(centre_at_y)
  );

  assign o_x = centre_at_y[$bits(cplx_t)-1:0];
  assign o_x_mid = centre_at_y[2*$bits(cplx_t)-1:$bits(cplx_t)];


  // ASSERTIONS
`ifndef SYNTHESIS
  a_filters_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) y_valid == dfe_valid);

  a_centre_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) y_valid |-> $past(
      operand_half, CENTRE_DELAY + 1
  ));
`endif

endmodule
