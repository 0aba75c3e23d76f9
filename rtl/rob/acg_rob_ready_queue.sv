module acg_rob_ready_queue #(
    parameter  int unsigned DEPTH   = 256,
    parameter  int unsigned PORTS   = 4,
    parameter  int unsigned WIDTH   = 9,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned LANES   = PORTS,
    localparam int unsigned LANE_W  = $clog2(LANES),
    localparam int unsigned ROWS    = DEPTH / LANES,
    localparam int unsigned ROW_W   = PTR_W - LANE_W
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic [PORTS-1:0]            i_push,
    input  logic [PORTS-1:0][WIDTH-1:0] i_push_data,
    output logic                        o_valid,
    output logic [WIDTH-1:0]            o_data,
    input  logic                        i_pop
);

  // entries are interleaved over one lane per port, so the pushes of a cycle, packed from the
  // write pointer on, land in distinct lanes and each entry has a single write source
  logic [LANES-1:0][ROWS-1:0][WIDTH-1:0] store_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] pushes;
  logic [LANES-1:0] offset_written;
  logic [LANES-1:0][WIDTH-1:0] offset_data;
  logic [LANES-1:0][LANE_W-1:0] lane_offset;
  logic [LANES-1:0][PTR_W-1:0] lane_addr;
  logic [LANES-1:0] lane_write;
  logic [LANES-1:0][ROW_W-1:0] lane_row;
  logic [LANES-1:0][WIDTH-1:0] lane_data;

  // port 0 passes straight to the output when the queue is empty. it is stored all the same,
  // and a pop in that cycle moves the read pointer past it, so the pop stays out of the writes
  assign o_valid = (count_r != '0) || i_push[0];
  assign o_data  = (count_r != '0) ? store_r[LANE_W'(rd_ptr_r)][rd_ptr_r[PTR_W-1:LANE_W]] :
      i_push_data[0];

  // the pushes of a cycle fill the entries after the write pointer in port order. the
  // steering is by entry offset, so the late push bits meet only the final selects and the
  // rows come from the pointer alone
  always_comb begin
    pushes      = '0;
    offset_data = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      for (int unsigned offset = 0; offset < LANES; offset++) begin
        if (i_push[port] && (pushes == COUNT_W'(offset))) begin
          offset_data[offset] = i_push_data[port];
        end
      end
      pushes = pushes + COUNT_W'(i_push[port]);
    end
    for (int unsigned offset = 0; offset < LANES; offset++) begin
      offset_written[offset] = (pushes > COUNT_W'(offset));
    end
  end

  // lane steering
  always_comb begin
    lane_write = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_offset[lane] = LANE_W'(lane) - LANE_W'(wr_ptr_r);
      lane_addr[lane]   = wr_ptr_r + PTR_W'(lane_offset[lane]);
      lane_row[lane]    = lane_addr[lane][PTR_W-1:LANE_W];
      lane_data[lane]   = offset_data[lane_offset[lane]];
    end
    for (int unsigned offset = 0; offset < LANES; offset++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (offset_written[offset] && (lane_offset[lane] == LANE_W'(offset))) begin
          lane_write[lane] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_pop) rd_ptr_r <= rd_ptr_r + 1'b1;
      wr_ptr_r <= wr_ptr_r + PTR_W'(pushes);
      count_r  <= count_r + pushes - COUNT_W'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (lane_write[lane]) store_r[lane][lane_row[lane]] <= lane_data[lane];
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) + 32'(pushes) - 32'(i_pop) <= DEPTH);
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);
  a_lanes_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      lane_write
  ) == $countones(
      i_push
  ));
  a_shape :
  assert property (@(posedge i_clk) (DEPTH % LANES == 0) && (LANES == (1 << LANE_W)));

  // entries leave in arrival order, ports in order within a cycle
  logic [WIDTH-1:0] model_q[$];
  logic [WIDTH-1:0] model_head;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_q.delete();
    end else begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        if (i_push[port]) model_q.push_back(i_push_data[port]);
      end
      if (i_pop) void'(model_q.pop_front());
    end
  end
  logic [31:0] model_count;
  always_comb begin
    model_count = model_q.size();
    model_head  = (model_count != 0) ? model_q[0] : i_push_data[0];
  end
  a_fifo_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_data == model_head);
  a_model_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) == model_count);
`endif

endmodule
