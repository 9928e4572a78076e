// Complex 16-tap filter taken as two halves of eight taps on consecutive cycles.
module sdm_eq_fir
  import sdm_pkg::*;
  import sdm_eq_pkg::*;
#(
    parameter int COEF_W = 16,
    parameter int DIN_W = 16,
    parameter int PRODUCT_TRUNC = 0,
    parameter int OUT_SHIFT = 8
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // cycle T, both from registers
    input  logic                     i_valid,
    input  logic                     i_half,                     // taps 8 to 15
    input  logic signed [COEF_W-1:0] i_coef_re     [HALF_TAPS],
    input  logic signed [COEF_W-1:0] i_coef_im     [HALF_TAPS],
    input  logic signed [ DIN_W-1:0] i_data_re     [HALF_TAPS],  // to the re x re product
    input  logic signed [ DIN_W-1:0] i_data_im     [HALF_TAPS],  // to the im x im product
    input  logic signed [ DIN_W-1:0] i_data_re_copy[HALF_TAPS],  // to the im x re product
    input  logic signed [ DIN_W-1:0] i_data_im_copy[HALF_TAPS],  // to the re x im product
    // cycle T + 4, added to the sum ahead of the output shift
    input  tap_t                     i_offset,
    // cycle T + 8 after half 0
    output logic                     o_valid,
    output cplx_t                    o_out
);

  // A product wider than 24 bits is split at the middle of its data operand, and each
  // part sums its own tree. PRODUCT_TRUNC must not exceed the cut, so truncating the low
  // part alone is exact.
  localparam int FULL_W = COEF_W + DIN_W;
  localparam bit SPLIT = FULL_W > 24;
  localparam int CUT = SPLIT ? DIN_W / 2 : 0;
  localparam int HIGH_SHIFT = CUT - PRODUCT_TRUNC;  // weight of the high part after truncation
  localparam int SUM_W = FULL_W - PRODUCT_TRUNC + 5;  // 32 terms
  localparam int LEVELS = 4;
  localparam int HALF_ROUND = 1 << (OUT_SHIFT - 1);

  typedef logic signed [SUM_W-1:0] sum_t;

  // VALID AND HALF PIPELINE
  logic [LEVELS+2:0] valid_r;
  logic [LEVELS+2:0] half_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      half_r  <= '0;
    end else begin
      valid_r <= {valid_r[LEVELS+1:0], i_valid};
      half_r  <= {half_r[LEVELS+1:0], i_valid & i_half};
    end
  end

  // PARTIAL PRODUCTS
  // A split product is c * d_high and c * d_low, with d_low unsigned. Without a split the low
  // part carries the whole product and the high part is zero.
  sum_t rr_r[HALF_TAPS][2];  // low and high part
  sum_t ii_r[HALF_TAPS][2];
  sum_t ri_r[HALF_TAPS][2];
  sum_t ir_r[HALF_TAPS][2];

  if (SPLIT) begin : g_split
    localparam int HIGH_W = COEF_W + DIN_W - CUT;
    localparam int LOW_W = COEF_W + CUT + 1;

    typedef logic signed [HIGH_W-1:0] high_t;
    typedef logic signed [LOW_W-1:0] low_t;

    function automatic high_t high(logic signed [COEF_W-1:0] coef,
                                   logic signed [DIN_W-CUT-1:0] data_high);
      return HIGH_W'(coef) * HIGH_W'(data_high);
    endfunction

    function automatic low_t low(logic signed [COEF_W-1:0] coef, logic [CUT-1:0] data_low);
      return LOW_W'(coef) * LOW_W'($signed({1'b0, data_low}));
    endfunction

    always_ff @(posedge i_clk) begin
      for (int tap = 0; tap < HALF_TAPS; tap++) begin
        rr_r[tap][1] <= SUM_W'(high(i_coef_re[tap], i_data_re[tap][DIN_W-1:CUT]));
        rr_r[tap][0] <= SUM_W'(low(i_coef_re[tap], i_data_re[tap][CUT-1:0]));
        ii_r[tap][1] <= SUM_W'(high(i_coef_im[tap], i_data_im[tap][DIN_W-1:CUT]));
        ii_r[tap][0] <= SUM_W'(low(i_coef_im[tap], i_data_im[tap][CUT-1:0]));
        ri_r[tap][1] <= SUM_W'(high(i_coef_re[tap], i_data_im_copy[tap][DIN_W-1:CUT]));
        ri_r[tap][0] <= SUM_W'(low(i_coef_re[tap], i_data_im_copy[tap][CUT-1:0]));
        ir_r[tap][1] <= SUM_W'(high(i_coef_im[tap], i_data_re_copy[tap][DIN_W-1:CUT]));
        ir_r[tap][0] <= SUM_W'(low(i_coef_im[tap], i_data_re_copy[tap][CUT-1:0]));
      end
    end
  end else begin : g_whole
    typedef logic signed [FULL_W-1:0] full_t;

    function automatic full_t whole(logic signed [COEF_W-1:0] coef, logic signed [DIN_W-1:0] data);
      return FULL_W'(coef) * FULL_W'(data);
    endfunction

    always_ff @(posedge i_clk) begin
      for (int tap = 0; tap < HALF_TAPS; tap++) begin
        rr_r[tap][1] <= '0;
        rr_r[tap][0] <= SUM_W'(whole(i_coef_re[tap], i_data_re[tap]));
        ii_r[tap][1] <= '0;
        ii_r[tap][0] <= SUM_W'(whole(i_coef_im[tap], i_data_im[tap]));
        ri_r[tap][1] <= '0;
        ri_r[tap][0] <= SUM_W'(whole(i_coef_re[tap], i_data_im_copy[tap]));
        ir_r[tap][1] <= '0;
        ir_r[tap][0] <= SUM_W'(whole(i_coef_im[tap], i_data_re_copy[tap]));
      end
    end
  end

  // ADDER TREES, ONE PER PART
  sum_t tree_re_r[LEVELS][HALF_TAPS][2];
  sum_t tree_im_r[LEVELS][HALF_TAPS][2];

  always_ff @(posedge i_clk) begin
    for (int tap = 0; tap < HALF_TAPS; tap++) begin
      tree_re_r[0][tap][1] <= rr_r[tap][1] - ii_r[tap][1];
      tree_im_r[0][tap][1] <= ri_r[tap][1] + ir_r[tap][1];
      tree_re_r[0][tap][0] <= (rr_r[tap][0] >>> PRODUCT_TRUNC) - (ii_r[tap][0] >>> PRODUCT_TRUNC);
      tree_im_r[0][tap][0] <= (ri_r[tap][0] >>> PRODUCT_TRUNC) + (ir_r[tap][0] >>> PRODUCT_TRUNC);
    end
    for (int level = 1; level < LEVELS; level++) begin
      for (int pair = 0; pair < (HALF_TAPS >> level); pair++) begin
        for (int part = 0; part < 2; part++) begin
          tree_re_r[level][pair][part] <= tree_re_r[level-1][2*pair][part]
              + tree_re_r[level-1][2*pair+1][part];
          tree_im_r[level][pair][part] <= tree_im_r[level-1][2*pair][part]
              + tree_im_r[level-1][2*pair+1][part];
        end
      end
    end
  end

  // HALVES AND OUTPUT
  // The offset and the rounding half are summed a cycle ahead and enter with the low part of
  // half 0, so the last stage holds one add.
  sum_t  round_re_r;
  sum_t  round_im_r;
  sum_t  first_re_r[2];
  sum_t  first_im_r[2];
  sum_t  total_re_r[2];
  sum_t  total_im_r[2];
  cplx_t out_r;

  function automatic logic signed [DATA_W-1:0] shift_sat(sum_t high, sum_t low);
    logic signed [DATA_W-1:0] limited;
    sum_t rounded;
    rounded = ((high <<< HIGH_SHIFT) + low) >>> OUT_SHIFT;
    if (rounded > SUM_W'((2 ** (DATA_W - 1)) - 1)) limited = {1'b0, {(DATA_W - 1) {1'b1}}};
    else if (rounded < -SUM_W'(2 ** (DATA_W - 1))) limited = {1'b1, {(DATA_W - 1) {1'b0}}};
    else limited = rounded[DATA_W-1:0];
    return limited;
  endfunction

  always_ff @(posedge i_clk) begin
    round_re_r <= SUM_W'(i_offset.re) + SUM_W'(HALF_ROUND);
    round_im_r <= SUM_W'(i_offset.im) + SUM_W'(HALF_ROUND);
    if (valid_r[LEVELS] && !half_r[LEVELS]) begin
      first_re_r[1] <= tree_re_r[LEVELS-1][0][1];
      first_im_r[1] <= tree_im_r[LEVELS-1][0][1];
      first_re_r[0] <= tree_re_r[LEVELS-1][0][0] + round_re_r;
      first_im_r[0] <= tree_im_r[LEVELS-1][0][0] + round_im_r;
    end
    for (int part = 0; part < 2; part++) begin
      total_re_r[part] <= first_re_r[part] + tree_re_r[LEVELS-1][0][part];
      total_im_r[part] <= first_im_r[part] + tree_im_r[LEVELS-1][0][part];
    end
    out_r.i <= shift_sat(total_re_r[1], total_re_r[0]);
    out_r.q <= shift_sat(total_im_r[1], total_im_r[0]);
  end

  assign o_out   = out_r;
  assign o_valid = valid_r[LEVELS+2] & half_r[LEVELS+2];

  // ASSERTIONS
`ifndef SYNTHESIS
  if (SPLIT && PRODUCT_TRUNC > CUT) begin : g_cut_check
    $error("sdm_eq_fir: the product truncation reaches past the split");
  end

  a_halves_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_half |=> i_valid && i_half);
`endif

endmodule
