module acg_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [WIDTH-1:0]   i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [WIDTH-1:0]   o_data,
    output logic [COUNT_W-1:0] o_count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [DEPTH-1:0][WIDTH-1:0] store_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic push;
  logic pop;

  assign o_ready = (count_r != COUNT_W'(DEPTH));
  assign o_valid = (count_r != '0);
  assign o_data = store_r[rd_ptr_r];
  assign o_count = count_r;
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    rd_ptr_nxt = pop ? ptr_inc(rd_ptr_r) : rd_ptr_r;
    wr_ptr_nxt = push ? ptr_inc(wr_ptr_r) : wr_ptr_r;
    count_nxt = count_r + COUNT_W'(push) - COUNT_W'(pop);
    if (i_flush) begin
      rd_ptr_nxt = '0;
      wr_ptr_nxt = '0;
      count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r <= '0;
    end else begin
      rd_ptr_r <= rd_ptr_nxt;
      wr_ptr_r <= wr_ptr_nxt;
      count_r <= count_nxt;
    end
  end

  // storage loads only on push
  always_ff @(posedge i_clk) begin
    if (push) store_r[wr_ptr_r] <= i_data;
  end

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !o_ready |-> !push);
  a_stable_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready && !i_flush |=> o_valid && $stable(o_data));
`endif

endmodule
