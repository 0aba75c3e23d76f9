module acg_ibc_fifo2 #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push_first,
    input  logic [  WIDTH-1:0] i_first,
    input  logic               i_push_second,
    input  logic [  WIDTH-1:0] i_second,
    output logic               o_valid,
    output logic [  WIDTH-1:0] o_data,
    input  logic               i_pop,
    output logic [COUNT_W-1:0] o_count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [DEPTH-1:0][WIDTH-1:0] store_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_next;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] pushes;
  logic pop;
  logic [DEPTH-1:0] take_first;
  logic [DEPTH-1:0] take_second;

  function automatic logic [PTR_W-1:0] ptr_add(input logic [PTR_W-1:0] ptr,
                                               input logic [COUNT_W-1:0] step);
    logic [PTR_W:0] sum;
    sum = {1'b0, ptr} + (PTR_W + 1)'(step);
    return (sum >= (PTR_W + 1)'(DEPTH)) ? PTR_W'(sum - (PTR_W + 1)'(DEPTH)) : PTR_W'(sum);
  endfunction

  assign o_valid = (count_r != '0);
  assign o_data  = store_r[rd_ptr_r];
  assign o_count = count_r;
  assign pop     = o_valid && i_pop;
  assign pushes  = COUNT_W'(i_push_first) + COUNT_W'(i_push_second);
  assign wr_next = ptr_add(wr_ptr_r, COUNT_W'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      rd_ptr_r <= ptr_add(rd_ptr_r, COUNT_W'(pop));
      wr_ptr_r <= ptr_add(wr_ptr_r, pushes);
      count_r  <= count_r + pushes - COUNT_W'(pop);
    end
  end

  // storage loads only on push, each entry from one of the two inputs
  always_comb begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      take_first[entry]  = i_push_first && (wr_ptr_r == PTR_W'(entry));
      take_second[entry] = i_push_second && ((i_push_first ? wr_next : wr_ptr_r) == PTR_W'(entry));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (take_first[entry] || take_second[entry])
        store_r[entry] <= take_second[entry] ? i_second : i_first;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) + 32'(pushes) <= DEPTH + 32'(pop));
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);
  a_one_input_per_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (take_first & take_second) == '0);
  a_stable_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_pop |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
