// Flags a read that returns a word stored with injected parity.
module sdm_cover_parity_probe #(
    parameter  int DEPTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic              i_wpar_flip,
    input  logic [ADDR_W-1:0] i_raddr,
    input  logic              i_read_d1,  // the RAM's own read strobe delay
    input  logic              i_read_bad,  // parity of the word read, one cycle after the read
    output logic              o_hit
);

  logic [DEPTH-1:0] poisoned_r;
  logic [ADDR_W-1:0] raddr_r;

  initial poisoned_r = '0;

  always @(posedge i_clk) begin
    if (i_we) begin
      poisoned_r[i_waddr] <= i_wpar_flip;
    end
    raddr_r <= i_raddr;
  end

  assign o_hit = i_read_d1 && i_read_bad && poisoned_r[raddr_r];

endmodule
