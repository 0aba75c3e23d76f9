// Synthesis and lint see the ASAP7 RAM macros as empty boxes with their Liberty pin names,
// because the macros' contents come from their Liberty and LEF views.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */

(* blackbox *)
module fakeram_256x128 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  7:0] addr_in,
    input  [127:0] wd_in,
    output [127:0] rd_out
);
endmodule

(* blackbox *)
module fakeregfile_128x64 (
    input         rclk,
    input         wclk,
    input         ren_in,
    input  [ 6:0] raddr_in,
    output [63:0] rdata_out,
    input         wen_in,
    input  [ 6:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);
endmodule

/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
