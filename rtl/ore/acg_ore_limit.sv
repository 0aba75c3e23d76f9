module acg_ore_limit
  import acg_pkg::*;
#(
    localparam int unsigned REQ_COUNT_W   = REQ_LIMIT_W,
    localparam int unsigned WRITE_COUNT_W = WR_LIMIT_W
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  dst_limit_t [NUM_NODES-1:0] i_dst_limit,
    input  logic                       i_link_reset,
    input  logic                       i_alloc_valid,
    // tags are carried for the checks only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [    TAG_W-1:0] i_alloc_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [   NODE_W-1:0] i_alloc_dst,
    input  logic                       i_alloc_write,
    input  logic                       i_release_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [    TAG_W-1:0] i_release_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [   NODE_W-1:0] i_release_dst,
    input  logic                       i_release_write,
    output logic       [NUM_NODES-1:0] o_req_open,
    output logic       [NUM_NODES-1:0] o_write_open
);

  logic [    NUM_NODES-1:0][  REQ_COUNT_W-1:0] req_count_r;
  logic [    NUM_NODES-1:0][  REQ_COUNT_W-1:0] req_count_nxt;
  logic [    NUM_NODES-1:0][WRITE_COUNT_W-1:0] write_count_r;
  logic [    NUM_NODES-1:0][WRITE_COUNT_W-1:0] write_count_nxt;
  logic [    NUM_NODES-1:0]                    req_inc;
  logic [    NUM_NODES-1:0]                    req_dec;
  logic [    NUM_NODES-1:0]                    write_inc;
  logic [    NUM_NODES-1:0]                    write_dec;
  logic [    NUM_NODES-1:0]                    req_open_r;
  logic [    NUM_NODES-1:0]                    write_open_r;
  logic [  REQ_COUNT_W-1:0]                    alloc_req_count;
  logic [WRITE_COUNT_W-1:0]                    alloc_write_count;
  logic [  REQ_COUNT_W-1:0]                    release_req_count;
  logic [WRITE_COUNT_W-1:0]                    release_write_count;

  // one allocation and one release per cycle, so two shared adders serve every destination
  assign alloc_req_count     = req_count_r[i_alloc_dst] + 1'b1;
  assign alloc_write_count   = write_count_r[i_alloc_dst] + 1'b1;
  assign release_req_count   = req_count_r[i_release_dst] - 1'b1;
  assign release_write_count = write_count_r[i_release_dst] - 1'b1;

  // next counts
  // an allocation and a release that meet on one destination cancel
  always_comb begin
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      req_inc[node]   = i_alloc_valid && (i_alloc_dst == NODE_W'(node));
      req_dec[node]   = i_release_valid && (i_release_dst == NODE_W'(node));
      write_inc[node] = req_inc[node] && i_alloc_write;
      write_dec[node] = req_dec[node] && i_release_write;

      unique case ({
        req_inc[node], req_dec[node]
      })
        2'b10:   req_count_nxt[node] = alloc_req_count;
        2'b01:   req_count_nxt[node] = release_req_count;
        default: req_count_nxt[node] = req_count_r[node];
      endcase

      unique case ({
        write_inc[node], write_dec[node]
      })
        2'b10:   write_count_nxt[node] = alloc_write_count;
        2'b01:   write_count_nxt[node] = release_write_count;
        default: write_count_nxt[node] = write_count_r[node];
      endcase
    end
  end

  // a link reset ends every request in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      req_count_r   <= '0;
      write_count_r <= '0;
    end else begin
      req_count_r   <= req_count_nxt;
      write_count_r <= write_count_nxt;
    end
  end

  // the open flags are registered from the next counts, so the arbiter reads flops only
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_open_r   <= '0;
      write_open_r <= '0;
    end else if (i_link_reset) begin
      for (int unsigned node = 0; node < NUM_NODES; node++) begin
        req_open_r[node]   <= i_dst_limit[node].req != '0;
        write_open_r[node] <= i_dst_limit[node].write != '0;
      end
    end else begin
      for (int unsigned node = 0; node < NUM_NODES; node++) begin
        req_open_r[node]   <= req_count_nxt[node] < i_dst_limit[node].req;
        write_open_r[node] <= write_count_nxt[node] < i_dst_limit[node].write;
      end
    end
  end

  assign o_req_open   = req_open_r;
  assign o_write_open = write_open_r;

`ifndef SYNTHESIS
  // reference bookkeeping by tag: destination and kind of every request still in flight
  logic       [ NUM_TAGS-1:0]             inflight_r;
  logic       [ NUM_TAGS-1:0][NODE_W-1:0] inflight_dst_r;
  logic       [ NUM_TAGS-1:0]             inflight_write_r;
  int                                     inflight_reqs    [NUM_NODES];
  int                                     inflight_writes  [NUM_NODES];
  dst_limit_t [NUM_NODES-1:0]             limit_prev_r;
  logic       [NUM_NODES-1:0]             req_lowered_r;
  logic       [NUM_NODES-1:0]             write_lowered_r;
  logic       [NUM_NODES-1:0]             req_cut;
  logic       [NUM_NODES-1:0]             write_cut;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      inflight_r <= '0;
    end else begin
      if (i_release_valid) inflight_r[i_release_tag] <= 1'b0;
      if (i_alloc_valid) begin
        inflight_r[i_alloc_tag]       <= 1'b1;
        inflight_dst_r[i_alloc_tag]   <= i_alloc_dst;
        inflight_write_r[i_alloc_tag] <= i_alloc_write;
      end
    end
  end

  always_comb begin
    for (int node = 0; node < NUM_NODES; node++) begin
      inflight_reqs[node]   = 0;
      inflight_writes[node] = 0;
    end
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      if (inflight_r[tag]) begin
        inflight_reqs[inflight_dst_r[tag]]++;
        if (inflight_write_r[tag]) inflight_writes[inflight_dst_r[tag]]++;
      end
    end
  end

  // a count stands above its limit only after software lowered the limit, by the requests
  // already in flight
  always_comb begin
    for (int unsigned node = 0; node < NUM_NODES; node++) begin
      req_cut[node]   = i_dst_limit[node].req < limit_prev_r[node].req;
      write_cut[node] = i_dst_limit[node].write < limit_prev_r[node].write;
    end
  end

  always_ff @(posedge i_clk) begin
    limit_prev_r <= i_dst_limit;
    if (!i_rst_n) begin
      req_lowered_r   <= '0;
      write_lowered_r <= '0;
    end else begin
      for (int unsigned node = 0; node < NUM_NODES; node++) begin
        req_lowered_r[node] <= (req_lowered_r[node] || req_cut[node]) &&
            !i_link_reset && (req_count_nxt[node] > i_dst_limit[node].req);
        write_lowered_r[node] <= (write_lowered_r[node] || write_cut[node]) &&
            !i_link_reset && (write_count_nxt[node] > i_dst_limit[node].write);
      end
    end
  end

  // verible-verilog-format off
  a_release_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      i_release_valid |-> inflight_r[i_release_tag] &&
      (inflight_dst_r[i_release_tag] == i_release_dst) &&
      (inflight_write_r[i_release_tag] == i_release_write));
  a_alloc_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      i_alloc_valid |-> !inflight_r[i_alloc_tag]);

  for (genvar node = 0; node < NUM_NODES; node++) begin : g_check
    a_req_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        req_inc[node] |-> req_count_r[node] < limit_prev_r[node].req);
    a_write_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write_inc[node] |-> write_count_r[node] < limit_prev_r[node].write);
    a_req_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        req_count_r[node] <= i_dst_limit[node].req || req_lowered_r[node] || req_cut[node]);
    a_write_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write_count_r[node] <= i_dst_limit[node].write || write_lowered_r[node] ||
        write_cut[node]);
    a_req_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(req_count_r[node]) == inflight_reqs[node]);
    a_write_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(write_count_r[node]) == inflight_writes[node]);
    a_idle_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        inflight_reqs[node] == 0 |-> req_count_r[node] == '0 && write_count_r[node] == '0);
  end
  // verible-verilog-format on
`endif

endmodule
