module acg_txp_credit
  import acg_pkg::*;
#(
    parameter int unsigned POOLS = NUM_CREDITS,
    parameter int unsigned WIDTH = CREDIT_W
) (
    // verilator lint_off UNUSEDSIGNAL
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_clear,
    input  logic                        i_init,
    input  logic [POOLS-1:0][WIDTH-1:0] i_grant,
    input  logic                        i_update,
    input  logic [POOLS-1:0][WIDTH-1:0] i_cum,
    input  logic [POOLS-1:0]            i_take,
    // verilator lint_on UNUSEDSIGNAL
    output logic [POOLS-1:0]            o_avail
);

  // Response credits are always there, and request credits come and go as bit 0 of each
  // grant, which the progress harness leaves free.
  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      o_avail[pool] = (pool == CR_RSP_HDR || pool == CR_RSP_DATA) ? 1'b1 : i_grant[pool][0];
    end
  end

endmodule
