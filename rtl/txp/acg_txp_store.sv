module acg_txp_store
  import acg_pkg::*;
#(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned NUM_VC  = 2,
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
    output logic     [NUM_VC-1:0][ BODY_W-1:0] o_head_body,
    input  logic     [NUM_VC-1:0]              i_pop,
    output logic     [NUM_VC-1:0][COUNT_W-1:0] o_count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  if (DEPTH < 2) begin : g_depth_check
    $error("acg_txp_store needs a DEPTH of at least 2");
  end

  typedef logic [BODY_W-1:0] body_t;

  txn_hdr_t [NUM_VC-1:0][  DEPTH-1:0] hdr_r;
  logic     [NUM_VC-1:0][  PTR_W-1:0] head_r;
  logic     [NUM_VC-1:0][  PTR_W-1:0] tail_r;
  logic     [NUM_VC-1:0][COUNT_W-1:0] count_r;
  logic     [NUM_VC-1:0][COUNT_W-1:0] count_nxt;
  logic     [NUM_VC-1:0]              ready_r;
  logic     [NUM_VC-1:0]              push;
  logic     [NUM_VC-1:0]              passed;
  logic     [NUM_VC-1:0]              hdr_write;
  logic     [NUM_VC-1:0]              body_write;
  body_t    [NUM_VC-1:0]              push_body;
  body_t    [NUM_VC-1:0]              stored_body;

  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // An empty queue passes the pushed transaction straight to the packer, so a transaction
  // can leave in the beat after its push. The stored head is read by its registered pointer,
  // so a pop only moves the pointer.
  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_head
    assign push[vc]         = i_valid[vc] && o_ready[vc];
    assign passed[vc]       = (count_r[vc] == '0);
    assign push_body[vc]    = body_t'(i_txn[vc][$bits(txn_t)-1:SLOT_W]);
    assign o_head_valid[vc] = !passed[vc] || push[vc];
    assign o_head[vc]       = passed[vc] ? i_txn[vc].hdr : hdr_r[vc][head_r[vc]];
    assign o_head_body[vc]  = passed[vc] ? push_body[vc] : stored_body[vc];
    assign o_ready[vc]      = ready_r[vc] && !i_flush;
    assign o_count[vc]      = count_r[vc];

    assign hdr_write[vc]    = push[vc] && !(passed[vc] && i_pop[vc]);
    assign body_write[vc]   = hdr_write[vc] && i_txn[vc].hdr.has_data;
    assign count_nxt[vc]    = i_flush ? '0 : count_r[vc] + COUNT_W'(push[vc]) - COUNT_W'(i_pop[vc]);

    // bodies
    acg_flop_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(BODY_W)
    ) u_body (
        .i_clk  (i_clk),
        .i_raddr(head_r[vc]),
        .o_rdata(stored_body[vc]),
        .i_wen  (body_write[vc]),
        .i_waddr(tail_r[vc]),
        .i_wdata(push_body[vc])
    );

    always_ff @(posedge i_clk) begin
      if (hdr_write[vc]) hdr_r[vc][tail_r[vc]] <= i_txn[vc].hdr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      ready_r <= '0;
      head_r  <= '0;
      tail_r  <= '0;
    end else begin
      count_r <= count_nxt;
      for (int unsigned vc = 0; vc < NUM_VC; vc++) begin
        ready_r[vc] <= (count_nxt[vc] < COUNT_W'(DEPTH));
        if (i_flush) begin
          head_r[vc] <= '0;
          tail_r[vc] <= '0;
        end else begin
          if (hdr_write[vc]) tail_r[vc] <= ptr_inc(tail_r[vc]);
          if (i_pop[vc] && !passed[vc]) head_r[vc] <= ptr_inc(head_r[vc]);
        end
      end
    end
  end

`ifndef SYNTHESIS
  // checker copy of which words hold a body
  logic [NUM_VC-1:0][DEPTH-1:0] body_held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      body_held <= '0;
    end else begin
      for (int unsigned vc = 0; vc < NUM_VC; vc++) begin
        if (i_pop[vc] && !passed[vc]) body_held[vc][head_r[vc]] <= 1'b0;
        if (body_write[vc]) body_held[vc][tail_r[vc]] <= 1'b1;
      end
    end
  end

  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_check
    a_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop[vc] |-> o_head_valid[vc]);
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[vc] <= COUNT_W'(DEPTH));
    a_no_push_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (count_r[vc] == COUNT_W'(DEPTH)) |-> !push[vc]);
    a_pointers_match_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (32'(tail_r[vc]) + DEPTH - 32'(head_r[vc])) % DEPTH == 32'(count_r[vc]) % DEPTH);
    a_stored_body_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_pop[vc] && !passed[vc] && o_head[vc].has_data |-> body_held[vc][head_r[vc]]);
    a_head_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !passed[vc] && !i_pop[vc] && !i_flush |=> !passed[vc] && $stable(
        o_head[vc]
    ) && $stable(
        o_head_body[vc]
    ));
  end
`endif

endmodule
