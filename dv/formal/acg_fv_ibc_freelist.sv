module acg_fv_ibc_freelist #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned STORE   = 0,
    localparam int unsigned IDX_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             rst_n,
    input logic             alloc,
    input logic             release_entry,
    input logic [IDX_W-1:0] release_idx
);

  logic               valid;
  logic [  IDX_W-1:0] idx;
  logic [COUNT_W-1:0] used;

  acg_ibc_freelist #(
      .DEPTH        (DEPTH),
      .FLOP_BITS_MAX(STORE == 0 ? 4096 : 0)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .o_valid      (valid),
      .o_idx        (idx),
      .i_alloc      (alloc),
      .i_release    (release_entry),
      .i_release_idx(release_idx),
      .o_used       (used)
  );

  logic               first_r = 1'b1;
  logic [  DEPTH-1:0] owned_r;
  logic [COUNT_W-1:0] owned_count;

  // the completer takes only an entry on offer and releases only an entry it owns
  always_comb begin
    if (first_r) assume (!rst_n);
    if (alloc) assume (valid);
    if (release_entry) assume (owned_r[release_idx]);
  end

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!rst_n) begin
      owned_r <= '0;
    end else begin
      if (alloc) owned_r[idx] <= 1'b1;
      if (release_entry) owned_r[release_idx] <= 1'b0;
    end
  end

  always_comb begin
    owned_count = '0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      owned_count = owned_count + COUNT_W'(owned_r[entry]);
    end
  end

  // an entry on offer is never owned, and the used count is the number owned
  always_comb begin
    if (!first_r && rst_n) begin
      if (valid) assert (!owned_r[idx]);
      assert (used == owned_count);
      assert (32'(u_dut.pf_count) + 32'(u_dut.fetch_r) + 32'(u_dut.stored_r) + DEPTH -
              32'(u_dut.fresh_r) == DEPTH - 32'(owned_count));
    end
  end

endmodule
