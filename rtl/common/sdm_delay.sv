// Fixed delay line for data that travels beside a pipeline.
module sdm_delay #(
    parameter int WIDTH = 1,
    parameter int DEPTH = 1
) (
    input  logic             i_clk,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  if (DEPTH == 0) begin : g_wire
    logic unused_clk;

    assign unused_clk = i_clk;
    assign o_data = i_data;
  end else begin : g_stages
    logic [WIDTH-1:0] stage_r[DEPTH];

    always_ff @(posedge i_clk) begin
      stage_r[0] <= i_data;
      for (int index = 1; index < DEPTH; index++) begin
        stage_r[index] <= stage_r[index-1];
      end
    end

    assign o_data = stage_r[DEPTH-1];
  end

endmodule
