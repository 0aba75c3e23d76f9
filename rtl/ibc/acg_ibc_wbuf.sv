module acg_ibc_wbuf
  import acg_pkg::*;
  import acg_ibc_pkg::*;
#(
    parameter int unsigned BANKS = 2
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic   [        BANKS-1:0]             i_push_first,
    input  stage_t [        BANKS-1:0]             i_first,
    input  logic   [        BANKS-1:0]             i_push_second,
    input  stage_t [        BANKS-1:0]             i_second,
    output logic   [        BANKS-1:0]             o_read_free,
    input  logic   [        BANKS-1:0]             i_read,
    input  logic   [IBC_GRANULE_W-1:0]             i_read_granule,
    output logic   [        BANKS-1:0][BANK_W-1:0] o_read_data
);

  localparam int unsigned STAGE_DEPTH = 3;
  localparam int unsigned BANK_DEPTH = 256;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);

  logic   [BANKS-1:0] stage_valid;
  stage_t [BANKS-1:0] stage_head;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [$clog2(STAGE_DEPTH+1)-1:0] stage_count;

    // one txn writes each word once, at its last slot, and one txn starts per beat, so three
    // entries absorb the two words that a beat can finish in one bank
    acg_ibc_fifo2 #(
        .WIDTH($bits(stage_t)),
        .DEPTH(STAGE_DEPTH)
    ) u_stage (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_push_first (i_push_first[bank]),
        .i_first      (i_first[bank]),
        .i_push_second(i_push_second[bank]),
        .i_second     (i_second[bank]),
        .o_valid      (stage_valid[bank]),
        .o_data       (stage_head[bank]),
        .i_pop        (1'b1),
        .o_count      (stage_count)
    );

    // staged writes own the port, and a read waits until the stage is empty
    assign o_read_free[bank] = !stage_valid[bank];

    // the macro tiling takes an 8-bit address, so the bank is 256 deep and its upper half unused
    acg_ram_sp #(
        .DEPTH (BANK_DEPTH),
        .WIDTH (BANK_W),
        .GROUPS(BANK_GROUPS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (stage_valid[bank] || i_read[bank]),
        .i_we   (stage_valid[bank]),
        .i_wmask(stage_head[bank].groups),
        .i_addr (BANK_ADDR_W'(stage_valid[bank] ? stage_head[bank].granule : i_read_granule)),
        .i_wdata(stage_head[bank].data),
        .o_rdata(o_read_data[bank])
    );

`ifndef SYNTHESIS
    a_stage_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(stage_count) <= STAGE_DEPTH);
`endif
  end

`ifndef SYNTHESIS
  a_read_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_read & ~o_read_free) == '0);
`endif

endmodule
