module acg_fv_txp_credit #(
    parameter int unsigned POOLS = 2,
    parameter int unsigned WIDTH = 4
) (
    input logic                        i_clk,
    input logic                        rst_n,
    input logic                        clear,
    input logic                        init,
    input logic [POOLS-1:0][WIDTH-1:0] grant,
    input logic                        update,
    input logic [POOLS-1:0][WIDTH-1:0] cum,
    input logic [POOLS-1:0]            take,
    input logic [POOLS-1:0]            release_entry
);

  logic [POOLS-1:0] avail;

  logic             first_r = 1'b1;

  acg_txp_credit #(
      .POOLS(POOLS),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk   (i_clk),
      .i_rst_n (rst_n),
      .i_clear (clear),
      .i_init  (init),
      .i_grant (grant),
      .i_update(update),
      .i_cum   (cum),
      .i_take  (take),
      .o_avail (avail)
  );

  // peer receive buffer per pool: entries held, cumulative releases, last value delivered
  logic [POOLS-1:0][WIDTH-1:0] peer_grant_r;
  logic [POOLS-1:0][WIDTH-1:0] peer_held_r;
  logic [POOLS-1:0][WIDTH-1:0] peer_cum_r;
  logic [POOLS-1:0][WIDTH-1:0] delivered_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!rst_n || clear) begin
      peer_grant_r <= '0;
      peer_held_r  <= '0;
      peer_cum_r   <= '0;
      delivered_r  <= '0;
    end else if (init) begin
      peer_grant_r <= grant;
      peer_held_r  <= '0;
      peer_cum_r   <= '0;
      delivered_r  <= '0;
    end else begin
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        peer_held_r[pool] <= peer_held_r[pool] + WIDTH'(take[pool]) - WIDTH'(release_entry[pool]);
        peer_cum_r[pool]  <= peer_cum_r[pool] + WIDTH'(release_entry[pool]);
      end
      if (update) delivered_r <= cum;
    end
  end

  // environment
  always_comb begin
    if (first_r) assume (!rst_n);
    for (int unsigned pool = 0; pool < POOLS; pool++) begin
      // the packer takes only a credit it sees
      if (take[pool]) assume (avail[pool] && !init && !clear);
      // the peer frees only what it holds
      if (release_entry[pool]) assume (peer_held_r[pool] != '0);
      // returns arrive in order, may be lost, and never run ahead of the peer
      if (update) assume (cum[pool] - delivered_r[pool] <= peer_cum_r[pool] - delivered_r[pool]);
    end
    if (update) assume (!init && !clear);
  end

  // the peer never holds more than it granted
  always_comb begin
    if (!first_r) begin
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        assert (peer_held_r[pool] <= peer_grant_r[pool]);
        if (rst_n && take[pool]) assert (peer_held_r[pool] < peer_grant_r[pool]);
      end
    end
  end

  // sender count matches the peer, for induction
  always_comb begin
    if (!first_r) begin
      for (int unsigned pool = 0; pool < POOLS; pool++) begin
        assert (u_dut.seen_r[pool] == delivered_r[pool]);
        assert (u_dut.grant_r[pool] == peer_grant_r[pool]);
        assert (u_dut.avail_r[pool] == peer_grant_r[pool] - peer_held_r[pool] -
                (peer_cum_r[pool] - delivered_r[pool]));
        assert (peer_cum_r[pool] - delivered_r[pool] <= peer_grant_r[pool] - peer_held_r[pool]);
        assert (u_dut.nonzero_r[pool] == (u_dut.avail_r[pool] != '0));
      end
    end
  end

endmodule
