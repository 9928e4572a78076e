// Detector statistics of one channel over a window of symbols.
module sdm_carrier_stats
  import sdm_carrier_pkg::*;
(
    input  logic                               i_clk,
    input  logic signed    [       PERR_W-1:0] i_err,
    input  logic                               i_active,
    input  carrier_stats_t                     i_stats,
    input  logic           [STATS_COUNT_W-1:0] i_window,
    output carrier_stats_t                     o_stats,         // carried on in the context
    output carrier_stats_t                     o_window_stats,  // totals of a completed window
    output logic                               o_window_end,
    output logic                               o_starvation
);

  localparam int LOW_W = 32;
  localparam int HIGH_W = STATS_SUMSQ_W - LOW_W;
  localparam logic signed [STATS_SUM_W:0] SUM_MAX = (STATS_SUM_W + 1)'(2 ** (STATS_SUM_W - 1) - 1);
  localparam logic signed [STATS_SUM_W:0] SUM_MIN = -(STATS_SUM_W + 1)'(2 ** (STATS_SUM_W - 1));

  // SQUARE PARTS
  // The error is cut at CUT into a signed high and an unsigned low half, so that
  // e^2 = h^2 2^(2 CUT) + h l 2^(CUT + 1) + l^2. The first and the last of the three small
  // products do not overlap and are placed side by side.
  localparam int CUT = PERR_W / 2;  // low half width
  localparam int UPPER_W = PERR_W - CUT;
  localparam int MIDDLE_W = UPPER_W + CUT + 1;

  typedef struct packed {
    logic [2*UPPER_W-2:0]       high;    // h^2, at most 2^(2 UPPER_W - 2)
    logic signed [MIDDLE_W-1:0] middle;  // h l
    logic [2*CUT-1:0]           low;     // l^2
  } square_parts_t;

  typedef struct packed {
    logic [LOW_W:0] sum;
    logic [LOW_W:0] carry;
  } redundant_t;

  function automatic square_parts_t square_parts(logic signed [PERR_W-1:0] value);
    logic signed [UPPER_W-1:0] high;
    logic [CUT-1:0] low;
    square_parts_t result;
    high = value[PERR_W-1:CUT];
    low = value[CUT-1:0];
    result.high = (2 * UPPER_W - 1)'($unsigned((2 * UPPER_W)'(high) * (2 * UPPER_W)'(high)));
    result.middle = MIDDLE_W'(high) * $signed({1'b0, low});
    result.low = (2 * CUT)'(low) * (2 * CUT)'(low);
    return result;
  endfunction

  // The square and the low word are reduced in carry-save form ahead of the one
  // carry-propagate add. The middle part may be negative, and its sign extension wraps
  // out of the LOW_W + 1 bits, because the whole sum is below 2^(LOW_W + 1).
  function automatic logic [LOW_W:0] add_square(logic [LOW_W-1:0] low_word, square_parts_t parts);
    logic [LOW_W:0] outer;
    logic [LOW_W:0] middle;
    redundant_t reduced;
    outer = (LOW_W + 1)'({parts.high, parts.low});
    middle = (LOW_W + 1)'($signed(parts.middle)) << (CUT + 1);
    reduced.sum = {1'b0, low_word} ^ outer ^ middle;
    reduced.carry = (({1'b0, low_word} & outer) | ({1'b0, low_word} & middle) |
        (outer & middle)) << 1;
    return reduced.sum + reduced.carry;
  endfunction

  // COUNTS, SUM AND SQUARE PARTS
  logic signed [STATS_SUM_W:0] sum_wide;
  square_parts_t parts_r;
  carrier_stats_t stats_0_r;
  logic [STATS_COUNT_W-1:0] window_0_r;

  always_comb begin
    sum_wide = (STATS_SUM_W + 1)'(i_stats.total) + (STATS_SUM_W + 1)'(i_err);
  end

  always_ff @(posedge i_clk) begin
    parts_r           <= square_parts(i_err);
    stats_0_r.symbols <= i_stats.symbols + 1'b1;
    stats_0_r.active  <= i_stats.active + STATS_COUNT_W'(i_active);
    if (sum_wide > SUM_MAX) begin
      stats_0_r.total <= STATS_SUM_W'(SUM_MAX);
    end else if (sum_wide < SUM_MIN) begin
      stats_0_r.total <= STATS_SUM_W'(SUM_MIN);
    end else begin
      stats_0_r.total <= STATS_SUM_W'(sum_wide);
    end
    stats_0_r.squares <= i_stats.squares;
    window_0_r        <= i_window;
  end

  // SQUARE SUM, LOW WORD, AND WINDOW END
  logic [LOW_W:0] low_sum_r;
  logic end_1_r;
  carrier_stats_t stats_1_r;

  always_ff @(posedge i_clk) begin
    low_sum_r <= add_square(stats_0_r.squares[LOW_W-1:0], parts_r);
    end_1_r   <= stats_0_r.symbols >= window_0_r;
    stats_1_r <= stats_0_r;
  end

  // SQUARE SUM, HIGH WORD
  logic end_2_r;
  carrier_stats_t stats_2_r;

  always_ff @(posedge i_clk) begin
    end_2_r <= end_1_r;
    stats_2_r <= stats_1_r;
    stats_2_r.squares <= {
      stats_1_r.squares[STATS_SUMSQ_W-1:LOW_W] + HIGH_W'(low_sum_r[LOW_W]), low_sum_r[LOW_W-1:0]
    };
  end

  // LATCH AT THE WINDOW END
  always_ff @(posedge i_clk) begin
    o_stats        <= end_2_r ? '0 : stats_2_r;
    o_window_stats <= stats_2_r;
    o_window_end   <= end_2_r;
    o_starvation   <= end_2_r && stats_2_r.active == '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The unit has no reset, so the check is on the inputs, for which the split must hold alike.
  logic [LOW_W:0] full_sum;

  assign full_sum = {1'b0, i_stats.squares[LOW_W-1:0]} + $unsigned(
      (LOW_W + 1)'(i_err) * (LOW_W + 1)'(i_err)
  );

  square_full_width :
  assert property (@(posedge i_clk) add_square(
      i_stats.squares[LOW_W-1:0], square_parts(i_err)
  ) == full_sum);
`endif

endmodule
