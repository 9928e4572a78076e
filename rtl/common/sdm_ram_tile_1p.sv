// Single-port SRAM macros tiled in depth and width behind the one-port wrapper.
module sdm_ram_tile_1p #(
    parameter  int DEPTH  = 256,
    parameter  int BITS   = 33,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [  BITS-1:0] i_wdata,
    output logic [  BITS-1:0] o_rdata
);

  // TILING
  localparam int SHAPE = sdm_ram_pkg::pick_shape(DEPTH, BITS, 1'b1);
  localparam int TILE_DEPTH = sdm_ram_pkg::MACRO_DEPTH[SHAPE];
  localparam int TILE_WIDTH = sdm_ram_pkg::MACRO_WIDTH[SHAPE];
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int ROWS = sdm_ram_pkg::ceil_div(DEPTH, TILE_DEPTH);
  localparam int COLS = sdm_ram_pkg::ceil_div(BITS, TILE_WIDTH);
  localparam int ROW_W = ROWS > 1 ? ADDR_W - TILE_ADDR_W : 1;
  localparam int PADDED_W = COLS * TILE_WIDTH;

  logic [TILE_ADDR_W-1:0] tile_addr;
  logic [      ROW_W-1:0] row_index;
  logic [      ROW_W-1:0] read_row_r;  // row of the read in flight
  logic [   PADDED_W-1:0] padded_wdata;
  logic [   PADDED_W-1:0] row_rdata                                [ROWS];

  // ADDRESS SPLIT
  if (ROWS > 1) begin : g_rows
    assign tile_addr = i_addr[TILE_ADDR_W-1:0];
    assign row_index = i_addr[ADDR_W-1:TILE_ADDR_W];
  end else if (ADDR_W < TILE_ADDR_W) begin : g_short_row
    assign tile_addr = TILE_ADDR_W'(i_addr);
    assign row_index = '0;
  end else begin : g_full_row
    assign tile_addr = i_addr;
    assign row_index = '0;
  end

  if (PADDED_W > BITS) begin : g_pad
    assign padded_wdata = PADDED_W'(i_wdata);
  end else begin : g_no_pad
    assign padded_wdata = i_wdata;
  end

  // MACROS
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    localparam logic [ROW_W-1:0] ROW_INDEX = ROW_W'(unsigned'(row));
    for (genvar col = 0; col < COLS; col++) begin : g_col
      sdm_ram_sram #(
          .SHAPE(SHAPE)
      ) u_macro (
          .i_clk  (i_clk),
          .i_en   (i_en && row_index == ROW_INDEX),
          .i_we   (i_we),
          .i_addr (tile_addr),
          .i_wdata(padded_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
          .o_rdata(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
      );
    end
  end

  // ROW SELECT
  always_ff @(posedge i_clk) begin
    if (i_en && !i_we) begin
      read_row_r <= row_index;
    end
  end

  // Pad columns of the last tile are written as zero and never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PADDED_W-1:0] selected_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  assign selected_rdata = row_rdata[read_row_r];
  assign o_rdata = selected_rdata[BITS-1:0];

endmodule
