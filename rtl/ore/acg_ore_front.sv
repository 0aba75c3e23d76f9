module acg_ore_front
  import acg_pkg::*;
  import acg_ore_pkg::*;
#(
    parameter bit IS_WRITE = 1'b0
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    output logic                      o_ready,
    input  areq_t                     i_req,
    input  window_t [NUM_WINDOWS-1:0] i_windows,
    output logic                      o_piece_valid,
    input  logic                      i_piece_ready,
    output piece_t                    o_piece
);

  localparam int unsigned PAGE_W = ADDR_W - WINDOW_LSB;
  localparam int unsigned WRAP_W = 11;
  localparam logic [AXI_SIZE_W-1:0] MAX_PLAIN_ATOMIC_SIZE = 3'd3;
  localparam logic [AXI_SIZE_W-1:0] MAX_COMPARE_SIZE = 3'd5;
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // fixed for the whole burst
  typedef struct packed {
    logic [AXI_ID_MAX_W-1:0] id;
    logic [AXI_SIZE_W-1:0]   size;
    logic [AXI_ATOP_W-1:0]   atop;
    logic [AXI_BURST_W-1:0]  burst;
    logic [AXI_LEN_W-1:0]    len;
    proto_cause_e            proto;
    logic                    is_fixed;
    logic                    is_wrap;
    logic                    wrap_small;
    logic                    is_atomic;
    logic [OPCODE_W-1:0]     opcode;
    logic [WRAP_W-1:0]       wrap_mask;
    logic [BLOCK_OFS_W-1:0]  region_mask;
    logic [BEATS_W-1:0]      region_beats;
    logic [BLOCK_OFS_W-1:0]  burst_last_ofs;
  } burst_t;

  // a request with its window decision
  typedef struct packed {
    burst_t                burst;
    logic [ADDR_W-1:0]     addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [NODE_W-1:0]     dst;
    logic                  local_err;
    logic [AXI_RESP_W-1:0] local_resp;
  } decode_t;

  typedef struct packed {
    logic              hit;
    logic [NODE_W-1:0] dst;
  } match_t;

  logic                        accept_r;
  logic                        ready_r;
  logic                        ready_nxt;
  logic                        take;
  logic                        stage_valid_r;
  areq_t                       skid_req;

  burst_t                      burst_info;
  logic                        atomic_err;
  logic    [  BLOCK_OFS_W-1:0] size_mask;
  logic    [  BLOCK_OFS_W-1:0] len_shift;
  logic    [  BLOCK_OFS_W-1:0] end_sum;
  logic    [  BLOCK_OFS_W-1:0] align_mask;
  logic                        atomic_known;
  logic                        atomic_size_ok;
  logic                        atomic_wrap_ok;
  logic                        atomic_burst_ok;
  logic    [             15:0] page_end;

  match_t  [  NUM_WINDOWS-1:0] match;
  decode_t                     stage_decode;

  logic                        queue_ready;
  logic                        queue_valid;
  decode_t                     queue_decode;
  logic    [QUEUE_COUNT_W-1:0] queue_count;
  logic    [  QUEUE_COUNT_W:0] queue_count_nxt;

  logic                        burst_valid_r;
  logic                        burst_load;
  burst_t                      burst_r;
  logic    [       ADDR_W-1:0] cur_r;
  logic    [      BEATS_W-1:0] rem_r;
  logic    [       NODE_W-1:0] dst_r;
  logic                        local_r;
  logic    [   AXI_RESP_W-1:0] local_resp_r;

  logic    [  BLOCK_OFS_W-1:0] cur_size_mask;
  logic    [  BLOCK_OFS_W-1:0] index;
  logic    [      BEATS_W-1:0] to_bound;
  logic                        last;
  logic    [      BEATS_W-1:0] piece_beats;
  logic    [       ADDR_W-1:0] cur_nxt;
  piece_t                      piece;

  logic                        piece_ready;
  logic                        piece_load;

  // port opens one cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) accept_r <= 1'b0;
    else accept_r <= 1'b1;
  end

  assign o_ready = ready_r && accept_r;
  assign take    = i_valid && o_ready;

  // request stage, never stalls
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stage_valid_r <= 1'b0;
    else stage_valid_r <= take;
  end

  always_ff @(posedge i_clk) begin
    if (take) skid_req <= i_req;
  end

  // burst decode
  always_comb begin
    size_mask = ~(8'hFF << skid_req.size);
    len_shift = skid_req.len << skid_req.size;
    end_sum = (skid_req.addr[BLOCK_OFS_W-1:0] | size_mask) + len_shift;

    burst_info.id = skid_req.id;
    burst_info.size = skid_req.size;
    burst_info.atop = skid_req.atop;
    burst_info.burst = skid_req.burst;
    burst_info.len = skid_req.len;
    burst_info.is_fixed = (skid_req.burst == BURST_FIXED);
    burst_info.is_wrap = (skid_req.burst == BURST_WRAP) &&
        ((skid_req.len == 8'd1) || (skid_req.len == 8'd3) || (skid_req.len == 8'd7) ||
         (skid_req.len == 8'd15));
    burst_info.wrap_mask = (WRAP_W'(skid_req.len[3:0]) << skid_req.size) | WRAP_W'(size_mask);
    burst_info.wrap_small = burst_info.is_wrap &&
        (burst_info.wrap_mask[WRAP_W-1:BLOCK_OFS_W] == '0);
    burst_info.region_mask = burst_info.wrap_small ? burst_info.wrap_mask[BLOCK_OFS_W-1:0] : '1;
    burst_info.region_beats = burst_info.wrap_small ? BEATS_W'(skid_req.len) + 1'b1 :
        BEATS_W'(BLOCK_BYTES) >> skid_req.size;
    if (burst_info.is_fixed) begin
      burst_info.burst_last_ofs = skid_req.addr[BLOCK_OFS_W-1:0] | size_mask;
    end else if (burst_info.is_wrap) begin
      burst_info.burst_last_ofs = (end_sum & burst_info.wrap_mask[BLOCK_OFS_W-1:0]) |
          (skid_req.addr[BLOCK_OFS_W-1:0] & ~burst_info.wrap_mask[BLOCK_OFS_W-1:0]);
    end else begin
      burst_info.burst_last_ofs = end_sum;
    end

    // atomic legality
    atomic_known      = 1'b1;
    atomic_size_ok    = (skid_req.size <= MAX_PLAIN_ATOMIC_SIZE);
    atomic_wrap_ok    = 1'b0;
    align_mask        = size_mask;
    burst_info.opcode = IS_WRITE ? OP_WRITE : OP_READ;
    unique case (atop_kind_e'(skid_req.atop[5:4]))
      ATOP_STORE: begin
        burst_info.opcode = OP_ATOMIC_STORE;
      end
      ATOP_LOAD: begin
        burst_info.opcode = OP_ATOMIC_LOAD;
      end
      ATOP_OTHER: begin
        if (skid_req.atop == ATOP_SWAP) begin
          burst_info.opcode = OP_ATOMIC_SWAP;
        end else begin
          burst_info.opcode = OP_ATOMIC_COMPARE;
          atomic_known      = (skid_req.atop == ATOP_COMPARE);
          atomic_size_ok    = (skid_req.size != '0) && (skid_req.size <= MAX_COMPARE_SIZE);
          atomic_wrap_ok    = ((skid_req.addr[BLOCK_OFS_W-1:0] & size_mask) != '0);
          align_mask        = size_mask >> 1;
        end
      end
      default: begin
        atomic_known = 1'b0;
      end
    endcase

    // AXI5 gives an AtomicCompare on the upper half of its window a single-beat WRAP
    burst_info.is_atomic = (skid_req.atop != '0);
    atomic_burst_ok = (skid_req.burst == BURST_INCR) ||
        ((skid_req.burst == BURST_WRAP) && atomic_wrap_ok);
    atomic_err = burst_info.is_atomic &&
        (!atomic_known || !atomic_size_ok || (skid_req.len != '0) || !atomic_burst_ok ||
         ((skid_req.addr[BLOCK_OFS_W-1:0] & align_mask) != '0));

    // protocol checks; the window of the first beat must cover the whole burst
    page_end = 16'({4'd0, skid_req.addr[WINDOW_LSB-1:0] | 12'(size_mask)}) +
        16'(16'(skid_req.len) << skid_req.size);
    if (atomic_err) burst_info.proto = PROTO_ATOMIC;
    else if (skid_req.burst == 2'b11) burst_info.proto = PROTO_BURST;
    else if ((skid_req.burst == BURST_WRAP) && !burst_info.is_atomic && !burst_info.is_wrap)
      burst_info.proto = PROTO_WRAP_LEN;
    else if ((skid_req.burst == BURST_WRAP) && !burst_info.is_atomic &&
             ((skid_req.addr[BLOCK_OFS_W-1:0] & size_mask) != '0))
      burst_info.proto = PROTO_WRAP_ALIGN;
    else if ((skid_req.burst == BURST_INCR) && (page_end > 16'hFFF)) burst_info.proto = PROTO_PAGE;
    else burst_info.proto = PROTO_NONE;
  end

  // The window table is read only here, in the cycle after the handshake, so that a window
  // write never reaches a request accepted before its access phase, however long it waits.
  always_comb begin
    for (int window = 0; window < NUM_WINDOWS; window++) begin
      match[window].hit = i_windows[window].enable &&
          (((skid_req.addr[ADDR_W-1:WINDOW_LSB] ^ i_windows[window].base) &
            i_windows[window].mask) == PAGE_W'(0));
      match[window].dst = i_windows[window].dst;
    end

    // lowest hit, as a tree of pairs
    for (int step = 1; step < NUM_WINDOWS; step *= 2) begin
      for (int window = 0; window + step < NUM_WINDOWS; window += 2 * step) begin
        if (!match[window].hit) match[window] = match[window+step];
      end
    end

    stage_decode.burst      = burst_info;
    stage_decode.addr       = skid_req.addr;
    stage_decode.len        = skid_req.len;
    stage_decode.dst        = match[0].dst;
    stage_decode.local_err  = !match[0].hit || (burst_info.proto != PROTO_NONE);
    stage_decode.local_resp = match[0].hit ? RESP_SLVERR : RESP_DECERR;
  end

  // request queue
  acg_fifo #(
      .WIDTH($bits(decode_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(stage_valid_r),
      .o_ready(queue_ready),
      .i_data (stage_decode),
      .o_valid(queue_valid),
      .i_ready(burst_load),
      .o_data (queue_decode),
      .o_count(queue_count)
  );

  // The ready is a flop, so it must leave room for the request in the stage and for one
  // taken in this cycle, both of which reach the queue before the ready can fall.
  always_comb begin
    queue_count_nxt = (QUEUE_COUNT_W + 1)'(queue_count) + (QUEUE_COUNT_W + 1)'(stage_valid_r) -
        (QUEUE_COUNT_W + 1)'(burst_load);
    ready_nxt = (queue_count_nxt + (QUEUE_COUNT_W + 1)'(take)) < (QUEUE_COUNT_W + 1)'(QUEUE_DEPTH);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ready_r <= 1'b1;
    else ready_r <= ready_nxt;
  end

  assign burst_load = queue_valid && (!burst_valid_r || (piece_load && last));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) burst_valid_r <= 1'b0;
    else if (burst_load) burst_valid_r <= 1'b1;
    else if (piece_load && last) burst_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (burst_load) begin
      burst_r      <= queue_decode.burst;
      cur_r        <= queue_decode.addr;
      rem_r        <= BEATS_W'(queue_decode.len) + 1'b1;
      dst_r        <= queue_decode.dst;
      local_r      <= queue_decode.local_err;
      local_resp_r <= queue_decode.local_resp;
    end else if (piece_load) begin
      cur_r <= cur_nxt;
      rem_r <= rem_r - to_bound;
    end
  end

  // splitter
  always_comb begin
    cur_size_mask = ~(8'hFF << burst_r.size);
    index         = (cur_r[BLOCK_OFS_W-1:0] & burst_r.region_mask) >> burst_r.size;
    to_bound      = burst_r.is_fixed ? BEATS_W'(1) : burst_r.region_beats - BEATS_W'(index);
    last          = burst_r.is_atomic || local_r || (rem_r <= to_bound);
    piece_beats   = last ? rem_r : to_bound;

    if (burst_r.is_fixed) begin
      cur_nxt = cur_r;
    end else if (burst_r.wrap_small) begin
      cur_nxt = {
        cur_r[ADDR_W-1:BLOCK_OFS_W], cur_r[BLOCK_OFS_W-1:0] & ~burst_r.wrap_mask[BLOCK_OFS_W-1:0]
      };
    end else if (burst_r.is_wrap) begin
      cur_nxt = {
        cur_r[ADDR_W-1:WRAP_W],
        (cur_r[WRAP_W-1:BLOCK_OFS_W] & ~burst_r.wrap_mask[WRAP_W-1:BLOCK_OFS_W]) |
            ((cur_r[WRAP_W-1:BLOCK_OFS_W] + 1'b1) & burst_r.wrap_mask[WRAP_W-1:BLOCK_OFS_W]),
        BLOCK_OFS_W'(0)
      };
    end else begin
      cur_nxt = {cur_r[ADDR_W-1:BLOCK_OFS_W] + 1'b1, BLOCK_OFS_W'(0)};
    end

    piece.proto      = burst_r.proto;
    piece.len        = burst_r.len;
    piece.burst      = burst_r.burst;
    piece.id         = burst_r.id;
    piece.opcode     = burst_r.opcode;
    piece.local_err  = local_r;
    piece.local_resp = local_resp_r;
    piece.dst        = dst_r;
    piece.addr       = cur_r;
    if (burst_r.is_atomic) begin
      piece.first_ofs = cur_r[BLOCK_OFS_W-1:0] & ~cur_size_mask;
      piece.last_ofs  = cur_r[BLOCK_OFS_W-1:0] | cur_size_mask;
    end else begin
      piece.first_ofs = cur_r[BLOCK_OFS_W-1:0];
      piece.last_ofs = (last || burst_r.is_fixed) ? burst_r.burst_last_ofs :
          (cur_r[BLOCK_OFS_W-1:0] | burst_r.region_mask);
    end
    piece.len_m1     = piece.last_ofs - piece.first_ofs;
    piece.size       = burst_r.size;
    piece.atop       = burst_r.atop;
    piece.on_r       = IS_WRITE ? burst_r.atop[5] : 1'b1;
    piece.on_b       = IS_WRITE;
    piece.beats      = piece.on_r ? piece_beats : '0;
    piece.wbeats     = IS_WRITE ? piece_beats : '0;
    piece.last_piece = last;
  end

  // Pieces leave through a skid buffer, whose ready is a flop. Tag allocation decides the
  // consumer's ready late in the cycle, and the splitter must not wait for it.
  assign piece_load = burst_valid_r && piece_ready;

  acg_skid #(
      .WIDTH($bits(piece_t))
  ) u_piece (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(burst_valid_r),
      .o_ready(piece_ready),
      .i_data (piece),
      .o_valid(o_piece_valid),
      .i_ready(i_piece_ready),
      .o_data (o_piece)
  );

`ifndef SYNTHESIS
  // verible-verilog-format off
  a_piece_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_piece_valid && !i_piece_ready |=> o_piece_valid && $stable(
      o_piece
  ));
  a_rem_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_valid_r |-> rem_r != '0);
  a_piece_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      burst_valid_r |-> piece_beats != '0 && piece_beats <= rem_r);
  a_closed_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_ready);
  a_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_valid_r |-> queue_ready);
  a_queue_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_load |-> queue_count != '0);
  a_ready_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ready |-> 32'(queue_count) + 32'(stage_valid_r) < QUEUE_DEPTH);
  // verible-verilog-format on
`endif

endmodule
