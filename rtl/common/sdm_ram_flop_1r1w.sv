// Flop array behind the 1R1W wrapper, read data one cycle after the address.
module sdm_ram_flop_1r1w #(
    parameter  int DEPTH  = 32,
    parameter  int BITS   = 33,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [  BITS-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [  BITS-1:0] o_rdata
);

  logic [BITS-1:0] mem_r[DEPTH];
  logic [BITS-1:0] rdata_r;

  // A read of the word being written sees the old contents, because both sides sample
  // the array at the same edge.
  // A plain always block lets the simulation-only initial block below fill the array.
  always @(posedge i_clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
    if (i_re) begin
      rdata_r <= mem_r[i_raddr];
    end
  end

  assign o_rdata = rdata_r;

  // RANDOM START
`ifndef SYNTHESIS
  initial begin
    for (int word = 0; word < DEPTH; word++) begin
      for (int position = 0; position < BITS; position++) begin
        mem_r[word][position] = 1'($urandom);
      end
    end
  end
`endif

endmodule
