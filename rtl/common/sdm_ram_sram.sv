// One ASAP7 single-port SRAM macro of the shape picked by the tiling rule.
module sdm_ram_sram #(
    parameter int SHAPE = sdm_ram_pkg::FIRST_SRAM,
    localparam int WIDTH = sdm_ram_pkg::MACRO_WIDTH[SHAPE],
    localparam int ADDR_W = $clog2(sdm_ram_pkg::MACRO_DEPTH[SHAPE])
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  case (SHAPE)
    3: begin : g_32x46
      fakeram_32x46 u_macro (
          .clk   (i_clk),
          .ce_in (i_en),
          .we_in (i_we),
          .addr_in(i_addr),
          .wd_in (i_wdata),
          .rd_out(o_rdata)
      );
    end
    4: begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk   (i_clk),
          .ce_in (i_en),
          .we_in (i_we),
          .addr_in(i_addr),
          .wd_in (i_wdata),
          .rd_out(o_rdata)
      );
    end
    5: begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk   (i_clk),
          .ce_in (i_en),
          .we_in (i_we),
          .addr_in(i_addr),
          .wd_in (i_wdata),
          .rd_out(o_rdata)
      );
    end
    6: begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk   (i_clk),
          .ce_in (i_en),
          .we_in (i_we),
          .addr_in(i_addr),
          .wd_in (i_wdata),
          .rd_out(o_rdata)
      );
    end
    7: begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk   (i_clk),
          .ce_in (i_en),
          .we_in (i_we),
          .addr_in(i_addr),
          .wd_in (i_wdata),
          .rd_out(o_rdata)
      );
    end
    default:
    begin : g_bad_shape
      $error("shape %0d is not an SRAM macro", SHAPE);
    end
  endcase

endmodule
