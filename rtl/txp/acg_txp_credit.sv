module acg_txp_credit
  import acg_pkg::*;
#(
    parameter int unsigned POOLS = NUM_CREDITS,
    parameter int unsigned WIDTH = CREDIT_W
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_clear,
    input  logic                        i_init,
    input  logic [POOLS-1:0][WIDTH-1:0] i_grant,
    input  logic                        i_update,
    input  logic [POOLS-1:0][WIDTH-1:0] i_cum,
    input  logic [POOLS-1:0]            i_take,
    output logic [POOLS-1:0]            o_avail
);

  logic [POOLS-1:0][WIDTH-1:0] avail_r;
  logic [POOLS-1:0][WIDTH-1:0] avail_nxt;
  logic [POOLS-1:0][WIDTH-1:0] seen_r;
  logic [POOLS-1:0][WIDTH-1:0] grant_r;
  logic [POOLS-1:0]            nonzero_r;
  logic [POOLS-1:0]            nonzero_nxt;
  logic [WIDTH-1:0]            returned;
  logic [WIDTH-1:0]            kept;
  logic [WIDTH-1:0]            kept_less;

  // Available = grant + returned - consumed, kept as one running count. The take arrives late
  // from the packer's placement, so both results are formed ahead and the take only selects.
  always_comb begin
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      returned          = i_update ? (i_cum[pool] - seen_r[pool]) : '0;
      kept              = avail_r[pool] + returned;
      kept_less         = kept - WIDTH'(1);
      avail_nxt[pool]   = i_take[pool] ? kept_less : kept;
      nonzero_nxt[pool] = i_take[pool] ? (kept_less != '0) : (kept != '0);
      if (i_init) begin
        avail_nxt[pool]   = i_grant[pool];
        nonzero_nxt[pool] = (i_grant[pool] != '0);
      end
      if (i_clear) begin
        avail_nxt[pool]   = '0;
        nonzero_nxt[pool] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avail_r   <= '0;
      seen_r    <= '0;
      grant_r   <= '0;
      nonzero_r <= '0;
    end else begin
      avail_r   <= avail_nxt;
      nonzero_r <= nonzero_nxt;
      if (i_clear || i_init) begin
        seen_r <= '0;
      end else if (i_update) begin
        seen_r <= i_cum;
      end
      if (i_clear) begin
        grant_r <= '0;
      end else if (i_init) begin
        grant_r <= i_grant;
      end
    end
  end

  assign o_avail = nonzero_r;

`ifndef SYNTHESIS
  for (genvar pool = 0; pool < POOLS; pool++) begin : g_check
    a_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take[pool] |-> avail_r[pool] != '0);
    a_within_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) avail_r[pool] <= grant_r[pool]);
    a_take_not_init :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take[pool] |-> !i_init && !i_clear);
    a_return_within_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_update && !i_init && !i_clear |->
        32'(avail_r[pool]) + 32'(WIDTH'(i_cum[pool] - seen_r[pool])) <= 32'(grant_r[pool]));
    a_init_to_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_init && !i_clear |=> avail_r[pool] == $past(
        i_grant[pool]
    ));
  end
`endif

`ifdef FORMAL
  for (genvar pool = 0; pool < POOLS; pool++) begin : g_formal
    f_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_take[pool] || avail_r[pool] != '0);
    f_within_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) avail_r[pool] <= grant_r[pool]);
    f_return_within_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_update || i_init || i_clear ||
        32'(avail_r[pool]) + 32'(WIDTH'(i_cum[pool] - seen_r[pool])) <= 32'(grant_r[pool]));
  end
`endif

endmodule
