module acg_txp_store
  import acg_pkg::*;
#(
    localparam int unsigned NUM_VC  = 2,
    localparam int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned BODY_W  = (BLOCK_CHUNKS + MASK_SLOTS) * SLOT_W
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_flush,
    // producers
    input  logic     [NUM_VC-1:0]              i_valid,
    output logic     [NUM_VC-1:0]              o_ready,
    input  txn_t     [NUM_VC-1:0]              i_txn,
    // packer
    output logic     [NUM_VC-1:0]              o_head_valid,
    output txn_hdr_t [NUM_VC-1:0]              o_head,
    output logic     [NUM_VC-1:0]              o_head_ready,
    output logic     [NUM_VC-1:0][ BODY_W-1:0] o_head_body,
    input  logic     [NUM_VC-1:0]              i_pop,
    output logic     [NUM_VC-1:0][COUNT_W-1:0] o_count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned RAM_DEPTH = NUM_VC * DEPTH;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);

  typedef logic [BODY_W-1:0] body_t;

  // headers, one queue per channel
  txn_hdr_t [    NUM_VC-1:0][  DEPTH-1:0] hdr_r;
  logic     [    NUM_VC-1:0][  PTR_W-1:0] hdr_head_r;
  logic     [    NUM_VC-1:0][  PTR_W-1:0] hdr_tail_r;
  logic     [    NUM_VC-1:0][COUNT_W-1:0] count_r;
  logic     [    NUM_VC-1:0][COUNT_W-1:0] count_nxt;
  logic     [    NUM_VC-1:0]              ready_r;
  logic     [    NUM_VC-1:0]              push;
  logic     [    NUM_VC-1:0]              passed;
  logic     [    NUM_VC-1:0]              hdr_write;

  // bodies: the oldest waiting one in a front register, the rest in the ram
  body_t    [    NUM_VC-1:0]              front_r;
  logic     [    NUM_VC-1:0]              front_valid_r;
  logic     [    NUM_VC-1:0]              front_ram_r;
  logic     [    NUM_VC-1:0]              front_valid_nxt;
  logic     [    NUM_VC-1:0]              front_ram_nxt;
  logic     [    NUM_VC-1:0][  PTR_W-1:0] ring_head_r;
  logic     [    NUM_VC-1:0][  PTR_W-1:0] ring_tail_r;
  logic     [    NUM_VC-1:0][COUNT_W-1:0] ring_count_r;
  logic     [    NUM_VC-1:0][COUNT_W-1:0] ring_count_nxt;
  logic     [    NUM_VC-1:0]              push_body;
  logic     [    NUM_VC-1:0]              consume;
  logic     [    NUM_VC-1:0]              front_stays;
  logic     [    NUM_VC-1:0]              need_read;
  logic     [    NUM_VC-1:0]              grant;
  logic     [    NUM_VC-1:0]              to_front;
  logic     [    NUM_VC-1:0]              to_ring;
  logic     [    NUM_VC-1:0]              ring_bound;
  logic                                   read_turn_r;
  logic                                   write_turn_r;

  logic                                   ram_ren;
  logic     [RAM_ADDR_W-1:0]              ram_raddr;
  body_t                                  ram_rdata;
  logic                                   ram_wen;
  logic     [RAM_ADDR_W-1:0]              ram_waddr;
  body_t                                  ram_wdata;

  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // An empty queue passes the pushed transaction straight to the packer, so a transaction
  // can leave in the beat after its push.
  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_head
    assign push[vc] = i_valid[vc] && o_ready[vc];
    assign passed[vc] = (count_r[vc] == '0);
    assign o_head_valid[vc] = !passed[vc] || push[vc];
    assign o_head[vc] = passed[vc] ? i_txn[vc].hdr : hdr_r[vc][hdr_head_r[vc]];
    assign o_head_ready[vc] = !o_head[vc].has_data || passed[vc] || front_valid_r[vc] ||
        front_ram_r[vc];
    assign o_head_body[vc] = passed[vc] ? body_t'(i_txn[vc][$bits(
        txn_t
    )-1:SLOT_W]) : (front_ram_r[vc] ? ram_rdata : front_r[vc]);
    assign o_ready[vc] = ready_r[vc] && !i_flush;
    assign o_count[vc] = count_r[vc];

    assign hdr_write[vc] = push[vc] && !(passed[vc] && i_pop[vc]);
    assign count_nxt[vc] = i_flush ? '0 : count_r[vc] + COUNT_W'(push[vc]) - COUNT_W'(i_pop[vc]);

    // body routing
    assign push_body[vc] = hdr_write[vc] && i_txn[vc].hdr.has_data;
    assign consume[vc] = i_pop[vc] && !passed[vc] && o_head[vc].has_data;
    assign front_stays[vc] = (front_valid_r[vc] || front_ram_r[vc]) && !consume[vc];
    assign need_read[vc] = !front_stays[vc] && (ring_count_r[vc] != '0);
    assign to_front[vc] = push_body[vc] && !front_stays[vc] && (ring_count_r[vc] == '0);
    assign to_ring[vc] = push_body[vc] && !to_front[vc];
  end

  // one ram read and one ram write per cycle, taken in turn when both channels ask
  assign grant[0] = need_read[0] && (!need_read[1] || !read_turn_r);
  assign grant[1] = need_read[1] && (!need_read[0] || read_turn_r);

  always_comb begin
    for (int unsigned vc = 0; vc < NUM_VC; vc++) begin
      front_valid_nxt[vc] = front_stays[vc] || to_front[vc];
      front_ram_nxt[vc]   = !front_stays[vc] && grant[vc];
      if (front_ram_nxt[vc]) front_valid_nxt[vc] = 1'b0;
      ring_count_nxt[vc] = ring_count_r[vc] - COUNT_W'(grant[vc]) + COUNT_W'(to_ring[vc]);
      ring_bound[vc]     = front_valid_nxt[vc] || front_ram_nxt[vc] || (ring_count_nxt[vc] != '0);
      if (i_flush) begin
        front_valid_nxt[vc] = 1'b0;
        front_ram_nxt[vc]   = 1'b0;
        ring_count_nxt[vc]  = '0;
        ring_bound[vc]      = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r       <= '0;
      ready_r       <= '0;
      hdr_head_r    <= '0;
      hdr_tail_r    <= '0;
      front_valid_r <= '0;
      front_ram_r   <= '0;
      ring_head_r   <= '0;
      ring_tail_r   <= '0;
      ring_count_r  <= '0;
      read_turn_r   <= 1'b0;
      write_turn_r  <= 1'b0;
    end else begin
      count_r       <= count_nxt;
      front_valid_r <= front_valid_nxt;
      front_ram_r   <= front_ram_nxt;
      ring_count_r  <= ring_count_nxt;
      if (need_read == '1) read_turn_r <= !read_turn_r;
      write_turn_r <= !write_turn_r;
      for (int unsigned vc = 0; vc < NUM_VC; vc++) begin
        // a push that may go to the ram waits for its turn while the other channel's may too
        ready_r[vc] <= (count_nxt[vc] < COUNT_W'(DEPTH)) &&
            (!ring_bound[vc] || !ring_bound[1-vc] || (write_turn_r == 1'(vc)));
        if (i_flush) begin
          hdr_head_r[vc]  <= '0;
          hdr_tail_r[vc]  <= '0;
          ring_head_r[vc] <= '0;
          ring_tail_r[vc] <= '0;
        end else begin
          if (hdr_write[vc]) hdr_tail_r[vc] <= ptr_inc(hdr_tail_r[vc]);
          if (i_pop[vc] && !passed[vc]) hdr_head_r[vc] <= ptr_inc(hdr_head_r[vc]);
          if (to_ring[vc]) ring_tail_r[vc] <= ptr_inc(ring_tail_r[vc]);
          if (grant[vc]) ring_head_r[vc] <= ptr_inc(ring_head_r[vc]);
        end
      end
    end
  end

  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_data
    always_ff @(posedge i_clk) begin
      if (hdr_write[vc]) hdr_r[vc][hdr_tail_r[vc]] <= i_txn[vc].hdr;
    end

    always_ff @(posedge i_clk) begin
      if (front_stays[vc] && front_ram_r[vc]) begin
        front_r[vc] <= ram_rdata;
      end else if (to_front[vc]) begin
        front_r[vc] <= body_t'(i_txn[vc][$bits(txn_t)-1:SLOT_W]);
      end
    end
  end

  // waiting bodies, one region per channel
  assign ram_ren = (grant != '0);
  assign ram_raddr = grant[1] ? {1'b1, ring_head_r[1]} : {1'b0, ring_head_r[0]};
  assign ram_wen = (to_ring != '0);
  assign ram_waddr = to_ring[1] ? {1'b1, ring_tail_r[1]} : {1'b0, ring_tail_r[0]};
  assign ram_wdata = to_ring[1] ? body_t'(i_txn[1][$bits(
      txn_t
  )-1:SLOT_W]) : body_t'(i_txn[0][$bits(
      txn_t
  )-1:SLOT_W]);

  acg_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(BODY_W)
  ) u_body_ram (
      .i_clk  (i_clk),
      .i_ren  (ram_ren),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata),
      .i_wen  (ram_wen),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata)
  );

`ifndef SYNTHESIS
  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_check
    a_pop_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_pop[vc] |-> o_head_valid[vc] && o_head_ready[vc]);
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[vc] <= COUNT_W'(DEPTH));
    a_no_push_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (count_r[vc] == COUNT_W'(DEPTH)) |-> !push[vc]);
    a_ring_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_count_r[vc] <= count_r[vc]);
    a_empty_has_no_body :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        passed[vc] |-> !front_valid_r[vc] && !front_ram_r[vc] && (ring_count_r[vc] == '0));
    a_front_one_place :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(front_valid_r[vc] && front_ram_r[vc]));
    a_head_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !passed[vc] && !i_pop[vc] && !i_flush |=> !passed[vc] && $stable(
        o_head[vc]
    ));
  end
  a_one_ram_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(to_ring));
  a_one_ram_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  a_one_ram_front :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(front_ram_r));
`endif

endmodule
