// Black box of the ASAP7 fakeram7_128x64 single-port SRAM for synthesis.
// The body is empty on purpose, so every port is left unread or undriven.
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
`pragma diagnostic ignore="-Wundriven-port"
// verilog_format: on
(* blackbox *)
module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);
endmodule
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on UNDRIVEN
