// The platform's Verilog for these macros is an empty box, so the netlist is simulated with
// these models. They follow the behaviour of the RAM wrappers: data appears on the edge after
// a read, is held until the next read, and a read of the word being written returns the old word.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off MULTITOP */

module fakeram_256x128 (
    input              clk,
    input              ce_in,
    input              we_in,
    input      [  7:0] addr_in,
    input      [127:0] wd_in,
    output reg [127:0] rd_out
);

  reg [127:0] mem[0:255];

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end

endmodule

module fakeregfile_128x64 (
    input             rclk,
    input             wclk,
    input             ren_in,
    input      [ 6:0] raddr_in,
    output reg [63:0] rdata_out,
    input             wen_in,
    input      [ 6:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in
);

  reg [63:0] mem[0:127];

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule

/* verilator lint_on MULTITOP */
/* verilator lint_on DECLFILENAME */
