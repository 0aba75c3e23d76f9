module acg_rob_free_list #(
    parameter  int unsigned ENTRIES = 512,
    parameter  int unsigned WIDTH   = 12,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    input  logic             i_pop,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_push_data
);

  // fresh indices come from a counter after reset, so the RAM is only read where it was written
  logic [INDEX_W:0] fresh_r;
  logic [INDEX_W:0] fresh_nxt;
  logic fresh_left;
  logic [INDEX_W-1:0] wr_ptr_r;
  logic [INDEX_W-1:0] rd_ptr_r;
  logic [INDEX_W:0] stored_r;
  logic [INDEX_W:0] stored_nxt;
  logic read_pending_r;
  logic [1:0] held_r;
  logic [1:0] held_nxt;
  logic [1:0] held_after_pop;
  logic [WIDTH-1:0] head_r;
  logic [WIDTH-1:0] head_nxt;
  logic [WIDTH-1:0] spare_r;
  logic [WIDTH-1:0] spare_nxt;
  logic [WIDTH-1:0] ram_rdata;
  logic fill;
  logic [WIDTH-1:0] fill_data;
  logic read_issue;

  assign fresh_left     = (fresh_r != (INDEX_W + 1)'(ENTRIES));
  assign o_valid        = (held_r != 2'd0);
  assign o_data         = head_r;
  assign held_after_pop = held_r - 2'(i_pop);

  // refill
  always_comb begin
    fill      = 1'b0;
    fill_data = ram_rdata;
    fresh_nxt = fresh_r;
    if (read_pending_r) begin
      fill = 1'b1;
    end else if (fresh_left && held_after_pop != 2'd2) begin
      fill      = 1'b1;
      fill_data = WIDTH'(fresh_r[INDEX_W-1:0]);
      fresh_nxt = fresh_r + 1'b1;
    end
    read_issue = !fresh_left && (stored_r != '0) && ((held_after_pop + 2'(fill)) < 2'd2);
  end

  always_comb begin
    head_nxt  = head_r;
    spare_nxt = spare_r;
    held_nxt  = held_after_pop + 2'(fill);
    if (i_pop) head_nxt = spare_r;
    if (fill) begin
      if (held_after_pop == 2'd0) head_nxt = fill_data;
      else spare_nxt = fill_data;
    end
    stored_nxt = stored_r + (INDEX_W + 1)'(i_push) - (INDEX_W + 1)'(read_issue);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r        <= '0;
      wr_ptr_r       <= '0;
      rd_ptr_r       <= '0;
      stored_r       <= '0;
      read_pending_r <= 1'b0;
      held_r         <= 2'd0;
    end else begin
      fresh_r <= fresh_nxt;
      if (i_push) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (read_issue) rd_ptr_r <= rd_ptr_r + 1'b1;
      stored_r       <= stored_nxt;
      read_pending_r <= read_issue;
      held_r         <= held_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    head_r  <= head_nxt;
    spare_r <= spare_nxt;
  end

  acg_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ren  (read_issue),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_rdata),
      .i_wen  (i_push),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_push_data)
  );

`ifndef SYNTHESIS
  logic [INDEX_W+2:0] total;
  assign total = (INDEX_W + 3)'(ENTRIES) - (INDEX_W + 3)'(fresh_r) + (INDEX_W + 3)'(stored_r) +
      (INDEX_W + 3)'(held_r) + (INDEX_W + 3)'(read_pending_r);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) total <= (INDEX_W + 3)'(ENTRIES));
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> total < (INDEX_W + 3)'(ENTRIES));

  // every entry is either owned by the user or in the list, never both
  logic [ENTRIES-1:0] owned_r;
  logic [  INDEX_W:0] owned_count_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r       <= '0;
      owned_count_r <= '0;
    end else begin
      if (i_pop) owned_r[o_data[INDEX_W-1:0]] <= 1'b1;
      if (i_push) owned_r[i_push_data[INDEX_W-1:0]] <= 1'b0;
      owned_count_r <= owned_count_r + (INDEX_W + 1)'(i_pop) - (INDEX_W + 1)'(i_push);
    end
  end
  a_offer_not_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> !owned_r[o_data[INDEX_W-1:0]]);
  a_push_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> owned_r[i_push_data[INDEX_W-1:0]]);
  a_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      total + (INDEX_W + 3)'(owned_count_r) == (INDEX_W + 3)'(ENTRIES));
`endif

endmodule
