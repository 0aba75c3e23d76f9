module acg_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 128,
    parameter int unsigned GROUPS = 1,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [GROUPS-1:0] i_wmask,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [WIDTH-1:0]  i_wdata,
    output logic [WIDTH-1:0]  o_rdata
);

  localparam int unsigned GROUP_W = WIDTH / GROUPS;

`ifdef ACG_MACROS
  // fakeram_256x128 tiles: one column per 128 bits, one row per 256 words
  localparam int unsigned MACRO_W = 128;
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [ROWS-1:0][COLS*MACRO_W-1:0] row_rdata;
  logic [COLS*MACRO_W-1:0] wdata_pad;
  logic [ROW_W-1:0] row_sel;
  logic [ROW_W-1:0] row_sel_r;

  assign wdata_pad = (COLS * MACRO_W)'(i_wdata);
  assign row_sel = (ROWS > 1) ? ROW_W'(i_addr >> 8) : '0;

  always_ff @(posedge i_clk) begin
    if (i_en && !i_we) row_sel_r <= row_sel;
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
      localparam int unsigned GROUP = (col * MACRO_W) / GROUP_W;
      fakeram_256x128 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en && (row_sel == ROW_W'(row))),
          .we_in  (i_we && i_wmask[GROUP]),
          .addr_in(8'(i_addr)),
          .wd_in  (wdata_pad[col*MACRO_W+:MACRO_W]),
          .rd_out (row_rdata[row][col*MACRO_W+:MACRO_W])
      );
    end
  end

  assign o_rdata = row_rdata[row_sel_r][WIDTH-1:0];
`else
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        for (int unsigned group = 0; group < GROUPS; group++) begin
          if (i_wmask[group]) mem_r[i_addr][group*GROUP_W+:GROUP_W] <= i_wdata[group*GROUP_W+:GROUP_W];
        end
      end else begin
        rdata_r <= mem_r[i_addr];
      end
    end
  end

  assign o_rdata = rdata_r;
`endif

`ifndef SYNTHESIS
  // the wrapper has no reset, so range checks start after the first edge, once the user's
  // control state has been reset
  logic checks_on = 1'b0;
  always_ff @(posedge i_clk) checks_on <= 1'b1;
  initial begin
    assert (WIDTH % GROUPS == 0)
    else $fatal(1, "acg_ram_sp: WIDTH must divide into GROUPS");
  end
  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!checks_on) i_en |-> 32'(i_addr) < DEPTH);
`endif

endmodule
