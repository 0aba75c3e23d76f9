module acg_csr_count #(
    parameter  int unsigned COUNT   = 1,
    parameter  int unsigned INDEX_W = 6,
    localparam int unsigned COUNT_W = 32
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [  COUNT-1:0] i_increment,
    input  logic               i_clear,
    input  logic [INDEX_W-1:0] i_clear_index,
    input  logic [INDEX_W-1:0] i_read_index,
    output logic [COUNT_W-1:0] o_read_word
);

  logic [COUNT-1:0][COUNT_W-1:0] count_r;
  logic [COUNT-1:0]              clear;

  // an event in the cycle of its clear is counted in the new run
  for (genvar index = 0; index < COUNT; index++) begin : g_counter
    assign clear[index] = i_clear && (i_clear_index == INDEX_W'(index));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) count_r[index] <= '0;
      else if (clear[index]) count_r[index] <= COUNT_W'(i_increment[index]);
      else if (i_increment[index]) count_r[index] <= count_r[index] + 1'b1;
    end
  end

  // read select
  always_comb begin
    o_read_word = '0;
    for (int unsigned index = 0; index < COUNT; index++) begin
      if (i_read_index == INDEX_W'(index)) o_read_word = count_r[index];
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (COUNT <= (1 << INDEX_W))
    else $fatal(1, "acg_csr_count: %0d counters do not fit a %0d-bit index", COUNT, INDEX_W);
  end

  for (genvar index = 0; index < COUNT; index++) begin : g_check
    a_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !clear[index] |=> count_r[index] == $past(
        count_r[index]
    ) + COUNT_W'($past(
        i_increment[index]
    )));
    a_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) clear[index] |=> count_r[index] <= 1);
  end
`endif

endmodule
