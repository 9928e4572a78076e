// Behavioral model of an ASAP7 fakeram single-port macro, simulation only.
module sdm_macro_sram_model #(
    parameter  int DEPTH  = 32,
    parameter  int WIDTH  = 46,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int position = 0; position < WIDTH; position++) begin
      word[position] = 1'($urandom);
    end
    return word;
  endfunction

  // The output turns to noise on a write or an idle cycle, so a wrapper that uses it then
  // fails its test.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= random_word();
    end
  end

  // RANDOM START
  initial begin
    for (int word = 0; word < DEPTH; word++) begin
      mem[word] = random_word();
    end
  end

endmodule
