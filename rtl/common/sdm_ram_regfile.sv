// One ASAP7 register-file macro of the shape picked by the tiling rule.
module sdm_ram_regfile #(
    parameter int SHAPE = 0,
    localparam int WIDTH = sdm_ram_pkg::MACRO_WIDTH[SHAPE],
    localparam int ADDR_W = $clog2(sdm_ram_pkg::MACRO_DEPTH[SHAPE])
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // Whole words are written, so the bit mask is held open.
  localparam logic [WIDTH-1:0] FULL_MASK = '1;

  case (SHAPE)
    0: begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata),
          .wclk     (i_clk),
          .wen_in   (i_we),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in (FULL_MASK)
      );
    end
    1: begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata),
          .wclk     (i_clk),
          .wen_in   (i_we),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in (FULL_MASK)
      );
    end
    2: begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata),
          .wclk     (i_clk),
          .wen_in   (i_we),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in (FULL_MASK)
      );
    end
    default:
    begin : g_bad_shape
      $error("shape %0d is not a register-file macro", SHAPE);
    end
  endcase

endmodule
