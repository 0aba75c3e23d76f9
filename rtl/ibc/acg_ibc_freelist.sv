module acg_ibc_freelist #(
    parameter  int unsigned DEPTH   = 128,
    localparam int unsigned IDX_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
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

  // fresh indices come from a counter after reset, recycled ones from a fifo
  logic [DEPTH-1:0][IDX_W-1:0] store_r;
  logic [COUNT_W-1:0] fresh_r;
  logic [COUNT_W-1:0] fresh_nxt;
  logic [IDX_W-1:0] rd_ptr_r;
  logic [IDX_W-1:0] rd_ptr_nxt;
  logic [IDX_W-1:0] wr_ptr_r;
  logic [IDX_W-1:0] wr_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] used_r;
  logic [COUNT_W-1:0] used_nxt;
  logic fresh_left;
  logic take_recycled;

  assign fresh_left    = (fresh_r != COUNT_W'(DEPTH));
  assign o_valid       = fresh_left || (count_r != '0);
  assign o_idx         = fresh_left ? IDX_W'(fresh_r) : store_r[rd_ptr_r];
  assign o_used        = used_r;
  assign take_recycled = i_alloc && !fresh_left;

  always_comb begin
    fresh_nxt  = fresh_r + COUNT_W'(i_alloc && fresh_left);
    rd_ptr_nxt = rd_ptr_r + IDX_W'(take_recycled);
    wr_ptr_nxt = wr_ptr_r + IDX_W'(i_release);
    count_nxt  = count_r + COUNT_W'(i_release) - COUNT_W'(take_recycled);
    used_nxt   = used_r + COUNT_W'(i_alloc) - COUNT_W'(i_release);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r  <= '0;
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
      used_r   <= '0;
    end else begin
      fresh_r  <= fresh_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      wr_ptr_r <= wr_ptr_nxt;
      count_r  <= count_nxt;
      used_r   <= used_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_release) store_r[wr_ptr_r] <= i_release_idx;
  end

`ifndef SYNTHESIS
  a_alloc_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_valid);
  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> used_r != '0);
  a_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= COUNT_W'(DEPTH));
  a_count_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(used_r) + 32'(count_r) + DEPTH - 32'(fresh_r) == DEPTH);
`endif

endmodule
