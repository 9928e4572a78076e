// Round-robin arbiter that grants the first request above the last grant.
module sdm_rr_arbiter #(
    parameter int N = 32
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic [N-1:0] i_req,
    output logic [N-1:0] o_grant,  // one-hot, combinational from i_req
    output logic         o_any
);

  // Two parallel-prefix ORs, one over the requests above the last grant and
  // one over all requests, find the next channel in log2(N) levels.
  function automatic logic [N-1:0] prefix_or(input logic [N-1:0] bits);
    logic [N-1:0] result;
    result = bits;
    for (int step = 1; step < N; step = step * 2) result = result | (result << step);
    return result;
  endfunction

  logic [N-1:0] mask_r;
  logic [N-1:0] prefix_masked;
  logic [N-1:0] prefix_all;
  logic [N-1:0] prefix_sel;

  assign prefix_masked = prefix_or(i_req & mask_r);
  assign prefix_all = prefix_or(i_req);
  assign prefix_sel = prefix_masked[N-1] ? prefix_masked : prefix_all;
  assign o_grant = prefix_sel & ~(prefix_sel << 1);
  assign o_any = prefix_all[N-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '0;
    end else if (o_any) begin
      mask_r <= prefix_sel << 1;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_one_hot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(o_grant));
  a_grant_requested: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_grant & ~i_req) == '0);
  a_any_grants: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_any == (o_grant != '0));
`endif

endmodule
