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

  localparam int SQUARE_W = 2 * PERR_W;
  localparam int LOW_W = 32;
  localparam int HIGH_W = STATS_SUMSQ_W - LOW_W;
  localparam logic signed [STATS_SUM_W:0] SUM_MAX = (STATS_SUM_W + 1)'(2 ** (STATS_SUM_W - 1) - 1);
  localparam logic signed [STATS_SUM_W:0] SUM_MIN = -(STATS_SUM_W + 1)'(2 ** (STATS_SUM_W - 1));

  // COUNTS, SUM AND SQUARE
  logic signed [STATS_SUM_W:0] sum_wide;
  logic [SQUARE_W-1:0] square_r;
  carrier_stats_t stats_0_r;
  logic [STATS_COUNT_W-1:0] window_0_r;

  always_comb begin
    sum_wide = (STATS_SUM_W + 1)'(i_stats.total) + (STATS_SUM_W + 1)'(i_err);
  end

  always_ff @(posedge i_clk) begin
    square_r          <= $unsigned(SQUARE_W'(i_err) * SQUARE_W'(i_err));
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
    low_sum_r <= {1'b0, stats_0_r.squares[LOW_W-1:0]} + {1'b0, square_r};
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

endmodule
