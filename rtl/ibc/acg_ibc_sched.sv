module acg_ibc_sched
  import acg_pkg::*;
  import acg_ibc_pkg::*;
#(
    parameter  int unsigned SOURCES  = NUM_SOURCES,
    parameter  int unsigned ENTRIES  = IBC_HDR_ENTRIES,
    parameter  int unsigned ISSUED   = IBC_IRT_ENTRIES,
    localparam int unsigned ENTRY_W  = $clog2(ENTRIES),
    localparam int unsigned ISSUED_W = $clog2(ISSUED)
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_enq_valid,
    input  logic        [      SRC_W-1:0]              i_enq_src,
    input  logic        [    ENTRY_W-1:0]              i_enq_entry,
    input  logic                                       i_open_valid_nxt,
    input  logic        [    ENTRY_W-1:0]              i_open_entry_nxt,
    input  logic        [    ENTRIES-1:0]              i_aborted,
    output logic                                       o_hdr_ren,
    output logic        [    ENTRY_W-1:0]              o_hdr_raddr,
    input  entry_t                                     i_hdr_rdata,
    output logic                                       o_hdr_release,
    output logic        [    ENTRY_W-1:0]              o_hdr_release_idx,
    output logic        [      SRC_W-1:0]              o_hdr_release_src,
    output logic                                       o_credit_req_hdr,
    input  logic        [    EPOCH_W-1:0]              i_epoch,
    input  logic                                       i_link_reset,
    input  logic        [    SOURCES-1:0][ADMIT_W-1:0] i_admit_limit,
    input  logic                                       i_done_valid,
    input  logic        [      SRC_W-1:0]              i_done_src,
    input  hz_kind_e                                   i_done_hz,
    input  logic        [BLOCK_TAG_W-1:0]              i_done_tag,
    input  logic        [   ISSUED_W-1:0]              i_done_idx,
    input  logic                                       i_irt_valid,
    input  logic        [   ISSUED_W-1:0]              i_irt_idx,
    output logic                                       o_irt_alloc,
    output ctx_t                                       o_irt_ctx,
    input  logic                                       i_ar_ok,
    input  logic                                       i_aw_ok,
    input  logic                                       i_atomic_ok,
    input  logic                                       i_job_ok,
    input  logic                                       i_err_ok,
    output logic                                       o_ar_valid,
    output logic        [     ADDR_W-1:0]              o_ar_addr,
    output logic                                       o_ar_len,
    output logic                                       o_aw_valid,
    output logic        [     ADDR_W-1:0]              o_aw_addr,
    output logic                                       o_aw_len,
    output logic        [      SRC_W-1:0]              o_aw_src,
    output logic                                       o_atomic_valid,
    output atomic_req_t                                o_atomic_req,
    input  logic        [ SLOT_IDX_W-1:0]              i_atomic_slot,
    output logic                                       o_job_valid,
    output job_t                                       o_job,
    output logic                                       o_err_valid,
    output logic        [ AXI_RESP_W-1:0]              o_err_resp,
    output logic                                       o_decerr,
    output logic                                       o_slverr,
    output err_report_t                                o_err_decerr,
    output err_report_t                                o_err_slverr,
    output logic        [    SOURCES-1:0]              o_admit_stall
);

  // error log causes
  localparam logic [ERR_CAUSE_W-1:0] DEC_CAUSE_NODE = 4'd2;
  localparam logic [ERR_CAUSE_W-1:0] SLV_CAUSE_ILLEGAL = 4'd1;
  localparam logic [ERR_CAUSE_W-1:0] SLV_CAUSE_CUT = 4'd2;

  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned INFL_W = ADMIT_W + 1;
  localparam int unsigned PICK_W = $clog2(SOURCES);

  typedef enum logic [2:0] {
    K_READ   = 3'd0,
    K_WRITE  = 3'd1,
    K_ATOMIC = 3'd2,
    K_ERROR  = 3'd3,
    K_DROP   = 3'd4
  } kind_e;

  // source queues
  logic [SOURCES-1:0][ENTRY_W-1:0] head_r;
  logic [SOURCES-1:0][ENTRY_W-1:0] head_nxt;
  logic [SOURCES-1:0][ENTRY_W-1:0] second_r;
  logic [SOURCES-1:0][ENTRY_W-1:0] second_nxt;
  logic [SOURCES-1:0][ENTRY_W-1:0] tail_r;
  logic [SOURCES-1:0][COUNT_W-1:0] count_r;
  logic [SOURCES-1:0][COUNT_W-1:0] count_nxt;
  logic [SOURCES-1:0][INFL_W-1:0] infl_r;
  logic [SOURCES-1:0][INFL_W-1:0] infl_nxt;
  logic [SOURCES-1:0] wait_r;
  logic [SOURCES-1:0] wait_nxt;
  logic [SOURCES-1:0][WAKE_W-1:0] wait_tag_r;
  logic [SOURCES-1:0][WAKE_W-1:0] wait_tag_nxt;
  logic [SOURCES-1:0][COUNT_W-1:0] old_r;
  logic [SOURCES-1:0][COUNT_W-1:0] old_nxt;
  logic link_reset_r;
  logic [SOURCES-1:0] elig_r;
  logic [SOURCES-1:0] elig_nxt;
  logic enq_live;

  // queue links
  logic link_wen;
  logic link_ren;
  logic [ENTRY_W-1:0] link_raddr;
  logic [ENTRY_W-1:0] link_rdata;
  logic fetch_r;
  logic [SRC_W-1:0] fetch_src_r;

  // pick pipeline
  logic pick_en;
  logic pick_any;
  logic [SOURCES-1:0] pick_grant;
  logic [PICK_W-1:0] pick_src;
  logic pk_valid_r;
  logic pk_fresh_r;
  logic [SRC_W-1:0] pk_src_r;
  logic [ENTRY_W-1:0] pk_entry_r;
  logic [ENTRY_W-1:0] pk_entry;
  logic pk_cancel;
  logic fresh_update;

  logic d1_valid_r;
  logic [SRC_W-1:0] d1_src_r;
  logic [ENTRY_W-1:0] d1_entry_r;
  logic d1_cancel;
  logic d1_aborted;

  logic d2_valid_r;
  logic [SRC_W-1:0] d2_src_r;
  logic [ENTRY_W-1:0] d2_entry_r;
  kind_e d2_kind_r;
  ctx_t d2_ctx_r;
  job_t d2_job_r;
  logic d2_has_data_r;
  parse_err_e d2_err_r;
  logic d2_aborted_r;
  logic [NODE_W-1:0] d2_dst_r;
  logic d2_first_word;
  logic d2_last_word;
  txn_hdr_t err_hdr;
  logic new_decerr;
  logic new_slverr;
  logic credit_hdr_r;
  err_report_t decerr_report_r;
  err_report_t slverr_report_r;
  logic [SOURCES-1:0] admit_stall_r;

  kind_e d1_kind;
  parse_err_e d1_err;
  logic d1_has_data;
  logic [NODE_W-1:0] d1_dst;
  ctx_t d1_ctx;
  job_t d1_job;

  logic write_busy;
  logic atomic_busy;
  logic hazard;
  logic resources_ok;
  logic stall;
  logic adv;
  logic resolve;
  logic squash;
  logic issue;
  logic drop;
  logic dec_wakes;
  logic [1:0] squash_extra;

  // pick: round robin over eligible sources
  acg_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (elig_r),
      .i_advance  (pick_en),
      .o_valid    (pick_any),
      .o_grant    (pick_grant),
      .o_grant_idx(pick_src)
  );

  assign pick_en       = (!pk_valid_r || adv) && !squash;

  // the source state moves in the first cycle of a pick
  assign pk_entry      = pk_fresh_r ? head_r[pk_src_r] : pk_entry_r;
  assign pk_cancel     = squash && pk_valid_r && (pk_src_r == d2_src_r);
  assign fresh_update  = pk_valid_r && pk_fresh_r && !pk_cancel;
  assign d1_cancel     = squash && d1_valid_r && (d1_src_r == d2_src_r);
  assign squash_extra  = 2'(d1_cancel) + 2'(pk_cancel && !pk_fresh_r);

  assign d1_aborted    = i_aborted[d1_entry_r];
  assign d2_first_word = d2_ctx_r.first_chunk[CHUNK_W-1];
  assign d2_last_word  = d2_ctx_r.last_chunk[CHUNK_W-1];

  assign o_hdr_ren     = adv && pk_valid_r;
  assign o_hdr_raddr   = pk_entry;

  // decode
  always_comb begin
    entry_t entry;
    logic [BLOCK_OFS_W-1:0] stop;
    entry  = i_hdr_rdata;
    stop   = entry.addr[BLOCK_OFS_W-1:0] + entry.len_m1;
    d1_err = entry.err;
    if (d1_aborted) d1_err = ERR_SLV;
    if (entry.epoch != i_epoch) d1_kind = K_DROP;
    else if (d1_err != ERR_NONE) d1_kind = K_ERROR;
    else if (entry.opcode == OP_READ) d1_kind = K_READ;
    else if (entry.opcode == OP_WRITE) d1_kind = K_WRITE;
    else d1_kind = K_ATOMIC;

    d1_ctx.epoch = entry.epoch;
    d1_ctx.hz = (d1_kind == K_WRITE) ? HZ_WRITE : (d1_kind == K_ATOMIC) ? HZ_ATOMIC : HZ_NONE;
    d1_ctx.block_tag = block_tag(entry.addr[ADDR_W-1:BLOCK_OFS_W]);
    d1_ctx.atop = entry.atop;
    d1_ctx.size = entry.size;
    d1_ctx.last_chunk = entry.last_chunk;
    d1_ctx.first_chunk = entry.first_chunk;
    d1_ctx.len_m1 = entry.len_m1;
    d1_ctx.addr = entry.addr;
    d1_ctx.gen = entry.gen;
    d1_ctx.tag = entry.tag;
    d1_ctx.src = entry.src;
    d1_ctx.opcode = entry.opcode;

    d1_has_data = entry.has_data;
    d1_dst = entry.dst;
    d1_job.kind = (d1_kind == K_WRITE) ? JOB_WRITE : (d1_kind == K_ATOMIC) ? JOB_OPND : JOB_DROP;
    d1_job.granule = entry.granule;
    d1_job.first_word = (d1_kind == K_ATOMIC) ? entry.addr[BLOCK_OFS_W-1] :
        entry.first_chunk[CHUNK_W-1];
    d1_job.last_word = (d1_kind == K_ATOMIC) ? entry.addr[BLOCK_OFS_W-1] :
        entry.last_chunk[CHUNK_W-1];
    d1_job.has_mask = entry.has_mask;
    d1_job.start = entry.addr[BLOCK_OFS_W-1:0];
    d1_job.stop = stop;
    d1_job.slot = '0;
    d1_job.credit = 1'b1;
    d1_job.epoch = entry.epoch;
  end

  // hazard table
  acg_ibc_hazard #(
      .ENTRIES(ISSUED)
  ) u_hazard (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_lookup     (d2_ctx_r.block_tag),
      .o_write_busy (write_busy),
      .o_atomic_busy(atomic_busy),
      .i_insert     (issue && (d2_ctx_r.hz != HZ_NONE)),
      .i_insert_idx (i_irt_idx),
      .i_insert_kind(d2_ctx_r.hz),
      .i_insert_tag (d2_ctx_r.block_tag),
      .i_remove     (i_done_valid && (i_done_hz != HZ_NONE)),
      .i_remove_idx (i_done_idx)
  );

  // issue decision
  // a stall never waits on the hazard lookup, so that lookup stays off the stall path
  always_comb begin
    case (d2_kind_r)
      K_READ: begin
        hazard       = write_busy || atomic_busy;
        resources_ok = i_irt_valid && i_ar_ok;
      end
      K_WRITE: begin
        hazard       = atomic_busy;
        resources_ok = i_irt_valid && i_aw_ok;
      end
      K_ATOMIC: begin
        hazard       = write_busy || atomic_busy;
        resources_ok = i_irt_valid && i_atomic_ok;
      end
      K_DROP: begin
        hazard       = 1'b0;
        resources_ok = !d2_has_data_r || i_job_ok;
      end
      default: begin
        hazard       = 1'b0;
        resources_ok = i_irt_valid && i_err_ok && (!d2_has_data_r || i_job_ok);
      end
    endcase
  end

  assign stall             = d2_valid_r && !resources_ok;
  assign adv               = !stall;
  assign resolve           = d2_valid_r && adv;
  assign squash            = resolve && hazard;
  assign issue             = resolve && !hazard;
  assign drop              = resolve && (d2_kind_r == K_DROP);

  // issue outputs
  assign o_hdr_release     = issue;
  assign o_hdr_release_idx = d2_entry_r;
  assign o_hdr_release_src = d2_src_r;
  assign o_credit_req_hdr  = credit_hdr_r;
  assign o_irt_alloc       = issue && !drop;
  assign o_irt_ctx         = d2_ctx_r;

  assign o_ar_valid        = issue && (d2_kind_r == K_READ);
  assign o_ar_addr         = {d2_ctx_r.addr[ADDR_W-1:BLOCK_OFS_W], d2_first_word, 7'd0};
  assign o_ar_len          = d2_last_word && !d2_first_word;

  assign o_aw_valid        = issue && (d2_kind_r == K_WRITE);
  assign o_aw_addr         = o_ar_addr;
  assign o_aw_len          = o_ar_len;
  assign o_aw_src          = d2_ctx_r.src;

  assign o_atomic_valid    = issue && (d2_kind_r == K_ATOMIC);
  assign o_atomic_req.irt  = IRT_W'(i_irt_idx);
  assign o_atomic_req.addr = d2_ctx_r.addr;
  assign o_atomic_req.size = d2_ctx_r.size;
  assign o_atomic_req.atop = d2_ctx_r.atop;

  always_comb begin
    o_job = d2_job_r;
    if (d2_kind_r == K_ATOMIC) o_job.slot = i_atomic_slot;
  end
  assign o_job_valid = issue && (d2_kind_r inside {K_WRITE, K_ATOMIC} || d2_has_data_r);

  assign o_err_valid = issue && (d2_kind_r == K_ERROR);
  assign o_err_resp  = (d2_err_r == ERR_DEC) ? RESP_DECERR : RESP_SLVERR;
  // error events count only answers that go to the current link
  assign new_decerr  = o_err_valid && (d2_err_r == ERR_DEC) && (d2_ctx_r.epoch == i_epoch);
  assign new_slverr  = o_err_valid && (d2_err_r != ERR_DEC) && (d2_ctx_r.epoch == i_epoch);

  assign dec_wakes   = i_done_valid && (i_done_hz != HZ_NONE);

  // error reports carry the request header as received
  always_comb begin
    err_hdr             = '0;
    err_hdr.vc          = VC_REQ;
    err_hdr.opcode      = d2_ctx_r.opcode;
    err_hdr.src         = d2_ctx_r.src;
    err_hdr.dst         = d2_dst_r;
    err_hdr.tag         = d2_ctx_r.tag;
    err_hdr.gen         = d2_ctx_r.gen;
    err_hdr.addr        = d2_ctx_r.addr;
    err_hdr.len_m1      = d2_ctx_r.len_m1;
    err_hdr.first_chunk = d2_ctx_r.first_chunk;
    err_hdr.last_chunk  = d2_ctx_r.last_chunk;
    err_hdr.has_data    = d2_has_data_r;
    err_hdr.has_mask    = d2_job_r.has_mask;
    err_hdr.size        = d2_ctx_r.size;
    err_hdr.atop        = d2_ctx_r.atop;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decerr_report_r.valid <= 1'b0;
      slverr_report_r.valid <= 1'b0;
    end else begin
      decerr_report_r.valid <= new_decerr;
      slverr_report_r.valid <= new_slverr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_decerr) begin
      decerr_report_r.cause <= DEC_CAUSE_NODE;
      decerr_report_r.slot  <= '0;
      decerr_report_r.data  <= err_hdr;
    end
    if (new_slverr) begin
      slverr_report_r.cause <= d2_aborted_r ? SLV_CAUSE_CUT : SLV_CAUSE_ILLEGAL;
      slverr_report_r.slot  <= '0;
      slverr_report_r.data  <= err_hdr;
    end
  end

  assign o_decerr     = decerr_report_r.valid;
  assign o_slverr     = slverr_report_r.valid;
  assign o_err_decerr = decerr_report_r;
  assign o_err_slverr = slverr_report_r;

  // a source with a queued request that its admission limit holds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admit_stall_r <= '0;
    end else begin
      for (int unsigned src = 0; src < SOURCES; src++) begin
        admit_stall_r[src] <= (count_r[src] != '0) && (old_r[src] == '0) &&
            (infl_r[src] >= INFL_W'(i_admit_limit[src]));
      end
    end
  end

  assign o_admit_stall = admit_stall_r;

  // credit return, registered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) credit_hdr_r <= 1'b0;
    else credit_hdr_r <= issue && (d2_ctx_r.epoch == i_epoch);
  end

  // source state
  // Each source works out its own next state from the events that name it, so no event
  // rewrites the whole array.
  always_comb begin
    logic [ENTRY_W-1:0] refill;
    logic [2:0] squash_add;
    logic wake_blocked;
    if (d1_cancel) refill = d1_entry_r;
    else refill = pk_entry_r;
    squash_add   = 3'd1 + 3'(squash_extra);
    wake_blocked = dec_wakes && (i_done_tag == d2_ctx_r.block_tag);

    for (int unsigned src = 0; src < SOURCES; src++) begin
      logic pick_here;
      logic fetch_here;
      logic enq_here;
      logic done_here;
      logic drop_here;
      logic squash_here;
      logic [COUNT_W-1:0] left;
      logic [ENTRY_W-1:0] head_after;
      logic [ENTRY_W-1:0] second_after;

      pick_here    = fresh_update && (pk_src_r == SRC_W'(src));
      fetch_here   = fetch_r && (fetch_src_r == SRC_W'(src));
      enq_here     = i_enq_valid && (i_enq_src == SRC_W'(src));
      done_here    = i_done_valid && (i_done_src == SRC_W'(src));
      drop_here    = drop && (d2_src_r == SRC_W'(src));
      squash_here  = squash && (d2_src_r == SRC_W'(src));

      // pick, link fetch and arrival
      left         = count_r[src] - COUNT_W'(pick_here);
      head_after   = pick_here ? second_r[src] : head_r[src];
      second_after = fetch_here ? link_rdata : second_r[src];
      if (enq_here && (left == '0)) head_after = i_enq_entry;
      if (enq_here && (left == COUNT_W'(1))) second_after = i_enq_entry;

      // a squashed source restarts at its blocked entry, followed by the younger picks it cancels
      head_nxt[src] = squash_here ? d2_entry_r : head_after;
      if (squash_here && (d1_cancel || (pk_cancel && !pk_fresh_r))) second_nxt[src] = refill;
      else if (squash_here) second_nxt[src] = head_after;
      else second_nxt[src] = second_after;

      count_nxt[src] = count_r[src] - COUNT_W'(pick_here) + COUNT_W'(enq_here) +
          (squash_here ? COUNT_W'(squash_add) : '0);
      infl_nxt[src] = infl_r[src] + INFL_W'(pick_here) - INFL_W'(done_here) -
          INFL_W'(drop_here) - (squash_here ? INFL_W'(squash_add) : '0);

      // Every request queued when the link resets is older than the link, and the picks count
      // those at the front of each queue down.
      if (link_reset_r) old_nxt[src] = count_nxt[src];
      else old_nxt[src] = old_r[src] - COUNT_W'(pick_here && (old_r[src] != '0));

      // a dropped head takes its wait with it
      wait_nxt[src] = wait_r[src] && !drop_here &&
          !(dec_wakes && (i_done_tag[WAKE_W-1:0] == wait_tag_r[src]));
      wait_tag_nxt[src] = wait_tag_r[src];
      if (squash_here && !wake_blocked) begin
        wait_nxt[src]     = 1'b1;
        wait_tag_nxt[src] = d2_ctx_r.block_tag[WAKE_W-1:0];
      end
    end
  end

  // Older requests are picked whatever their admission limit or hazard, because they are only
  // dropped, and a held one must not keep its buffers from the next link.
  always_comb begin
    for (int unsigned src = 0; src < SOURCES; src++) begin
      elig_nxt[src] = !(pick_en && pick_grant[src]) && (count_nxt[src] != '0) &&
          !(i_open_valid_nxt && (head_nxt[src] == i_open_entry_nxt)) &&
          ((old_nxt[src] != '0) ||
           (!wait_nxt[src] && (infl_nxt[src] < INFL_W'(i_admit_limit[src]))));
    end
  end

  assign enq_live = (count_r[i_enq_src] != '0) || (pk_valid_r && pk_src_r == i_enq_src) ||
      (d1_valid_r && d1_src_r == i_enq_src) || (d2_valid_r && d2_src_r == i_enq_src);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r       <= '0;
      second_r     <= '0;
      tail_r       <= '0;
      count_r      <= '0;
      infl_r       <= '0;
      wait_r       <= '0;
      wait_tag_r   <= '0;
      elig_r       <= '0;
      old_r        <= '0;
      link_reset_r <= 1'b0;
    end else begin
      head_r       <= head_nxt;
      second_r     <= second_nxt;
      count_r      <= count_nxt;
      infl_r       <= infl_nxt;
      wait_r       <= wait_nxt;
      wait_tag_r   <= wait_tag_nxt;
      elig_r       <= elig_nxt;
      old_r        <= old_nxt;
      link_reset_r <= i_link_reset;
      if (i_enq_valid) tail_r[i_enq_src] <= i_enq_entry;
    end
  end

  // links are written only behind a live tail, so a recycled entry is never relinked. the head
  // and the entry behind it are kept per source, and a pick from a source of three or more
  // reads the link behind the new head, which lands before the source can be picked again. the
  // read starts before a squash is known and is dropped when the pick is cancelled.
  assign link_wen   = i_enq_valid && enq_live;
  assign link_ren   = pk_valid_r && pk_fresh_r && (count_r[pk_src_r] > COUNT_W'(2));
  assign link_raddr = second_r[pk_src_r];

  acg_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_links (
      .i_clk  (i_clk),
      .i_ren  (link_ren),
      .i_raddr(link_raddr),
      .o_rdata(link_rdata),
      .i_wen  (link_wen),
      .i_waddr(tail_r[i_enq_src]),
      .i_wdata(i_enq_entry)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_r     <= 1'b0;
      fetch_src_r <= '0;
    end else begin
      fetch_r     <= link_ren && !pk_cancel;
      fetch_src_r <= pk_src_r;
    end
  end

  // pipeline registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pk_valid_r    <= 1'b0;
      pk_fresh_r    <= 1'b0;
      pk_src_r      <= '0;
      pk_entry_r    <= '0;
      d1_valid_r    <= 1'b0;
      d1_src_r      <= '0;
      d1_entry_r    <= '0;
      d2_valid_r    <= 1'b0;
      d2_src_r      <= '0;
      d2_entry_r    <= '0;
      d2_kind_r     <= K_ERROR;
      d2_has_data_r <= 1'b0;
      d2_err_r      <= ERR_NONE;
      d2_aborted_r  <= 1'b0;
      d2_dst_r      <= '0;
      d2_ctx_r      <= '0;
      d2_job_r      <= '0;
    end else begin
      if (pick_en && pick_any) begin
        pk_valid_r <= 1'b1;
        pk_fresh_r <= 1'b1;
        pk_src_r   <= SRC_W'(pick_src);
      end else if (adv || pk_cancel) begin
        pk_valid_r <= 1'b0;
        pk_fresh_r <= 1'b0;
      end else begin
        pk_fresh_r <= 1'b0;
      end
      pk_entry_r <= pk_entry;

      if (adv) begin
        d1_valid_r <= pk_valid_r && !pk_cancel;
        d1_src_r   <= pk_src_r;
        d1_entry_r <= pk_entry;
        d2_valid_r <= d1_valid_r && !d1_cancel;
        if (d1_valid_r) begin
          d2_src_r      <= d1_src_r;
          d2_entry_r    <= d1_entry_r;
          d2_kind_r     <= d1_kind;
          d2_has_data_r <= d1_has_data;
          d2_err_r      <= d1_err;
          d2_aborted_r  <= d1_aborted;
          d2_dst_r      <= d1_dst;
          d2_ctx_r      <= d1_ctx;
          d2_job_r      <= d1_job;
        end
      end else if (i_link_reset && d2_valid_r) begin
        // a request held here through the link reset is then older than the link
        d2_kind_r     <= K_DROP;
        d2_ctx_r.hz   <= HZ_NONE;
        d2_job_r.kind <= JOB_DROP;
      end
    end
  end

`ifndef SYNTHESIS
  a_count_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fresh_update |-> count_r[pk_src_r] != '0);
  a_infl_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> infl_r[i_done_src] != '0);
  a_pick_needs_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_en && pick_any |-> !pk_valid_r || adv);
  a_irt_on_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irt_alloc |-> i_irt_valid);
  a_squash_memory_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      squash |-> d2_kind_r inside {K_READ, K_WRITE, K_ATOMIC});
  a_drop_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drop |-> infl_r[d2_src_r] > INFL_W'(i_done_valid && (i_done_src == d2_src_r)));
  for (genvar src = 0; src < SOURCES; src++) begin : g_old_count
    a_old_within_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) old_r[src] <= count_r[src]);
  end
  c_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop);
  c_drop_past_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      fresh_update && (old_r[pk_src_r] != '0) &&
      (infl_r[pk_src_r] >= INFL_W'(i_admit_limit[pk_src_r])));
  c_drop_held_at_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_link_reset && stall);
  c_squash :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) squash);
  c_squash_cancels_younger :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) squash && (d1_cancel || pk_cancel));
  c_squash_with_enqueue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      squash && i_enq_valid && (i_enq_src == d2_src_r));
  c_enqueue_while_picked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      fresh_update && i_enq_valid && (i_enq_src == pk_src_r) && (count_r[pk_src_r] == 1));
  a_fetch_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_r |-> count_r[fetch_src_r] > COUNT_W'(1));
  a_no_pick_on_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_r |-> !(fresh_update && pk_src_r == fetch_src_r));
  a_link_ports_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      link_ren && link_wen |-> link_raddr != tail_r[i_enq_src]);
  c_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stall);
  c_fetch_with_squash :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fetch_r && squash &&
      (fetch_src_r == d2_src_r));

`endif

`ifndef SYNTHESIS
  `define ACG_SHADOW
`elsif FORMAL
  `define ACG_SHADOW
`endif

`ifdef ACG_SHADOW
  // arrival numbers per source
  localparam int unsigned ARRIVAL_W = ENTRY_W + 1;
  logic [SOURCES-1:0][ARRIVAL_W-1:0] accepted_r;
  logic [SOURCES-1:0][ARRIVAL_W-1:0] released_r;
  logic [ENTRIES-1:0] held_r;
  logic [ENTRIES-1:0][SRC_W-1:0] held_src_r;
  logic [ENTRIES-1:0][ARRIVAL_W-1:0] arrival_r;
  logic [ENTRY_W-1:0] read_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
      released_r <= '0;
      held_r     <= '0;
    end else begin
      if (i_enq_valid) begin
        accepted_r[i_enq_src]   <= accepted_r[i_enq_src] + 1'b1;
        held_r[i_enq_entry]     <= 1'b1;
        held_src_r[i_enq_entry] <= i_enq_src;
        arrival_r[i_enq_entry]  <= accepted_r[i_enq_src];
      end
      if (o_hdr_release) begin
        released_r[o_hdr_release_src] <= released_r[o_hdr_release_src] + 1'b1;
        held_r[o_hdr_release_idx]     <= 1'b0;
      end
    end
  end

  // entry whose header the read port returns
  always_ff @(posedge i_clk) begin
    if (o_hdr_ren) read_entry_r <= o_hdr_raddr;
  end

  // requests of each source in the queue or the pick pipeline
  logic [SOURCES-1:0][ARRIVAL_W-1:0] pending;

  always_comb begin
    for (int unsigned src = 0; src < SOURCES; src++) begin
      pending[src] = ARRIVAL_W'(count_r[src]) +
          ARRIVAL_W'(pk_valid_r && !pk_fresh_r && (pk_src_r == SRC_W'(src))) +
          ARRIVAL_W'(d1_valid_r && (d1_src_r == SRC_W'(src))) +
          ARRIVAL_W'(d2_valid_r && (d2_src_r == SRC_W'(src)));
    end
  end

`ifndef SYNTHESIS
  a_enq_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enq_valid |-> !held_r[i_enq_entry]);
  a_issue_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hdr_release |-> held_r[o_hdr_release_idx] &&
      (held_src_r[o_hdr_release_idx] == o_hdr_release_src));
  a_issue_in_arrival_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hdr_release |-> arrival_r[o_hdr_release_idx] == released_r[o_hdr_release_src]);
  a_issue_own_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hdr_release |-> o_irt_ctx.src == o_hdr_release_src);
  a_header_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) d1_valid_r |-> d1_entry_r == read_entry_r);
  for (genvar src = 0; src < SOURCES; src++) begin : g_counted
    a_source_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pending[src] == accepted_r[src] - released_r[src]);
  end
  a_write_own_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid |-> o_hdr_release && (o_aw_src == o_hdr_release_src));
  a_write_when_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_aw_valid |-> i_aw_ok);

  // a pick that the older count let past its limit decodes as older
  logic pick_old_r;
  logic pick_old;
  logic d1_old_r;

  assign pick_old = pk_fresh_r ? (old_r[pk_src_r] != '0) : pick_old_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_old_r <= 1'b0;
      d1_old_r   <= 1'b0;
    end else begin
      pick_old_r <= pick_old;
      if (adv) d1_old_r <= pick_old;
    end
  end

  a_old_pick_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      d1_valid_r && d1_old_r |-> d1_kind == K_DROP);
`endif

`ifdef FORMAL
  // issue order
  always_comb begin
    if (i_rst_n) begin
      if (o_hdr_release) begin
        f_issue_held :
        assert (held_r[o_hdr_release_idx] && (held_src_r[o_hdr_release_idx] == o_hdr_release_src));
        f_issue_source : assert (32'(o_hdr_release_src) < SOURCES);
        f_issue_in_arrival_order :
        assert (arrival_r[o_hdr_release_idx] == released_r[o_hdr_release_src]);
        f_issue_own_header : assert (o_irt_ctx.src == o_hdr_release_src);
      end
      f_write_own_source :
      assert (!o_aw_valid || (o_hdr_release && (o_aw_src == o_hdr_release_src)));
      f_write_when_ok : assert (!o_aw_valid || i_aw_ok);
    end
  end

  for (genvar src = 0; src < SOURCES; src++) begin : g_formal_counted
    always_comb begin
      if (i_rst_n) begin
        f_source_counted : assert (pending[src] == ARRIVAL_W'(accepted_r[src] - released_r[src]));
      end
    end
  end

  // queue shape, for induction
  // The requests of a source, oldest first, sit in the pick pipeline (d2, d1, then a pick that
  // has left the source state), at the head, behind it (or on its way from the link store), and
  // then along the links. Consecutive held entries of a source are linked.
  logic [SOURCES-1:0][ARRIVAL_W-1:0] held_count;

  always_comb begin
    held_count = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (held_r[entry]) held_count[held_src_r[entry]] += 1'b1;
    end
  end

  always_comb begin
    logic [ARRIVAL_W-1:0] front;
    logic in_d2;
    logic in_d1;
    logic in_pick;
    logic fetching;
    if (i_rst_n) begin
      if (pk_fresh_r) begin
        assert (pk_valid_r && (count_r[pk_src_r] != '0));
        assert (!elig_r[pk_src_r]);
      end
      if (pk_valid_r) assert (32'(pk_src_r) < SOURCES);
      if (d1_valid_r) begin
        assert (32'(d1_src_r) < SOURCES);
        assert (d1_entry_r == read_entry_r);
      end
      if (d2_valid_r) begin
        assert (32'(d2_src_r) < SOURCES);
        assert (d2_ctx_r.src == d2_src_r);
      end
      if (fetch_r) begin
        assert (32'(fetch_src_r) < SOURCES);
        assert (count_r[fetch_src_r] > COUNT_W'(1));
        assert (!(pk_fresh_r && (pk_src_r == fetch_src_r)));
      end

      for (int unsigned src = 0; src < SOURCES; src++) begin
        assert (held_count[src] == ARRIVAL_W'(accepted_r[src] - released_r[src]));
        assert (!elig_r[src] || (count_r[src] != '0));
        in_d2    = d2_valid_r && (d2_src_r == SRC_W'(src));
        in_d1    = d1_valid_r && (d1_src_r == SRC_W'(src));
        in_pick  = pk_valid_r && !pk_fresh_r && (pk_src_r == SRC_W'(src));
        fetching = fetch_r && (fetch_src_r == SRC_W'(src));
        front    = released_r[src] + ARRIVAL_W'(in_d2) + ARRIVAL_W'(in_d1) + ARRIVAL_W'(in_pick);
        if (in_d2) begin
          assert (held_r[d2_entry_r] && (held_src_r[d2_entry_r] == SRC_W'(src)));
          assert (arrival_r[d2_entry_r] == released_r[src]);
        end
        if (in_d1) begin
          assert (held_r[d1_entry_r] && (held_src_r[d1_entry_r] == SRC_W'(src)));
          assert (arrival_r[d1_entry_r] == released_r[src] + ARRIVAL_W'(in_d2));
        end
        if (in_pick) begin
          assert (held_r[pk_entry_r] && (held_src_r[pk_entry_r] == SRC_W'(src)));
          assert (arrival_r[pk_entry_r] == released_r[src] + ARRIVAL_W'(in_d2) + ARRIVAL_W'(in_d1));
        end
        if (count_r[src] != '0) begin
          assert (held_r[head_r[src]] && (held_src_r[head_r[src]] == SRC_W'(src)));
          assert (arrival_r[head_r[src]] == front);
        end
        if ((count_r[src] > COUNT_W'(1)) && fetching) begin
          assert (held_r[u_links.rdata_r] && (held_src_r[u_links.rdata_r] == SRC_W'(src)));
          assert (arrival_r[u_links.rdata_r] == front + 1'b1);
        end
        if ((count_r[src] > COUNT_W'(1)) && !fetching) begin
          assert (held_r[second_r[src]] && (held_src_r[second_r[src]] == SRC_W'(src)));
          assert (arrival_r[second_r[src]] == front + 1'b1);
        end
        if (accepted_r[src] != released_r[src]) begin
          assert (held_r[tail_r[src]] && (held_src_r[tail_r[src]] == SRC_W'(src)));
          assert (arrival_r[tail_r[src]] == accepted_r[src] - 1'b1);
        end
      end

      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (held_r[entry]) begin
          assert (32'(held_src_r[entry]) < SOURCES);
          assert (ARRIVAL_W'(arrival_r[entry] - released_r[held_src_r[entry]]) <
                  ARRIVAL_W'(accepted_r[held_src_r[entry]] - released_r[held_src_r[entry]]));
          for (int unsigned other = 0; other < ENTRIES; other++) begin
            if ((other != entry) && held_r[other] && (held_src_r[other] == held_src_r[entry])) begin
              assert (arrival_r[other] != arrival_r[entry]);
              if (arrival_r[other] == arrival_r[entry] + 1'b1) begin
                assert (u_links.mem_r[entry] == ENTRY_W'(other));
              end
            end
          end
        end
      end
    end
  end
`endif

  `undef ACG_SHADOW
`endif

endmodule
