// APB4 master for testbenches, checking the slave's side of the protocol.
interface apb_bfm #(
    parameter int ADDR_W      = 14,
    parameter int WAIT_STATES = 2,   // PREADY is due in access cycle WAIT_STATES + 1
    parameter int TIMEOUT     = 64   // access cycles before a missing PREADY fails
) (
    input logic i_clk,
    input logic i_rst_n
);

  logic              psel = 1'b0;
  logic              penable = 1'b0;
  logic              pwrite = 1'b0;
  logic [ADDR_W-1:0] paddr = '0;
  logic [      31:0] pwdata = '0;
  logic [       3:0] pstrb = '0;
  logic [       2:0] pprot = '0;
  logic              pready;
  logic [      31:0] prdata;
  logic              pslverr;

  int                errors = 0;
  int                transfers = 0;
  bit                aborted = 1'b0;  // the last access was cut short by reset
  bit                last_err = 1'b0;
  logic [      31:0] last_data = '0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 10) $display("FAIL: apb at %0t: %s", $time, text);
  endfunction

  // TRANSFER
  // The bus is driven at the falling edge and sampled at the rising edge.
  // A call made at a rising edge makes the cycle that starts there the setup
  // phase, and the task returns at the rising edge that ends the transfer,
  // so calls made back to back give back-to-back transfers. Verilator can
  // commit two nonblocking writes of one variable in one time step out of
  // order, so the bus is never written that way.
  bit in_transfer = 1'b0;

  task automatic access (input bit write, input logic [ADDR_W-1:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb);
    int cycles;

    in_transfer = 1'b1;
    aborted = 1'b0;
    @(negedge i_clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : $urandom;
    pstrb   = write ? strb : 4'b0000;
    pprot   = 3'($urandom);
    @(posedge i_clk);

    if (!i_rst_n) begin
      aborted = 1'b1;
    end else begin
      @(negedge i_clk);
      penable = 1'b1;
      cycles  = 0;
      forever begin
        @(posedge i_clk);
        cycles++;
        if (!i_rst_n) begin
          aborted = 1'b1;
          break;
        end
        if (pready) break;
        if (cycles >= TIMEOUT) begin
          fail($sformatf("no PREADY within %0d cycles, address 0x%0h", TIMEOUT, addr));
          break;
        end
      end
      if (!aborted && cycles != WAIT_STATES + 1)
        fail(
            $sformatf(
            "PREADY in access cycle %0d, expected %0d, address 0x%0h", cycles, WAIT_STATES + 1, addr
            ));
    end

    last_data = prdata;
    last_err  = pslverr;
    if (!aborted) transfers++;
    in_transfer = 1'b0;
  endtask

  // The bus goes idle at the falling edge after a transfer unless another
  // one has started
  always @(negedge i_clk) begin
    if (!in_transfer) begin
      psel    = 1'b0;
      penable = 1'b0;
    end
  end

  // WRITES AND READS
  task automatic write(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF);
    access (1'b1, addr, data, strb);
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [31:0] data, output logic err);
    access (1'b0, addr, '0, '0);
    data = last_data;
    err  = last_err;
  endtask

  task automatic write_check(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                             input logic [3:0] strb = 4'hF, input bit expect_err = 1'b0);
    access (1'b1, addr, data, strb);
    if (!aborted && last_err !== expect_err)
      fail($sformatf("write 0x%0h: PSLVERR %0b, expected %0b", addr, last_err, expect_err));
  endtask

  task automatic read_check(input logic [ADDR_W-1:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = '1, input bit expect_err = 1'b0);
    access (1'b0, addr, '0, '0);
    if (aborted) return;
    if (last_err !== expect_err)
      fail($sformatf("read 0x%0h: PSLVERR %0b, expected %0b", addr, last_err, expect_err));
    else if (!expect_err && (last_data & mask) !== (expected & mask))
      fail($sformatf(
           "read 0x%0h: 0x%08h, expected 0x%08h under mask 0x%08h", addr, last_data, expected, mask
           ));
  endtask

  // Reads until the masked word matches or the read count runs out
  task automatic poll(input logic [ADDR_W-1:0] addr, input logic [31:0] mask,
                      input logic [31:0] value, input int max_reads = 100);
    for (int attempt = 0; attempt < max_reads; attempt++) begin
      access (1'b0, addr, '0, '0);
      if (aborted) return;
      if (!last_err && (last_data & mask) == (value & mask)) return;
    end
    fail($sformatf(
         "poll 0x%0h: 0x%08h after %0d reads, waiting for 0x%08h under mask 0x%08h",
         addr,
         last_data,
         max_reads,
         value,
         mask
         ));
  endtask

  // Keeps a request on the bus without waiting for PREADY, to check that a
  // slave in reset does not answer it
  task automatic hold_request(input logic [ADDR_W-1:0] addr, input int cycles);
    in_transfer = 1'b1;
    @(negedge i_clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = addr;
    pstrb   = 4'b0000;
    @(negedge i_clk);
    penable = 1'b1;
    repeat (cycles - 1) @(posedge i_clk);
    in_transfer = 1'b0;
  endtask

  // RESET
  // The slave must not complete a transfer while its logic is in reset. The
  // cycles before the first reset edge are skipped, as no synchronous reset
  // has acted yet.
  bit reset_seen = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n && reset_seen && pready === 1'b1) fail("PREADY high during reset");
    if (!i_rst_n) reset_seen = 1'b1;
  end

endinterface
