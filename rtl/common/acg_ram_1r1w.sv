module acg_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_ren,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [WIDTH-1:0]  o_rdata,
    input  logic              i_wen,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [WIDTH-1:0]  i_wdata
);

`ifdef ACG_MACROS
  // fakeregfile_128x64 tiles: one column per 64 bits, one row per 128 words
  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned MADDR_W = 7;

  logic [ROWS-1:0][COLS*MACRO_W-1:0] row_rdata;
  logic [COLS*MACRO_W-1:0] wdata_pad;
  logic [ROW_W-1:0] rrow;
  logic [ROW_W-1:0] wrow;
  logic [ROW_W-1:0] rrow_r;
  logic [MADDR_W-1:0] raddr_low;
  logic [MADDR_W-1:0] waddr_low;

  assign wdata_pad = (COLS * MACRO_W)'(i_wdata);
  assign rrow = (ROWS > 1) ? ROW_W'(i_raddr >> MADDR_W) : '0;
  assign wrow = (ROWS > 1) ? ROW_W'(i_waddr >> MADDR_W) : '0;
  assign raddr_low = MADDR_W'(i_raddr);
  assign waddr_low = MADDR_W'(i_waddr);

  always_ff @(posedge i_clk) begin
    if (i_ren) rrow_r <= rrow;
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
      fakeregfile_128x64 u_macro (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (i_ren && (rrow == ROW_W'(row))),
          .raddr_in (raddr_low),
          .rdata_out(row_rdata[row][col*MACRO_W+:MACRO_W]),
          .wen_in   (i_wen && (wrow == ROW_W'(row))),
          .waddr_in (waddr_low),
          .wdata_in (wdata_pad[col*MACRO_W+:MACRO_W]),
          .wmask_in ({MACRO_W{1'b1}})
      );
    end
  end

  assign o_rdata = row_rdata[rrow_r][WIDTH-1:0];
`else
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // a read of the address being written returns the old word
  always_ff @(posedge i_clk) begin
    if (i_ren) rdata_r <= mem_r[i_raddr];
    if (i_wen) mem_r[i_waddr] <= i_wdata;
  end

  assign o_rdata = rdata_r;
`endif

`ifndef SYNTHESIS
  // the wrapper has no reset, so range checks start after the first edge, once the user's
  // control state has been reset
  logic checks_on = 1'b0;
  always_ff @(posedge i_clk) checks_on <= 1'b1;
  a_raddr_range :
  assert property (@(posedge i_clk) disable iff (!checks_on) i_ren |-> 32'(i_raddr) < DEPTH);
  a_waddr_range :
  assert property (@(posedge i_clk) disable iff (!checks_on) i_wen |-> 32'(i_waddr) < DEPTH);
`endif

endmodule
