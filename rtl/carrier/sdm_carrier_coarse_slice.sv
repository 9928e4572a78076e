// Coarse frequency slice of the carrier unit: lag-T/2 correlation and its angle.
module sdm_carrier_coarse_slice
  import sdm_pkg::*;
  import sdm_carrier_pkg::*;
#(
    parameter int Y_OFFSET     = Y_OFFSET_DEFAULT,
    parameter int RD_OFFSET    = 12,
    parameter int WR_OFFSET    = 21,
    parameter int READY_OFFSET = 20,
    parameter int OUT_OFFSET   = 39
) (
    input  logic                      i_clk,
    // slice access
    input  logic                      i_rd_valid,
    input  logic        [   CH_W-1:0] i_rd_ch,
    input  logic                      i_wr_valid,
    input  logic        [   CH_W-1:0] i_wr_ch,
    input  logic                      i_wr_flip,
    input  logic                      i_ctx_reinit,  // at RD_OFFSET + 2
    output logic                      o_par_err,     // at RD_OFFSET + 2
    // FFE centre pair, at Y_OFFSET
    input  logic signed [ DATA_W-1:0] i_x_i,
    input  logic signed [ DATA_W-1:0] i_x_q,
    input  logic signed [ DATA_W-1:0] i_x_mid_i,
    input  logic signed [ DATA_W-1:0] i_x_mid_q,
    // estimate, at OUT_OFFSET
    output logic signed [PHASE_W-1:0] o_freq
);

  localparam int IN_DELAY = Y_OFFSET - RD_OFFSET - 2;
  localparam int CORDIC_READY = READY_OFFSET + CORDIC_LATENCY;

  typedef struct packed {
    logic signed [CORR_W-1:0] corr_q;
    logic signed [CORR_W-1:0] corr_i;
    logic signed [DATA_W-1:0] prev_q;
    logic signed [DATA_W-1:0] prev_i;
  } coarse_ctx_t;

  // CONTEXT READ
  coarse_ctx_t rdata;
  coarse_ctx_t ctx;
  coarse_ctx_t ctx_x;
  coarse_ctx_t ctx_new;

  sdm_ram_1p #(
      .DEPTH(NUM_CH),
      .WIDTH($bits(coarse_ctx_t))
  ) u_coarse_ram (
      .i_clk      (i_clk),
      .i_en       (i_rd_valid || i_wr_valid),
      .i_we       (i_wr_valid),
      .i_addr     (i_wr_valid ? i_wr_ch : i_rd_ch),
      .i_wdata    (ctx_new),
      .i_wpar_flip(i_wr_flip),
      .o_rdata    (rdata),
      .o_rpar_err (o_par_err)
  );

  assign ctx = (i_ctx_reinit || o_par_err) ? '0 : rdata;

  sdm_delay #(
      .WIDTH($bits(coarse_ctx_t)),
      .DEPTH(IN_DELAY)
  ) u_in_delay (
      .i_clk (i_clk),
      .i_data(ctx),
      .o_data(ctx_x)
  );

  // CORRELATION
  logic signed [CORR_W-1:0] corr_new_i;
  logic signed [CORR_W-1:0] corr_new_q;

  sdm_carrier_coarse u_coarse (
      .i_clk   (i_clk),
      .i_ontime_i(i_x_i),
      .i_ontime_q(i_x_q),
      .i_mid_i (i_x_mid_i),
      .i_mid_q (i_x_mid_q),
      .i_prev_i(ctx_x.prev_i),
      .i_prev_q(ctx_x.prev_q),
      .i_corr_i(ctx_x.corr_i),
      .i_corr_q(ctx_x.corr_q),
      .o_corr_i(corr_new_i),
      .o_corr_q(corr_new_q)
  );

  // CONTEXT WRITE
  logic signed [DATA_W-1:0] x_wr_i;
  logic signed [DATA_W-1:0] x_wr_q;
  logic signed [CORR_W-1:0] corr_wr_i;
  logic signed [CORR_W-1:0] corr_wr_q;
  logic [2 * DATA_W-1:0] x_delay_data;
  logic [2 * CORR_W-1:0] corr_delay_data;

  sdm_delay #(
      .WIDTH(2 * DATA_W),
      .DEPTH(WR_OFFSET - Y_OFFSET)
  ) u_x_delay (
      .i_clk (i_clk),
      .i_data({i_x_q, i_x_i}),
      .o_data(x_delay_data)
  );

  assign {x_wr_q, x_wr_i} = x_delay_data;

  sdm_delay #(
      .WIDTH(2 * CORR_W),
      .DEPTH(WR_OFFSET - READY_OFFSET)
  ) u_corr_delay (
      .i_clk (i_clk),
      .i_data({corr_new_q, corr_new_i}),
      .o_data(corr_delay_data)
  );

  assign {corr_wr_q, corr_wr_i} = corr_delay_data;

  assign ctx_new = '{corr_q: corr_wr_q, corr_i: corr_wr_i, prev_q: x_wr_q, prev_i: x_wr_i};

  // ANGLE
  logic [PHASE_W-1:0] angle;

  sdm_carrier_cordic u_cordic (
      .i_clk  (i_clk),
      .i_x    (corr_new_i),
      .i_y    (corr_new_q),
      .o_angle(angle)
  );

  sdm_delay #(
      .WIDTH(PHASE_W),
      .DEPTH(OUT_OFFSET - CORDIC_READY)
  ) u_out_delay (
      .i_clk (i_clk),
      .i_data(angle),
      .o_data(o_freq)
  );

endmodule
