module acg_fv_rob_ready_queue #(
    parameter  int unsigned DEPTH   = 8,
    parameter  int unsigned PORTS   = 4,
    parameter  int unsigned WIDTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                        i_clk,
    input logic                        rst_n,
    input logic [PORTS-1:0]            push,
    input logic [PORTS-1:0][WIDTH-1:0] push_data,
    input logic                        pop
);

  logic             valid;
  logic [WIDTH-1:0] data;

  acg_rob_ready_queue #(
      .DEPTH(DEPTH),
      .PORTS(PORTS),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_push     (push),
      .i_push_data(push_data),
      .o_valid    (valid),
      .o_data     (data),
      .i_pop      (pop)
  );

  // Each entry carries its arrival number, ports in order within a cycle. The queue never
  // looks at the data, so matching numbers at the output show that nothing is lost,
  // repeated or reordered.
  logic             first_r = 1'b1;
  logic [WIDTH-1:0] arrived_r;
  logic [WIDTH-1:0] left_r;
  logic [WIDTH-1:0] rank           [PORTS+1];
  logic [WIDTH-1:0] held;

  assign held = arrived_r - left_r;

  always_comb begin
    rank[0] = arrived_r;
    for (int unsigned port = 0; port < PORTS; port++) begin
      rank[port+1] = rank[port] + WIDTH'(push[port]);
    end
  end

  always_comb begin
    if (first_r) assume (!rst_n);
    if (pop) assume (valid);
    assume (32'(held) + 32'(rank[PORTS] - arrived_r) <= DEPTH + 32'(pop));
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (push[port]) assume (push_data[port] == rank[port]);
    end
  end

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!rst_n) begin
      arrived_r <= '0;
      left_r    <= '0;
    end else begin
      arrived_r <= rank[PORTS];
      if (pop) left_r <= left_r + 1'b1;
    end
  end

  always_comb begin
    if (!first_r && rst_n) begin
      assert (valid == ((held != '0) || push[0]));
      if (valid) assert (data == left_r);
      assert (32'(held) <= DEPTH);
      assert (32'(u_dut.count_r) == 32'(held));
    end
  end

  // stored entries in arrival order, lane by lane, for induction
  localparam int unsigned LANE_W = $clog2(PORTS);
  logic [$clog2(DEPTH)-1:0] slot;

  always_comb begin
    slot = '0;
    if (!first_r) begin
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        if (entry < 32'(u_dut.count_r)) begin
          slot = $clog2(DEPTH)'(u_dut.rd_ptr_r + entry);
          assert (u_dut.store_r[LANE_W'(slot)][slot[$clog2(DEPTH)-1:LANE_W]] ==
                  left_r + WIDTH'(entry));
        end
      end
      assert (u_dut.wr_ptr_r == $clog2(DEPTH)'(u_dut.rd_ptr_r + u_dut.count_r));
    end
  end

endmodule
