// Black box of the ASAP7 fakeregfile_128x64 register file for synthesis.
// The body is empty on purpose, so every port is left unread or undriven.
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
`pragma diagnostic ignore="-Wundriven-port"
// verilog_format: on
(* blackbox *)
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);
endmodule
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on UNDRIVEN
