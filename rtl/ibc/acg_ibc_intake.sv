module acg_ibc_intake
  import acg_pkg::*;
  import acg_ibc_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_req_hdr_valid,
    // the reserved field and the status of a request header are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  txn_hdr_t                             i_req_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  slot_info_vec_t                       i_req_info,
    input  logic           [          PAY_W-1:0] i_slots,
    input  logic           [         NODE_W-1:0] i_node_id,
    input  logic           [        EPOCH_W-1:0] i_epoch,
    input  logic                                 i_link_reset,
    output logic                                 o_enq_valid,
    output logic           [          SRC_W-1:0] o_enq_src,
    output logic           [      IBC_HDR_W-1:0] o_enq_entry,
    output logic           [  IBC_GRANULE_W-1:0] o_enq_granule,
    output logic                                 o_open_valid_nxt,
    output logic           [      IBC_HDR_W-1:0] o_open_entry_nxt,
    output logic           [IBC_HDR_ENTRIES-1:0] o_aborted,
    input  logic                                 i_hdr_ren,
    input  logic           [      IBC_HDR_W-1:0] i_hdr_raddr,
    output entry_t                               o_hdr_rdata,
    input  logic                                 i_hdr_release,
    input  logic           [      IBC_HDR_W-1:0] i_hdr_release_idx,
    input  logic                                 i_gran_release,
    input  logic           [  IBC_GRANULE_W-1:0] i_gran_release_idx,
    output logic           [                1:0] o_push_first,
    output stage_t         [                1:0] o_first,
    output logic           [                1:0] o_push_second,
    output stage_t         [                1:0] o_second,
    output logic           [        IBC_HDR_W:0] o_hdr_used,
    output logic           [    IBC_GRANULE_W:0] o_gran_used
);

  logic hdr_free_valid;
  logic [IBC_HDR_W-1:0] hdr_idx;
  logic gran_free_valid;
  logic [IBC_GRANULE_W-1:0] gran_idx;
  logic gran_alloc;
  parse_err_e parse_err;
  entry_t new_entry;

  logic open_valid_r;
  logic [IBC_HDR_W-1:0] open_entry_r;
  logic [IBC_GRANULE_W-1:0] open_granule_r;
  logic open_valid_nxt;
  logic [IBC_HDR_W-1:0] open_entry_nxt;
  logic [IBC_GRANULE_W-1:0] open_granule_nxt;
  logic [IBC_HDR_ENTRIES-1:0] aborted_r;
  logic abort;

  // per txn (0 = open one, 1 = new one), per word
  logic [1:0][1:0][WORD_GROUPS-1:0] beat_lanes;
  logic [1:0][1:0][WORD_GROUPS-1:0][SLOT_W-1:0] beat_data;
  logic [1:0][1:0] beat_mask_hit;
  logic [1:0][1:0][SLOT_W-1:0] beat_mask;
  logic [1:0] beat_last;

  logic [1:0][WORD_GROUPS-1:0] asm_lanes_r;
  logic [1:0][WORD_GROUPS-1:0] asm_lanes_nxt;
  logic [1:0] asm_mask_valid_r;
  logic [1:0] asm_mask_valid_nxt;
  logic [1:0][WORD_GROUPS-1:0][SLOT_W-1:0] asm_data_r;
  logic [1:0][SLOT_W-1:0] asm_mask_r;

  logic [1:0][WORD_GROUPS-1:0] old_lanes;
  logic [1:0] old_mask_valid;
  logic [1:0] old_flush;
  logic [1:0] new_flush;
  logic old_active;
  logic old_continues;
  logic new_opens;

  // free lists
  acg_ibc_freelist #(
      .DEPTH(IBC_HDR_ENTRIES)
  ) u_hdr_free (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_valid      (hdr_free_valid),
      .o_idx        (hdr_idx),
      .i_alloc      (i_req_hdr_valid),
      .i_release    (i_hdr_release),
      .i_release_idx(i_hdr_release_idx),
      .o_used       (o_hdr_used)
  );

  assign gran_alloc = i_req_hdr_valid && i_req_hdr.has_data;

  acg_ibc_freelist #(
      .DEPTH(IBC_GRANULES)
  ) u_gran_free (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_valid      (gran_free_valid),
      .o_idx        (gran_idx),
      .i_alloc      (gran_alloc),
      .i_release    (i_gran_release),
      .i_release_idx(i_gran_release_idx),
      .o_used       (o_gran_used)
  );

  // header check
  always_comb begin
    logic [BLOCK_OFS_W-1:0] start;
    logic [BLOCK_OFS_W:0] stop;
    logic [BLOCK_OFS_W-1:0] bytes;
    logic [BLOCK_OFS_W-1:0] base;
    logic [CHUNK_W-1:0] window_last;
    logic [BLOCK_OFS_W-1:0] align_mask;
    logic is_compare;
    logic size_ok;
    logic atop_ok;
    logic ok;

    start = i_req_hdr.addr[BLOCK_OFS_W-1:0];
    stop = {1'b0, start} + {1'b0, i_req_hdr.len_m1};
    is_compare = (i_req_hdr.opcode == OP_ATOMIC_COMPARE);
    size_ok = is_compare ? (i_req_hdr.size >= 3'd1 && i_req_hdr.size <= 3'd5) :
        (i_req_hdr.size <= 3'd3);
    bytes = size_ok ? BLOCK_OFS_W'(1) << i_req_hdr.size : BLOCK_OFS_W'(1);
    base = start & ~(bytes - 1'b1);
    window_last = CHUNK_W'((base + bytes - 1'b1) >> (BLOCK_OFS_W - CHUNK_W));
    align_mask = is_compare ? ((bytes >> 1) - 1'b1) : (bytes - 1'b1);
    case (opcode_e'(i_req_hdr.opcode))
      OP_ATOMIC_STORE: atop_ok = (atop_kind_e'(i_req_hdr.atop[5:4]) == ATOP_STORE);
      OP_ATOMIC_LOAD: atop_ok = (atop_kind_e'(i_req_hdr.atop[5:4]) == ATOP_LOAD);
      OP_ATOMIC_SWAP: atop_ok = (i_req_hdr.atop == ATOP_SWAP);
      OP_ATOMIC_COMPARE: atop_ok = (i_req_hdr.atop == ATOP_COMPARE);
      default: atop_ok = 1'b0;
    endcase

    case (opcode_e'(i_req_hdr.opcode))
      OP_READ, OP_WRITE: begin
        ok = !stop[BLOCK_OFS_W] && (i_req_hdr.first_chunk == start[BLOCK_OFS_W-1-:CHUNK_W]) &&
            (i_req_hdr.last_chunk == stop[BLOCK_OFS_W-1-:CHUNK_W]) &&
            (i_req_hdr.has_data == (i_req_hdr.opcode == OP_WRITE)) &&
            (!i_req_hdr.has_mask || i_req_hdr.opcode == OP_WRITE);
      end
      OP_ATOMIC_STORE, OP_ATOMIC_LOAD, OP_ATOMIC_SWAP, OP_ATOMIC_COMPARE: begin
        ok = size_ok && atop_ok && ((start & align_mask) == '0) &&
            (i_req_hdr.len_m1 == bytes - 1'b1) &&
            (i_req_hdr.first_chunk == base[BLOCK_OFS_W-1-:CHUNK_W]) &&
            (i_req_hdr.last_chunk == window_last) &&
            i_req_hdr.has_data && !i_req_hdr.has_mask;
      end
      default: ok = 1'b0;
    endcase
    ok = ok && (i_req_hdr.vc == VC_REQ);

    if (i_req_hdr.dst != i_node_id) parse_err = ERR_DEC;
    else if (!ok) parse_err = ERR_SLV;
    else parse_err = ERR_NONE;
  end

  always_comb begin
    new_entry             = '0;
    new_entry.epoch       = i_epoch;
    new_entry.granule     = gran_idx;
    new_entry.err         = parse_err;
    new_entry.atop        = i_req_hdr.atop;
    new_entry.size        = i_req_hdr.size;
    new_entry.has_mask    = i_req_hdr.has_mask;
    new_entry.has_data    = i_req_hdr.has_data;
    new_entry.last_chunk  = i_req_hdr.last_chunk;
    new_entry.first_chunk = i_req_hdr.first_chunk;
    new_entry.len_m1      = i_req_hdr.len_m1;
    new_entry.addr        = i_req_hdr.addr;
    new_entry.gen         = i_req_hdr.gen;
    new_entry.tag         = i_req_hdr.tag;
    new_entry.dst         = i_req_hdr.dst;
    new_entry.src         = i_req_hdr.src;
    new_entry.opcode      = i_req_hdr.opcode;
  end

  acg_ram_1r1w #(
      .DEPTH(IBC_HDR_ENTRIES),
      .WIDTH($bits(entry_t))
  ) u_hdr_ram (
      .i_clk  (i_clk),
      .i_ren  (i_hdr_ren),
      .i_raddr(i_hdr_raddr),
      .o_rdata(o_hdr_rdata),
      .i_wen  (i_req_hdr_valid),
      .i_waddr(hdr_idx),
      .i_wdata(new_entry)
  );

  assign o_enq_valid   = i_req_hdr_valid;
  assign o_enq_src     = i_req_hdr.src;
  assign o_enq_entry   = hdr_idx;
  assign o_enq_granule = gran_idx;

  // slot routing, one and-or select per lane so that no slot needs a demultiplexer
  always_comb begin
    beat_lanes    = '0;
    beat_data     = '0;
    beat_mask_hit = '0;
    beat_mask     = '0;
    beat_last     = '0;
    for (int unsigned txn = 0; txn < 2; txn++) begin
      for (int unsigned slot = 0; slot < PAY_SLOTS; slot++) begin
        slot_info_t info;
        logic [SLOT_W-1:0] payload;
        logic mine;
        info    = i_req_info[slot];
        payload = i_slots[slot*SLOT_W+:SLOT_W];
        mine    = info.valid && (info.is_new == 1'(txn));
        beat_last[txn] |= mine && info.last;
        for (int unsigned word = 0; word < 2; word++) begin
          logic hit;
          hit = mine && info.is_mask && (info.chunk[0] == 1'(word));
          beat_mask_hit[txn][word] |= hit;
          beat_mask[txn][word] |= payload & {SLOT_W{hit}};
          for (int unsigned lane = 0; lane < WORD_GROUPS; lane++) begin
            hit = mine && !info.is_mask && (info.chunk == CHUNK_W'(word * WORD_GROUPS + lane));
            beat_lanes[txn][word][lane] |= hit;
            beat_data[txn][word][lane] |= payload & {SLOT_W{hit}};
          end
        end
      end
    end
  end

  // word assembly
  // each word of a txn is written once, at its last slot. an open txn is cut off by a link reset,
  // or by a new header when the unpacker dropped its tail, and is then answered with slverr.
  assign abort         = open_valid_r && (i_link_reset || (i_req_hdr_valid && !beat_last[0]));
  assign old_active    = open_valid_r && !abort;
  assign old_continues = old_active && !beat_last[0];
  assign new_opens     = i_req_hdr_valid && i_req_hdr.has_data && !beat_last[1];

  always_comb begin
    for (int unsigned word = 0; word < 2; word++) begin
      old_lanes[word]      = asm_lanes_r[word] | beat_lanes[0][word];
      old_mask_valid[word] = asm_mask_valid_r[word] || beat_mask_hit[0][word];
      old_flush[word]      = old_active && beat_last[0] && (old_lanes[word] != '0);
      new_flush[word]      = i_req_hdr_valid && beat_last[1] && (beat_lanes[1][word] != '0);

      if (old_continues) begin
        asm_lanes_nxt[word]      = old_lanes[word];
        asm_mask_valid_nxt[word] = old_mask_valid[word];
      end else if (new_opens) begin
        asm_lanes_nxt[word]      = beat_lanes[1][word];
        asm_mask_valid_nxt[word] = beat_mask_hit[1][word];
      end else begin
        asm_lanes_nxt[word]      = '0;
        asm_mask_valid_nxt[word] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned word = 0; word < 2; word++) begin
      o_push_first[word] = old_flush[word];
      o_first[word].granule = open_granule_r;
      o_first[word].groups = {old_mask_valid[word], old_lanes[word]};
      o_first[word].data[BEAT_W+:SLOT_W] = beat_mask_hit[0][word] ? beat_mask[0][word] :
          asm_mask_r[word];
      for (int unsigned lane = 0; lane < WORD_GROUPS; lane++) begin
        o_first[word].data[lane*SLOT_W+:SLOT_W] = beat_lanes[0][word][lane] ?
            beat_data[0][word][lane] : asm_data_r[word][lane];
      end
      o_push_second[word]    = new_flush[word];
      o_second[word].granule = gran_idx;
      o_second[word].groups  = {beat_mask_hit[1][word], beat_lanes[1][word]};
      o_second[word].data    = {beat_mask[1][word], beat_data[1][word]};
    end
  end

  always_comb begin
    open_valid_nxt   = open_valid_r;
    open_entry_nxt   = open_entry_r;
    open_granule_nxt = open_granule_r;
    if (abort || (old_active && beat_last[0])) open_valid_nxt = 1'b0;
    if (new_opens) begin
      open_valid_nxt   = 1'b1;
      open_entry_nxt   = hdr_idx;
      open_granule_nxt = gran_idx;
    end
  end

  assign o_open_valid_nxt = open_valid_nxt;
  assign o_open_entry_nxt = open_entry_nxt;
  assign o_aborted        = aborted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_valid_r     <= 1'b0;
      open_entry_r     <= '0;
      open_granule_r   <= '0;
      asm_lanes_r      <= '0;
      asm_mask_valid_r <= '0;
      aborted_r        <= '0;
    end else begin
      open_valid_r     <= open_valid_nxt;
      open_entry_r     <= open_entry_nxt;
      open_granule_r   <= open_granule_nxt;
      asm_lanes_r      <= asm_lanes_nxt;
      asm_mask_valid_r <= asm_mask_valid_nxt;
      if (i_req_hdr_valid) aborted_r[hdr_idx] <= 1'b0;
      if (abort) aborted_r[open_entry_r] <= 1'b1;
    end
  end

  // assembly words load only the lanes that arrive for the txn left open
  always_ff @(posedge i_clk) begin
    for (int unsigned word = 0; word < 2; word++) begin
      for (int unsigned lane = 0; lane < WORD_GROUPS; lane++) begin
        if (old_continues && beat_lanes[0][word][lane])
          asm_data_r[word][lane] <= beat_data[0][word][lane];
        else if (new_opens && beat_lanes[1][word][lane])
          asm_data_r[word][lane] <= beat_data[1][word][lane];
      end
      if (old_continues && beat_mask_hit[0][word]) asm_mask_r[word] <= beat_mask[0][word];
      else if (new_opens && beat_mask_hit[1][word]) asm_mask_r[word] <= beat_mask[1][word];
    end
  end

`ifndef SYNTHESIS
  a_hdr_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_hdr_valid |-> hdr_free_valid);
  a_gran_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gran_alloc |-> gran_free_valid);
  a_one_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(old_continues && new_opens));
  a_old_slots_need_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (beat_lanes[0] != '0 || beat_mask_hit[0] != '0) |-> open_valid_r);
  a_new_slots_need_hdr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (beat_lanes[1] != '0 || beat_mask_hit[1] != '0) |-> i_req_hdr_valid && i_req_hdr.has_data);
  a_hdr_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hdr_used <= (IBC_HDR_W + 1)'(IBC_HDR_ENTRIES));
  a_gran_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_gran_used <= (IBC_GRANULE_W + 1)'(IBC_GRANULES));
  c_abort_by_header :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort && !i_link_reset);
  c_abort_by_link_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort && i_link_reset);
  c_two_words_one_bank :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (o_push_first & o_push_second) != '0);
`endif

endmodule
