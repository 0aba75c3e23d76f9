module acg_flop_1r1w #(
    parameter  int unsigned DEPTH  = 4,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_wen,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

  // Words are flops and the read is combinational, so the word is read in the cycle of its
  // address. A read of the address being written returns the old word.
  logic [DEPTH-1:0][WIDTH-1:0] mem_r;

  for (genvar word = 0; word < DEPTH; word++) begin : g_word
    always_ff @(posedge i_clk) begin
      if (i_wen && (i_waddr == ADDR_W'(word))) mem_r[word] <= i_wdata;
    end
  end

  assign o_rdata = mem_r[i_raddr];

`ifndef SYNTHESIS
  // the wrapper has no reset, so range checks start after the first edge, once the user's
  // control state has been reset
  logic checks_on = 1'b0;
  always_ff @(posedge i_clk) checks_on <= 1'b1;
  a_raddr_range :
  assert property (@(posedge i_clk) disable iff (!checks_on) 32'(i_raddr) < DEPTH);
  a_waddr_range :
  assert property (@(posedge i_clk) disable iff (!checks_on) i_wen |-> 32'(i_waddr) < DEPTH);
`endif

endmodule
