module acg_ibc_rsp_wlist
  import acg_pkg::*;
  import acg_ibc_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [SRC_W-1:0] i_push_src,
    input  logic [IRT_W-1:0] i_push_idx,
    input  logic             i_pop,
    input  logic [SRC_W-1:0] i_pop_src,
    output logic [IRT_W-1:0] o_head
);

  localparam int unsigned LIST_COUNT_W = $clog2(IBC_IRT_ENTRIES + 1);

  // one list per source, linked through the issued-request index
  logic [NUM_SOURCES-1:0][IRT_W-1:0] head_r;
  logic [NUM_SOURCES-1:0][IRT_W-1:0] tail_r;
  logic [NUM_SOURCES-1:0][LIST_COUNT_W-1:0] count_r;
  logic [IBC_IRT_ENTRIES-1:0][IRT_W-1:0] next_r;

  assign o_head = head_r[i_pop_src];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      logic [LIST_COUNT_W-1:0] pop_count;
      if (i_pop) begin
        head_r[i_pop_src] <= next_r[head_r[i_pop_src]];
      end
      if (i_push) begin
        tail_r[i_push_src] <= i_push_idx;
        pop_count = count_r[i_push_src] - LIST_COUNT_W'(i_pop && i_pop_src == i_push_src);
        if (pop_count == '0) head_r[i_push_src] <= i_push_idx;
      end
      for (int unsigned src = 0; src < NUM_SOURCES; src++) begin
        logic up;
        logic down;
        up   = i_push && (i_push_src == SRC_W'(src));
        down = i_pop && (i_pop_src == SRC_W'(src));
        if (up && !down) count_r[src] <= count_r[src] + 1'b1;
        else if (down && !up) count_r[src] <= count_r[src] - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push && count_r[i_push_src] != '0) next_r[tail_r[i_push_src]] <= i_push_idx;
  end

`ifndef SYNTHESIS
  a_pop_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> count_r[i_pop_src] != '0);
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> 32'(count_r[i_push_src]) < IBC_IRT_ENTRIES);
`endif

endmodule
