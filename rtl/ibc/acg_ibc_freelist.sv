module acg_ibc_freelist #(
    parameter  int unsigned DEPTH         = 128,
    parameter  int unsigned FLOP_BITS_MAX = 4096,
    localparam int unsigned IDX_W         = $clog2(DEPTH),
    localparam int unsigned COUNT_W       = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    output logic               o_valid,
    output logic [  IDX_W-1:0] o_idx,
    input  logic               i_alloc,
    input  logic               i_release,
    input  logic [  IDX_W-1:0] i_release_idx,
    output logic [COUNT_W-1:0] o_used
);

  localparam int unsigned PREFETCH = 2;
  localparam int unsigned PF_COUNT_W = $clog2(PREFETCH + 1);

  // fresh indices come from a counter after reset, recycled ones from a store with a registered
  // read behind a two-entry prefetch. a release goes straight into the prefetch when it has
  // room, so an index released into an empty list can be taken in the next cycle.
  logic [COUNT_W-1:0] fresh_r;
  logic [COUNT_W-1:0] used_r;
  logic [COUNT_W-1:0] stored_r;
  logic [IDX_W-1:0] rd_ptr_r;
  logic [IDX_W-1:0] wr_ptr_r;
  logic fetch_r;
  logic fresh_left;
  logic take_recycled;
  logic [PF_COUNT_W:0] kept;
  logic bypass;
  logic spill;
  logic fetch;
  logic [IDX_W-1:0] fetch_data;
  logic pf_valid;
  logic [IDX_W-1:0] pf_head;
  logic [PF_COUNT_W-1:0] pf_count;

  assign fresh_left = (fresh_r != COUNT_W'(DEPTH));
  assign o_valid = fresh_left || pf_valid;
  assign o_idx = fresh_left ? IDX_W'(fresh_r) : pf_head;
  assign o_used = used_r;
  assign take_recycled = i_alloc && !fresh_left;

  // prefetch entries left after this cycle's take, with the read that lands now
  assign kept = (PF_COUNT_W + 1)'(pf_count) + (PF_COUNT_W + 1)'(fetch_r) -
      (PF_COUNT_W + 1)'(take_recycled);
  // the read is decided before the release, so a late release never reaches the read port
  assign fetch = (stored_r != '0) && (kept < (PF_COUNT_W + 1)'(PREFETCH));
  assign bypass = i_release && (kept + (PF_COUNT_W + 1)'(fetch) < (PF_COUNT_W + 1)'(PREFETCH));
  assign spill = i_release && !bypass;

  acg_ibc_fifo2 #(
      .WIDTH(IDX_W),
      .DEPTH(PREFETCH)
  ) u_prefetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push_first (fetch_r),
      .i_first      (fetch_data),
      .i_push_second(bypass),
      .i_second     (i_release_idx),
      .o_valid      (pf_valid),
      .o_data       (pf_head),
      .i_pop        (take_recycled),
      .o_count      (pf_count)
  );

  // recycled store
  if (DEPTH * IDX_W > FLOP_BITS_MAX) begin : g_ram
    acg_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(IDX_W)
    ) u_store (
        .i_clk  (i_clk),
        .i_ren  (fetch),
        .i_raddr(rd_ptr_r),
        .o_rdata(fetch_data),
        .i_wen  (spill),
        .i_waddr(wr_ptr_r),
        .i_wdata(i_release_idx)
    );
  end else begin : g_flops
    logic [DEPTH-1:0][IDX_W-1:0] store_r;
    logic [IDX_W-1:0] fetch_data_r;

    always_ff @(posedge i_clk) begin
      if (fetch) fetch_data_r <= store_r[rd_ptr_r];
      if (spill) store_r[wr_ptr_r] <= i_release_idx;
    end

    assign fetch_data = fetch_data_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r  <= '0;
      used_r   <= '0;
      stored_r <= '0;
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      fetch_r  <= 1'b0;
    end else begin
      fresh_r  <= fresh_r + COUNT_W'(i_alloc && fresh_left);
      used_r   <= used_r + COUNT_W'(i_alloc) - COUNT_W'(i_release);
      stored_r <= stored_r + COUNT_W'(spill) - COUNT_W'(fetch);
      rd_ptr_r <= rd_ptr_r + IDX_W'(fetch);
      wr_ptr_r <= wr_ptr_r + IDX_W'(spill);
      fetch_r  <= fetch;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH == (1 << IDX_W))
    else $fatal(1, "acg_ibc_freelist: DEPTH must be a power of two");
  end
  a_alloc_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_valid);
  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> used_r != '0);
  a_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= COUNT_W'(DEPTH));
  a_count_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(used_r) + 32'(pf_count) + 32'(fetch_r) + 32'(stored_r) + DEPTH - 32'(fresh_r) == DEPTH);
  a_prefetch_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stored_r != '0 |-> 32'(pf_count) + 32'(fetch_r) == PREFETCH);
  a_recycled_visible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fetch_r || stored_r != '0) |-> pf_valid);
  // every entry is either owned by the completer or in the list, never both
  logic [DEPTH-1:0] owned_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= '0;
    end else begin
      if (i_alloc) owned_r[o_idx] <= 1'b1;
      if (i_release) owned_r[i_release_idx] <= 1'b0;
    end
  end
  a_offer_not_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !owned_r[o_idx]);
  a_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> owned_r[i_release_idx]);
  a_used_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(used_r) == 32'($countones(owned_r)));
  c_spill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) spill);
  c_take_from_store :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take_recycled && fetch_r && fetch);
`endif

endmodule
