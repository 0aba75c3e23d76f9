module acg_ibc_accept
  import acg_pkg::*;
  import acg_ibc_pkg::*;
#(
    parameter int unsigned WORDS = 2
) (
    input  logic                                                             i_clk,
    input  logic                                                             i_rst_n,
    input  logic                                                             i_req_hdr_valid,
    input  txn_hdr_t                                                         i_req_hdr,
    input  logic     [         NODE_W-1:0]                                   i_node_id,
    input  logic     [        EPOCH_W-1:0]                                   i_epoch,
    input  logic                                                             i_link_reset,
    // routed slots per txn (0 = open one, 1 = new one)
    input  logic     [                1:0][      WORDS-1:0][WORD_GROUPS-1:0] i_lanes,
    input  logic     [                1:0][WORD_GROUPS-1:0][     SLOT_W-1:0] i_data,
    input  logic     [                1:0][      WORDS-1:0]                  i_mask_hit,
    input  logic     [                1:0][      WORDS-1:0][     SLOT_W-1:0] i_mask,
    input  logic     [                1:0]                                   i_last,
    output logic                                                             o_enq_valid,
    output logic     [          SRC_W-1:0]                                   o_enq_src,
    output logic     [      IBC_HDR_W-1:0]                                   o_enq_entry,
    output logic     [  IBC_GRANULE_W-1:0]                                   o_enq_granule,
    output logic                                                             o_open_valid_nxt,
    output logic     [      IBC_HDR_W-1:0]                                   o_open_entry_nxt,
    output logic     [IBC_HDR_ENTRIES-1:0]                                   o_aborted,
    input  logic                                                             i_hdr_ren,
    input  logic     [      IBC_HDR_W-1:0]                                   i_hdr_raddr,
    output entry_t                                                           o_hdr_rdata,
    input  logic                                                             i_hdr_release,
    input  logic     [      IBC_HDR_W-1:0]                                   i_hdr_release_idx,
    input  logic                                                             i_gran_release,
    input  logic     [  IBC_GRANULE_W-1:0]                                   i_gran_release_idx,
    output logic     [          WORDS-1:0]                                   o_push_first,
    output stage_t   [          WORDS-1:0]                                   o_first,
    output logic     [          WORDS-1:0]                                   o_push_second,
    output logic     [        IBC_HDR_W:0]                                   o_hdr_used,
    output logic     [    IBC_GRANULE_W:0]                                   o_gran_used,
    output logic                                                             o_enq_has_data,
    output logic                                                             o_staged
);

  // the mask slot picks its word by the low chunk bit
  if (WORDS < 1 || WORDS > 2) begin : g_words_check
    $error("acg_ibc_accept needs WORDS of 1 or 2");
  end

  // input stage
  logic req_valid_r;
  // the reserved field and the status of a request header are not used
  /* verilator lint_off UNUSEDSIGNAL */
  txn_hdr_t req_hdr_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EPOCH_W-1:0] epoch_r;
  logic link_reset_r;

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

  logic [WORDS-1:0][WORD_GROUPS-1:0] asm_lanes_r;
  logic [WORDS-1:0][WORD_GROUPS-1:0] asm_lanes_nxt;
  logic [WORDS-1:0] asm_mask_valid_r;
  logic [WORDS-1:0] asm_mask_valid_nxt;
  logic [WORDS-1:0][WORD_GROUPS-1:0][SLOT_W-1:0] asm_data_r;
  logic [WORDS-1:0][SLOT_W-1:0] asm_mask_r;

  logic [WORDS-1:0][WORD_GROUPS-1:0] old_lanes;
  logic [WORDS-1:0] old_mask_valid;
  logic [WORDS-1:0] old_flush;
  logic [WORDS-1:0] new_flush;
  logic old_active;
  logic old_continues;
  logic new_more;
  logic new_opens;
  logic new_cut;

  // The slots are registered in the route stage, and the header, epoch and link reset are
  // delayed here by the same cycle, so that a request still meets the link state that it
  // arrived under. The epoch moves with the link reset, but the unpacker can still deliver a
  // request of the old link in that cycle, so the old epoch is kept through it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r  <= 1'b0;
      link_reset_r <= 1'b0;
      epoch_r      <= '0;
    end else begin
      req_valid_r  <= i_req_hdr_valid;
      link_reset_r <= i_link_reset;
      if (!i_link_reset) epoch_r <= i_epoch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req_hdr_valid) req_hdr_r <= i_req_hdr;
  end

  assign o_staged = req_valid_r;

  // free lists
  acg_ibc_freelist #(
      .DEPTH(IBC_HDR_ENTRIES)
  ) u_hdr_free (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_valid      (hdr_free_valid),
      .o_idx        (hdr_idx),
      .i_alloc      (req_valid_r),
      .i_release    (i_hdr_release),
      .i_release_idx(i_hdr_release_idx),
      .o_used       (o_hdr_used)
  );

  assign gran_alloc = req_valid_r && req_hdr_r.has_data;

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

    start = req_hdr_r.addr[BLOCK_OFS_W-1:0];
    stop = {1'b0, start} + {1'b0, req_hdr_r.len_m1};
    is_compare = (req_hdr_r.opcode == OP_ATOMIC_COMPARE);
    size_ok = is_compare ? (req_hdr_r.size >= 3'd1 && req_hdr_r.size <= 3'd5) :
        (req_hdr_r.size <= 3'd3);
    bytes = size_ok ? BLOCK_OFS_W'(1) << req_hdr_r.size : BLOCK_OFS_W'(1);
    base = start & ~(bytes - 1'b1);
    window_last = CHUNK_W'((base + bytes - 1'b1) >> (BLOCK_OFS_W - CHUNK_W));
    align_mask = is_compare ? ((bytes >> 1) - 1'b1) : (bytes - 1'b1);
    case (opcode_e'(req_hdr_r.opcode))
      OP_ATOMIC_STORE: atop_ok = (atop_kind_e'(req_hdr_r.atop[5:4]) == ATOP_STORE);
      OP_ATOMIC_LOAD: atop_ok = (atop_kind_e'(req_hdr_r.atop[5:4]) == ATOP_LOAD);
      OP_ATOMIC_SWAP: atop_ok = (req_hdr_r.atop == ATOP_SWAP);
      OP_ATOMIC_COMPARE: atop_ok = (req_hdr_r.atop == ATOP_COMPARE);
      default: atop_ok = 1'b0;
    endcase

    case (opcode_e'(req_hdr_r.opcode))
      OP_READ, OP_WRITE: begin
        ok = !stop[BLOCK_OFS_W] && (req_hdr_r.first_chunk == start[BLOCK_OFS_W-1-:CHUNK_W]) &&
            (req_hdr_r.last_chunk == stop[BLOCK_OFS_W-1-:CHUNK_W]) &&
            (req_hdr_r.has_data == (req_hdr_r.opcode == OP_WRITE)) &&
            (!req_hdr_r.has_mask || req_hdr_r.opcode == OP_WRITE);
      end
      OP_ATOMIC_STORE, OP_ATOMIC_LOAD, OP_ATOMIC_SWAP, OP_ATOMIC_COMPARE: begin
        ok = size_ok && atop_ok && ((start & align_mask) == '0) &&
            (req_hdr_r.len_m1 == bytes - 1'b1) &&
            (req_hdr_r.first_chunk == base[BLOCK_OFS_W-1-:CHUNK_W]) &&
            (req_hdr_r.last_chunk == window_last) &&
            req_hdr_r.has_data && !req_hdr_r.has_mask;
      end
      default: ok = 1'b0;
    endcase
    ok = ok && (req_hdr_r.vc == VC_REQ);

    if (req_hdr_r.dst != i_node_id) parse_err = ERR_DEC;
    else if (!ok) parse_err = ERR_SLV;
    else parse_err = ERR_NONE;
  end

  always_comb begin
    new_entry             = '0;
    new_entry.epoch       = epoch_r;
    new_entry.granule     = gran_idx;
    new_entry.err         = parse_err;
    new_entry.atop        = req_hdr_r.atop;
    new_entry.size        = req_hdr_r.size;
    new_entry.has_mask    = req_hdr_r.has_mask;
    new_entry.has_data    = req_hdr_r.has_data;
    new_entry.last_chunk  = req_hdr_r.last_chunk;
    new_entry.first_chunk = req_hdr_r.first_chunk;
    new_entry.len_m1      = req_hdr_r.len_m1;
    new_entry.addr        = req_hdr_r.addr;
    new_entry.gen         = req_hdr_r.gen;
    new_entry.tag         = req_hdr_r.tag;
    new_entry.dst         = req_hdr_r.dst;
    new_entry.src         = req_hdr_r.src;
    new_entry.opcode      = req_hdr_r.opcode;
  end

  acg_ram_1r1w #(
      .DEPTH(IBC_HDR_ENTRIES),
      .WIDTH($bits(entry_t))
  ) u_hdr_ram (
      .i_clk  (i_clk),
      .i_ren  (i_hdr_ren),
      .i_raddr(i_hdr_raddr),
      .o_rdata(o_hdr_rdata),
      .i_wen  (req_valid_r),
      .i_waddr(hdr_idx),
      .i_wdata(new_entry)
  );

  assign o_enq_valid    = req_valid_r;
  assign o_enq_src      = req_hdr_r.src;
  assign o_enq_entry    = hdr_idx;
  assign o_enq_granule  = gran_idx;
  assign o_enq_has_data = req_hdr_r.has_data;

  // word assembly
  // each word of a txn is written once, at its last slot. an open txn is cut off by a link reset,
  // or by a new header when the unpacker dropped its tail. a txn whose header comes with the link
  // reset never gets the rest, so it is cut at once.
  assign abort          = open_valid_r && (link_reset_r || (req_valid_r && !i_last[0]));
  assign old_active     = open_valid_r && !abort;
  assign old_continues  = old_active && !i_last[0];
  assign new_more       = req_valid_r && (req_hdr_r.has_data || req_hdr_r.has_mask) && !i_last[1];
  assign new_opens      = new_more && !link_reset_r;
  assign new_cut        = new_more && link_reset_r;

  always_comb begin
    for (int unsigned word = 0; word < WORDS; word++) begin
      old_lanes[word]      = asm_lanes_r[word] | i_lanes[0][word];
      old_mask_valid[word] = asm_mask_valid_r[word] || i_mask_hit[0][word];
      old_flush[word]      = old_active && i_last[0] && (old_lanes[word] != '0);
      new_flush[word]      = req_valid_r && i_last[1] && (i_lanes[1][word] != '0);

      if (old_continues) begin
        asm_lanes_nxt[word]      = old_lanes[word];
        asm_mask_valid_nxt[word] = old_mask_valid[word];
      end else if (new_opens) begin
        asm_lanes_nxt[word]      = i_lanes[1][word];
        asm_mask_valid_nxt[word] = i_mask_hit[1][word];
      end else begin
        asm_lanes_nxt[word]      = '0;
        asm_mask_valid_nxt[word] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned word = 0; word < WORDS; word++) begin
      o_push_first[word] = old_flush[word];
      o_first[word].granule = open_granule_r;
      o_first[word].groups = {old_mask_valid[word], old_lanes[word]};
      o_first[word].data[BEAT_W+:SLOT_W] = i_mask_hit[0][word] ? i_mask[0][word] : asm_mask_r[word];
      for (int unsigned lane = 0; lane < WORD_GROUPS; lane++) begin
        o_first[word].data[lane*SLOT_W+:SLOT_W] = i_lanes[0][word][lane] ?
            i_data[0][lane] : asm_data_r[word][lane];
      end
      o_push_second[word] = new_flush[word];
    end
  end

  always_comb begin
    open_valid_nxt   = open_valid_r;
    open_entry_nxt   = open_entry_r;
    open_granule_nxt = open_granule_r;
    if (abort || (old_active && i_last[0])) open_valid_nxt = 1'b0;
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
      if (req_valid_r) aborted_r[hdr_idx] <= new_cut;
      if (abort) aborted_r[open_entry_r] <= 1'b1;
    end
  end

  // assembly words load only the lanes that arrive for the txn left open
  always_ff @(posedge i_clk) begin
    for (int unsigned word = 0; word < WORDS; word++) begin
      for (int unsigned lane = 0; lane < WORD_GROUPS; lane++) begin
        if (old_continues && i_lanes[0][word][lane]) asm_data_r[word][lane] <= i_data[0][lane];
        else if (new_opens && i_lanes[1][word][lane]) asm_data_r[word][lane] <= i_data[1][lane];
      end
      if (old_continues && i_mask_hit[0][word]) asm_mask_r[word] <= i_mask[0][word];
      else if (new_opens && i_mask_hit[1][word]) asm_mask_r[word] <= i_mask[1][word];
    end
  end

`ifndef SYNTHESIS
  a_hdr_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_valid_r |-> hdr_free_valid);
  a_gran_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gran_alloc |-> gran_free_valid);
  a_one_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(old_continues && new_opens));
  a_old_slots_need_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_lanes[0] != '0 || i_mask_hit[0] != '0) |-> open_valid_r);
  a_new_slots_need_hdr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_lanes[1] == '0 || (req_valid_r && req_hdr_r.has_data)) &&
      (i_mask_hit[1] == '0 || (req_valid_r && req_hdr_r.has_mask)));
  a_hdr_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hdr_used <= (IBC_HDR_W + 1)'(IBC_HDR_ENTRIES));
  a_gran_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_gran_used <= (IBC_GRANULE_W + 1)'(IBC_GRANULES));
  c_abort_by_header :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort && !link_reset_r);
  c_abort_by_link_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort && link_reset_r);
  c_cut_at_link_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) new_cut);
  c_mask_without_data :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) new_opens && !req_hdr_r.has_data);
  c_two_words_one_bank :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (o_push_first & o_push_second) != '0);
`endif

endmodule
