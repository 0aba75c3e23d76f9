module acg_txp_queue
  import acg_pkg::*;
#(
    localparam int unsigned DEPTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,
    input  logic               i_valid,
    output logic               o_ready,
    input  txn_t               i_txn,
    output logic               o_head_valid,
    output txn_t               o_head,
    input  logic               i_pop,
    output logic [COUNT_W-1:0] o_count
);

  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               ready_r;
  txn_t               head_r;
  txn_t               tail_r;
  logic               push;
  logic               head_load;
  logic               tail_load;
  logic               stored;

  // an empty queue passes the pushed transaction straight to the packer
  assign o_ready      = ready_r && !i_flush;
  assign push         = i_valid && o_ready;
  assign stored       = (count_r != '0);
  assign o_head_valid = stored || push;
  assign o_head       = stored ? head_r : i_txn;
  assign o_count      = count_r;

  always_comb begin
    count_nxt = count_r + COUNT_W'(push) - COUNT_W'(i_pop);
    if (i_flush) count_nxt = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      ready_r <= 1'b0;
    end else begin
      count_r <= count_nxt;
      ready_r <= (count_nxt < COUNT_W'(DEPTH));
    end
  end

  // entry loads
  assign head_load = (count_r == COUNT_W'(0) && push && !i_pop) ||
      (count_r == COUNT_W'(1) && push && i_pop) || (count_r == COUNT_W'(2) && i_pop);
  assign tail_load = (count_r == COUNT_W'(1)) && push && !i_pop;

  always_ff @(posedge i_clk) begin
    if (head_load) head_r <= (count_r == COUNT_W'(2)) ? tail_r : i_txn;
    if (tail_load) tail_r <= i_txn;
  end

`ifndef SYNTHESIS
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r == COUNT_W'(DEPTH)) |-> !push);
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stored && !i_pop && !i_flush |=> stored && $stable(
      head_r
  ));
`endif

endmodule
