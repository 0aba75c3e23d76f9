module acg_fv_rob_free_list #(
    parameter  int unsigned ENTRIES = 4,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic             i_clk,
    input logic             rst_n,
    input logic             pop,
    input logic             push,
    input logic [INDEX_W:0] push_data
);

  logic             valid;
  logic [INDEX_W:0] data;

  // the extra bit stands for the generation, which the list carries along
  acg_rob_free_list #(
      .ENTRIES(ENTRIES),
      .WIDTH  (INDEX_W + 1)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .o_valid    (valid),
      .o_data     (data),
      .i_pop      (pop),
      .i_push     (push),
      .i_push_data(push_data)
  );

  logic                           first_r = 1'b1;
  logic [            ENTRIES-1:0] owned_r;
  logic [$clog2(ENTRIES + 1)-1:0] owned_count;
  logic [            INDEX_W+2:0] listed;

  // entries in the list
  assign listed = (INDEX_W + 3)'(ENTRIES) - (INDEX_W + 3)'(u_dut.fresh_r) +
      (INDEX_W + 3)'(u_dut.stored_r) + (INDEX_W + 3)'(u_dut.held_r) +
      (INDEX_W + 3)'(u_dut.read_pending_r);

  // the reorder unit takes only a tag on offer and returns only a tag it owns
  always_comb begin
    if (first_r) assume (!rst_n);
    if (pop) assume (valid);
    if (push) assume (owned_r[push_data[INDEX_W-1:0]]);
  end

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!rst_n) begin
      owned_r <= '0;
    end else begin
      if (pop) owned_r[data[INDEX_W-1:0]] <= 1'b1;
      if (push) owned_r[push_data[INDEX_W-1:0]] <= 1'b0;
    end
  end

  always_comb begin
    owned_count = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      owned_count = owned_count + $bits(owned_count)'(owned_r[entry]);
    end
  end

  // a tag on offer is never owned, and every tag is either owned or in the list
  always_comb begin
    if (!first_r && rst_n) begin
      if (valid) assert (!owned_r[data[INDEX_W-1:0]]);
      assert (32'(listed) == ENTRIES - 32'(owned_count));
    end
  end

endmodule
