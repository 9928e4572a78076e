// Behavioral model of an ASAP7 fakeregfile macro, simulation only.
module sdm_macro_regfile_model #(
    parameter  int DEPTH  = 32,
    parameter  int WIDTH  = 46,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int position = 0; position < WIDTH; position++) begin
      word[position] = 1'($urandom);
    end
    return word;
  endfunction

  // WRITE PORT
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ PORT
  // The output turns to noise on a cycle without a read, so a wrapper that uses it then
  // fails its test. On a shared clock a read of the word being written returns the old word.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= random_word();
    end
  end

  // RANDOM START
  initial begin
    for (int word = 0; word < DEPTH; word++) begin
      mem[word] = random_word();
    end
  end

endmodule
