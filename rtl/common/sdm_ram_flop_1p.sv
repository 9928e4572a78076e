// Flop array behind the one-port wrapper, read data one cycle after the address.
module sdm_ram_flop_1p #(
    parameter  int DEPTH  = 32,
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

  logic [BITS-1:0] mem_r[DEPTH];
  logic [BITS-1:0] rdata_r;

  // A plain always block lets the simulation-only initial block below fill the array.
  always @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        rdata_r <= mem_r[i_addr];
      end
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
