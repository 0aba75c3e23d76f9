module acg_txp
  import acg_pkg::*;
#(
    localparam int unsigned BACKLOG_W = 8,
    localparam int unsigned LIMIT_W   = 8
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_req_valid,
    output logic                        o_req_ready,
    input  txn_t                        i_req_txn,
    input  logic                        i_rsp_valid,
    output logic                        o_rsp_ready,
    input  txn_t                        i_rsp_txn,
    input  logic                        i_credit_init,
    input  credit_vec_t                 i_credit_grant,
    input  logic                        i_credit_update,
    input  credit_vec_t                 i_credit_cum,
    output logic                        o_pay_valid,
    input  logic                        i_pay_ready,
    output pay_beat_t                   o_pay,
    input  logic                        i_link_up,
    input  logic                        i_link_reset,
    input  logic        [  LIMIT_W-1:0] i_rsp_grant_limit,
    output logic        [BACKLOG_W-1:0] o_backlog
);

  localparam int unsigned NUM_VC = 2;
  localparam int unsigned FILL_W = $clog2(PAY_SLOTS + 1);
  localparam int unsigned TXN_SLOTS = 1 + MASK_SLOTS + BLOCK_CHUNKS;
  localparam int unsigned LEN_W = $clog2(TXN_SLOTS + 1);
  localparam int unsigned QDEPTH = 4;
  localparam int unsigned QCOUNT_W = $clog2(QDEPTH + 1);
  localparam int unsigned NMASK_W = $clog2(MASK_SLOTS + 1);
  localparam int unsigned BODY_W = (BLOCK_CHUNKS + MASK_SLOTS) * SLOT_W;

  typedef logic [FILL_W-1:0] fill_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [CHUNK_W-1:0] chunk_t;

  typedef logic [BLOCK_CHUNKS-1:0][SLOT_W-1:0] chunks_t;
  typedef logic [PAY_SLOTS-1:0][SLOT_W-1:0] beat_chunks_t;

  // the slots that follow a header, laid out as in txn_t
  typedef struct packed {
    chunks_t                           data;
    logic [MASK_SLOTS-1:0][SLOT_W-1:0] mask;
  } body_t;

  // Element j of the result is chunk j + shift. One log rotator per source replaces a
  // chunk select per slot, and synthesis keeps only the elements a beat can use.
  function automatic beat_chunks_t rotate_chunks(input chunks_t data, input chunk_t shift);
    chunks_t rotated;
    chunks_t stage_out;
    rotated = data;
    for (int stage = CHUNK_W - 1; stage >= 0; stage--) begin
      for (int unsigned index = 0; index < BLOCK_CHUNKS; index++) begin
        stage_out[index] = rotated[(index+(1<<stage))%BLOCK_CHUNKS];
      end
      if (shift[stage]) rotated = stage_out;
    end
    return rotated[PAY_SLOTS-1:0];
  endfunction

  function automatic len_t txn_len(input logic has_mask, input logic has_data,
                                   input chunk_t first_chunk, input chunk_t last_chunk);
    len_t len;
    len = LEN_W'(1);
    if (has_mask) len = len + LEN_W'(MASK_SLOTS);
    if (has_data) len = len + LEN_W'(last_chunk - first_chunk) + LEN_W'(1);
    return len;
  endfunction

  // queues
  logic     [NUM_VC-1:0]               head_valid;
  txn_hdr_t [NUM_VC-1:0]               head;
  body_t    [NUM_VC-1:0]               head_body;
  logic     [NUM_VC-1:0][  BODY_W-1:0] head_bits;
  logic     [NUM_VC-1:0]               pop;
  logic     [NUM_VC-1:0][QCOUNT_W-1:0] queue_count;
  len_t     [NUM_VC-1:0]               head_len;
  logic     [NUM_VC-1:0][ NMASK_W-1:0] head_nmask;
  chunk_t   [NUM_VC-1:0]               head_dbase;
  logic     [NUM_VC-1:0]               store_ready;

  // Link reset is registered here because it reaches every queue and beat register. The
  // cycles of the raw and the registered pulse start nothing, and the ready outputs stay low
  // in both, so the flush one cycle late drops exactly what the raw pulse would have dropped.
  logic                                link_reset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) link_reset_r <= 1'b0;
    else link_reset_r <= i_link_reset;
  end

  acg_txp_store #(
      .DEPTH(QDEPTH)
  ) u_store (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (link_reset_r),
      .i_valid     ({i_rsp_valid, i_req_valid}),
      .o_ready     (store_ready),
      .i_txn       ({i_rsp_txn, i_req_txn}),
      .o_head_valid(head_valid),
      .o_head      (head),
      .o_head_body (head_bits),
      .i_pop       (pop),
      .o_count     (queue_count)
  );

  // a push in the raw pulse is dropped by the flush, so it is not acknowledged
  assign o_req_ready = store_ready[VC_REQ] && !i_link_reset;
  assign o_rsp_ready = store_ready[VC_RSP] && !i_link_reset;

  assign head_body   = head_bits;

  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_head
    assign head_len[vc] = txn_len(
        head[vc].has_mask, head[vc].has_data, head[vc].first_chunk, head[vc].last_chunk
    );
    assign head_nmask[vc] = head[vc].has_mask ? NMASK_W'(MASK_SLOTS) : '0;

    // chunk index of serial slot 0
    assign head_dbase[vc] = head[vc].first_chunk - CHUNK_W'(1) - CHUNK_W'(head_nmask[vc]);
  end

  // credits
  logic [NUM_CREDITS-1:0] credit_avail;
  logic [NUM_CREDITS-1:0] credit_take;
  logic [     NUM_VC-1:0] credit_ok;

  acg_txp_credit u_credit (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_link_reset),
      .i_init  (i_credit_init),
      .i_grant (i_credit_grant),
      .i_update(i_credit_update),
      .i_cum   (i_credit_cum),
      .i_take  (credit_take),
      .o_avail (credit_avail)
  );

  assign credit_ok[VC_REQ] = credit_avail[CR_REQ_HDR] &&
      (!head[VC_REQ].has_data || credit_avail[CR_REQ_DATA]);
  assign credit_ok[VC_RSP] = credit_avail[CR_RSP_HDR] &&
      (!head[VC_RSP].has_data || credit_avail[CR_RSP_DATA]);

  assign credit_take[CR_REQ_HDR] = pop[VC_REQ];
  assign credit_take[CR_REQ_DATA] = pop[VC_REQ] && head[VC_REQ].has_data;
  assign credit_take[CR_RSP_HDR] = pop[VC_RSP];
  assign credit_take[CR_RSP_DATA] = pop[VC_RSP] && head[VC_RSP].has_data;

  // open beat and current transaction
  logic       [   PAY_SLOTS-1:0][SLOT_W-1:0] slots_r;
  slot_kind_e [   PAY_SLOTS-1:0]             kinds_r;
  fill_t                                     fill_r;
  logic       [      NUM_VC-1:0]             hdr_seen_r;
  logic                                      cur_valid_r;
  logic       [  MASK_SLOTS-1:0][SLOT_W-1:0] cur_mask_r;
  logic       [BLOCK_CHUNKS-1:0][SLOT_W-1:0] cur_data_r;
  len_t                                      cur_pos_r;
  len_t                                      cur_left_r;
  logic       [     NMASK_W-1:0]             cur_nmask_r;
  chunk_t                                    cur_dbase_r;
  logic       [     LIMIT_W-1:0]             rsp_streak_r;

  // placement
  logic                                      sent;
  fill_t                                     fill_base;
  logic       [      NUM_VC-1:0]             hdr_seen;
  fill_t                                     cur_n;
  logic                                      cur_done;
  fill_t                                     fill1;
  fill_t                                     fill2;
  fill_t                                     fill_end;
  fill_t                                     free1;
  fill_t                                     free2;
  logic       [      NUM_VC-1:0]             eligible;
  logic                                      req_turn;
  logic                                      first_vc;
  logic                                      second_vc;
  logic                                      start1;
  logic                                      start2;
  logic                                      done1;
  logic                                      done2;
  fill_t                                     n1;
  fill_t                                     n2;
  logic       [      NUM_VC-1:0]             seg_on;
  fill_t      [      NUM_VC-1:0]             seg_start;
  fill_t      [      NUM_VC-1:0]             seg_n;
  logic                                      load_vc;
  logic                                      cur_load;
  logic                                      cur_valid_nxt;
  logic                                      new_beat;

  assign sent = o_pay_valid && i_pay_ready;

  always_comb begin
    fill_base = sent ? '0 : fill_r;
    hdr_seen  = sent ? '0 : hdr_seen_r;

    // a continuing transaction always finds an empty beat
    cur_n     = '0;
    cur_done  = !cur_valid_r;
    if (cur_valid_r && sent) begin
      cur_n    = (cur_left_r > LEN_W'(PAY_SLOTS)) ? FILL_W'(PAY_SLOTS) : FILL_W'(cur_left_r);
      cur_done = (cur_left_r <= LEN_W'(PAY_SLOTS));
    end
    fill1 = sent ? cur_n : fill_r;
    free1 = FILL_W'(PAY_SLOTS) - fill1;

    // channel choice at transaction boundaries
    for (int unsigned vc = 0; vc < NUM_VC; vc++) begin
      eligible[vc] = i_link_up && !link_reset_r && head_valid[vc] && credit_ok[vc] && !hdr_seen[vc];
    end
    req_turn = head_valid[VC_REQ] && (rsp_streak_r >= i_rsp_grant_limit);
    if (req_turn) first_vc = eligible[VC_REQ] ? VC_REQ : VC_RSP;
    else first_vc = eligible[VC_RSP] ? VC_RSP : VC_REQ;
    second_vc            = !first_vc;

    start1               = cur_done && (fill1 < FILL_W'(PAY_SLOTS)) && eligible[first_vc];
    done1                = head_len[first_vc] <= LEN_W'(free1);
    n1                   = done1 ? FILL_W'(head_len[first_vc]) : free1;
    fill2                = fill1 + n1;
    free2                = FILL_W'(PAY_SLOTS) - fill2;

    start2               = start1 && done1 && (fill2 < FILL_W'(PAY_SLOTS)) && eligible[second_vc];
    done2                = head_len[second_vc] <= LEN_W'(free2);
    n2                   = done2 ? FILL_W'(head_len[second_vc]) : free2;

    fill_end             = start2 ? fill2 + n2 : (start1 ? fill2 : fill1);
    new_beat             = (fill_base == '0) && (fill_end != '0);

    seg_on               = '0;
    seg_start            = '0;
    seg_n                = '0;
    seg_on[first_vc]     = start1;
    seg_start[first_vc]  = fill1;
    seg_n[first_vc]      = n1;
    seg_on[second_vc]    = start2;
    seg_start[second_vc] = fill2;
    seg_n[second_vc]     = n2;

    pop                  = seg_on;

    // an unfinished start becomes the current transaction
    load_vc              = start2 ? second_vc : first_vc;
    cur_load             = (start1 && !done1) || (start2 && !done2);
    cur_valid_nxt        = (cur_valid_r && !cur_done) || cur_load;
  end

  // slot rotators
  logic         [PAY_SLOTS-1:0][SLOT_W-1:0] slots_nxt;
  slot_kind_e   [PAY_SLOTS-1:0]             kinds_nxt;
  logic         [PAY_SLOTS-1:0]             slot_we;

  // chunk windows of the current transaction and of each starting one
  beat_chunks_t                             cur_window;
  beat_chunks_t [   NUM_VC-1:0]             seg_window;

  assign cur_window = rotate_chunks(cur_data_r, cur_dbase_r);
  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_window
    assign seg_window[vc] = rotate_chunks(
        head_body[vc].data, head_dbase[vc] - chunk_t'(seg_start[vc])
    );
  end

  for (genvar slot = 0; slot < PAY_SLOTS; slot++) begin : g_place
    len_t               cur_index;
    fill_t [NUM_VC-1:0] seg_index;
    logic  [NUM_VC-1:0] seg_here;

    assign cur_index = cur_pos_r + LEN_W'(slot);

    for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_vc
      assign seg_index[vc] = FILL_W'(slot) - seg_start[vc];
      assign seg_here[vc] = seg_on[vc] && (FILL_W'(slot) >= seg_start[vc]) &&
          (FILL_W'(slot) < seg_start[vc] + seg_n[vc]);
    end

    always_comb begin
      slots_nxt[slot] = '0;
      kinds_nxt[slot] = (FILL_W'(slot) < fill_base) ? kinds_r[slot] : SLOT_EMPTY;

      // current transaction, from slot 0 of a fresh beat
      if (FILL_W'(slot) < cur_n) begin
        if (cur_index <= LEN_W'(cur_nmask_r)) begin
          slots_nxt[slot] = cur_mask_r[1'(cur_index-LEN_W'(1))];
        end else begin
          slots_nxt[slot] = cur_window[slot];
        end
        kinds_nxt[slot] = SLOT_DATA;
      end

      // transactions starting in this beat
      for (int unsigned vc = 0; vc < NUM_VC; vc++) begin
        if (seg_here[vc]) begin
          if (seg_index[vc] == '0) begin
            slots_nxt[slot] = head[vc];
            kinds_nxt[slot] = SLOT_HEADER;
          end else if (seg_index[vc] <= FILL_W'(head_nmask[vc])) begin
            slots_nxt[slot] = head_body[vc].mask[1'(seg_index[vc]-FILL_W'(1))];
            kinds_nxt[slot] = SLOT_DATA;
          end else begin
            slots_nxt[slot] = seg_window[vc][slot];
            kinds_nxt[slot] = SLOT_DATA;
          end
        end
      end
    end

    // a fresh beat clears its unused slots
    assign slot_we[slot] = (FILL_W'(slot) < cur_n) || (seg_here != '0) || new_beat;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kinds_r      <= {PAY_SLOTS{SLOT_EMPTY}};
      fill_r       <= '0;
      hdr_seen_r   <= '0;
      cur_valid_r  <= 1'b0;
      rsp_streak_r <= '0;
    end else if (link_reset_r) begin
      kinds_r      <= {PAY_SLOTS{SLOT_EMPTY}};
      fill_r       <= '0;
      hdr_seen_r   <= '0;
      cur_valid_r  <= 1'b0;
      rsp_streak_r <= '0;
    end else begin
      kinds_r     <= kinds_nxt;
      fill_r      <= fill_end;
      hdr_seen_r  <= hdr_seen | seg_on;
      cur_valid_r <= cur_valid_nxt;
      // a response started behind a request in the same beat opens the next run
      if (pop[VC_REQ]) begin
        rsp_streak_r <= LIMIT_W'(pop[VC_RSP] && (first_vc == VC_REQ));
      end else if (!head_valid[VC_REQ]) begin
        rsp_streak_r <= '0;
      end else if (pop[VC_RSP] && (rsp_streak_r != '1)) begin
        rsp_streak_r <= rsp_streak_r + LIMIT_W'(1);
      end
    end
  end

  // slot data loads only when a slot is written
  for (genvar slot = 0; slot < PAY_SLOTS; slot++) begin : g_slot
    always_ff @(posedge i_clk) begin
      if (slot_we[slot]) slots_r[slot] <= slots_nxt[slot];
    end
  end

  // current transaction state
  always_ff @(posedge i_clk) begin
    if (cur_load) begin
      cur_pos_r   <= LEN_W'(seg_n[load_vc]);
      cur_left_r  <= head_len[load_vc] - LEN_W'(seg_n[load_vc]);
      cur_nmask_r <= head_nmask[load_vc];
      cur_dbase_r <= head_dbase[load_vc] + CHUNK_W'(seg_n[load_vc]);
    end else if (cur_valid_r && sent) begin
      cur_pos_r   <= cur_pos_r + LEN_W'(PAY_SLOTS);
      cur_left_r  <= cur_left_r - LEN_W'(cur_n);
      cur_dbase_r <= cur_dbase_r + CHUNK_W'(PAY_SLOTS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (cur_load) begin
      cur_mask_r <= head_body[load_vc].mask;
      cur_data_r <= head_body[load_vc].data;
    end
  end

  // outputs
  assign o_pay_valid = (fill_r != '0) && !link_reset_r;
  assign o_pay.slots = slots_r;
  assign o_pay.map = kinds_r;
  assign o_backlog = link_reset_r ? '0 : BACKLOG_W'(queue_count[VC_REQ]) +
      BACKLOG_W'(queue_count[VC_RSP]) + BACKLOG_W'(cur_valid_r);

`ifndef SYNTHESIS
  logic [NUM_VC-1:0][FILL_W-1:0] beat_headers;
  logic [ PAY_W-1:0]             held_bits;
  logic                          beat_dense;

  always_comb begin
    beat_headers = '0;
    held_bits    = '0;
    beat_dense   = 1'b1;
    for (int unsigned slot = 0; slot < PAY_SLOTS; slot++) begin
      if (kinds_r[slot] == SLOT_HEADER) begin
        beat_headers[slots_r[slot][0]] = beat_headers[slots_r[slot][0]] + FILL_W'(1);
      end
      if (FILL_W'(slot) < fill_r) begin
        held_bits[slot*SLOT_W+:SLOT_W] = '1;
        if (kinds_r[slot] == SLOT_EMPTY) beat_dense = 1'b0;
      end else if (kinds_r[slot] != SLOT_EMPTY) begin
        beat_dense = 1'b0;
      end
    end
  end

  a_one_req_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_headers[VC_REQ] <= FILL_W'(1));
  a_one_rsp_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_headers[VC_RSP] <= FILL_W'(1));
  a_beat_dense :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_dense);
  a_current_fills_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cur_valid_r |-> fill_r == FILL_W'(PAY_SLOTS));
  a_current_has_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cur_valid_r |-> cur_left_r != '0);
  a_pay_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset || link_reset_r)
      o_pay_valid && !i_pay_ready |=> o_pay_valid &&
      (((o_pay.slots ^ $past(
      o_pay.slots
  )) & $past(
      held_bits
  )) == '0));
  a_start_link_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pop != '0) |-> i_link_up);
  // the link layer lowers link up with the reset pulse, so nothing starts in the raw pulse
  a_reset_link_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_link_reset |-> !i_link_up);
  a_no_start_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_link_reset || link_reset_r |-> (pop == '0));
  a_chunk_order_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid[VC_REQ] && head[VC_REQ].has_data |->
      head[VC_REQ].last_chunk >= head[VC_REQ].first_chunk);
  a_chunk_order_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid[VC_RSP] && head[VC_RSP].has_data |->
      head[VC_RSP].last_chunk >= head[VC_RSP].first_chunk);
`endif

endmodule
