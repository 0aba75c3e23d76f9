module acg_fv_ibc_order
  import acg_pkg::*;
  import acg_ibc_pkg::*;
#(
    parameter  int unsigned SOURCES    = 2,
    parameter  int unsigned ENTRIES    = 4,
    parameter  int unsigned ISSUED     = 2,
    parameter  int unsigned BLOCK_BITS = 1,
    localparam int unsigned ENTRY_W    = $clog2(ENTRIES),
    localparam int unsigned ISSUED_W   = $clog2(ISSUED),
    localparam int unsigned PICK_W     = $clog2(SOURCES),
    localparam int unsigned SEQ_W      = ENTRY_W + 1,
    localparam int unsigned COUNT_W    = $clog2(ENTRIES + 1)
) (
    input logic                                     i_clk,
    input logic                                     rst_n,
    input logic                                     enq_valid,
    input logic       [     SRC_W-1:0]              enq_src,
    input logic       [   ENTRY_W-1:0]              enq_entry,
    input logic       [           1:0]              enq_kind,
    input parse_err_e                               enq_err,
    input logic                                     enq_has_data,
    input logic       [BLOCK_BITS-1:0]              enq_block,
    input logic                                     open_valid_nxt,
    input logic       [   ENTRY_W-1:0]              open_entry_nxt,
    input logic       [   ENTRIES-1:0]              aborted,
    input logic       [   EPOCH_W-1:0]              epoch,
    input logic       [   SOURCES-1:0][ADMIT_W-1:0] admit_limit,
    input logic                                     done_valid,
    input logic       [  ISSUED_W-1:0]              done_idx,
    input logic                                     irt_valid,
    input logic       [  ISSUED_W-1:0]              irt_idx,
    input logic                                     ar_ok,
    input logic                                     aw_ok,
    input logic                                     atomic_ok,
    input logic                                     job_ok,
    input logic                                     err_ok,
    input logic       [SLOT_IDX_W-1:0]              atomic_slot
);

  localparam int unsigned WORD_W = SEQ_W + 2 + $bits(parse_err_e) + 1 + BLOCK_BITS + PICK_W;

  typedef struct packed {
    logic [SEQ_W-1:0]      seq;
    logic [1:0]            kind;
    parse_err_e            err;
    logic                  has_data;
    logic [BLOCK_BITS-1:0] block;
    logic [PICK_W-1:0]     src;
  } word_t;

  logic                       hdr_ren;
  logic     [    ENTRY_W-1:0] hdr_raddr;
  word_t                      hdr_word;
  entry_t                     hdr_rdata;
  logic                       hdr_release;
  logic     [    ENTRY_W-1:0] hdr_release_idx;
  logic     [      SRC_W-1:0] hdr_release_src;
  logic                       irt_alloc;
  ctx_t                       irt_ctx;
  logic                       aw_valid;
  logic     [      SRC_W-1:0] aw_src;
  logic     [     ISSUED-1:0] irt_busy_r;
  logic     [      SRC_W-1:0] irt_src_r       [ISSUED];
  hz_kind_e                   irt_hz_r        [ISSUED];
  logic     [BLOCK_TAG_W-1:0] irt_tag_r       [ISSUED];
  word_t                      enq_word;

  acg_ibc_sched #(
      .SOURCES(SOURCES),
      .ENTRIES(ENTRIES),
      .ISSUED (ISSUED)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_enq_valid      (enq_valid),
      .i_enq_src        (enq_src),
      .i_enq_entry      (enq_entry),
      .i_open_valid_nxt (open_valid_nxt),
      .i_open_entry_nxt (open_entry_nxt),
      .i_aborted        (aborted),
      .o_hdr_ren        (hdr_ren),
      .o_hdr_raddr      (hdr_raddr),
      .i_hdr_rdata      (hdr_rdata),
      .o_hdr_release    (hdr_release),
      .o_hdr_release_idx(hdr_release_idx),
      .o_hdr_release_src(hdr_release_src),
      .o_credit_req_hdr (),
      .i_epoch          (epoch),
      .i_admit_limit    (admit_limit),
      .i_done_valid     (done_valid),
      .i_done_src       (irt_src_r[done_idx]),
      .i_done_hz        (irt_hz_r[done_idx]),
      .i_done_tag       (irt_tag_r[done_idx]),
      .i_done_idx       (done_idx),
      .i_irt_valid      (irt_valid),
      .i_irt_idx        (irt_idx),
      .o_irt_alloc      (irt_alloc),
      .o_irt_ctx        (irt_ctx),
      .i_ar_ok          (ar_ok),
      .i_aw_ok          (aw_ok),
      .i_atomic_ok      (atomic_ok),
      .i_job_ok         (job_ok),
      .i_err_ok         (err_ok),
      .o_ar_valid       (),
      .o_ar_addr        (),
      .o_ar_len         (),
      .o_aw_valid       (aw_valid),
      .o_aw_addr        (),
      .o_aw_len         (),
      .o_aw_src         (aw_src),
      .o_atomic_valid   (),
      .o_atomic_req     (),
      .i_atomic_slot    (atomic_slot),
      .o_job_valid      (),
      .o_job            (),
      .o_err_valid      (),
      .o_err_resp       (),
      .o_decerr         (),
      .o_slverr         (),
      .o_err_decerr     (),
      .o_err_slverr     (),
      .o_admit_stall    ()
  );

  // Every request of a source carries its arrival number in the tag field of its header.
  // Fields the scheduler does not look at stay zero, and the address only varies in its
  // lowest block bits, so the hazard table sees few distinct blocks.
  logic                          first_r = 1'b1;
  logic [SOURCES-1:0][SEQ_W-1:0] accepted_r;
  logic [SOURCES-1:0][SEQ_W-1:0] issued_r;
  logic [ENTRIES-1:0]            held_r;
  logic [ PICK_W-1:0]            held_src_r     [ENTRIES];
  logic [  SEQ_W-1:0]            stamp_r        [ENTRIES];
  logic [ PICK_W-1:0]            enq_pick;
  logic [ PICK_W-1:0]            release_pick;

  assign enq_pick     = PICK_W'(enq_src);
  assign release_pick = PICK_W'(hdr_release_src);

  always_comb begin
    enq_word          = '0;
    enq_word.seq      = accepted_r[enq_pick];
    enq_word.kind     = enq_kind;
    enq_word.err      = enq_err;
    enq_word.has_data = enq_has_data;
    enq_word.block    = enq_block;
    enq_word.src      = enq_pick;
  end

  acg_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(WORD_W)
  ) u_hdr_ram (
      .i_clk  (i_clk),
      .i_ren  (hdr_ren),
      .i_raddr(hdr_raddr),
      .o_rdata(hdr_word),
      .i_wen  (enq_valid),
      .i_waddr(enq_entry),
      .i_wdata(enq_word)
  );

  always_comb begin
    hdr_rdata          = '0;
    hdr_rdata.tag      = TAG_W'(hdr_word.seq);
    hdr_rdata.err      = hdr_word.err;
    hdr_rdata.has_data = hdr_word.has_data;
    hdr_rdata.src      = SRC_W'(hdr_word.src);
    hdr_rdata.addr     = ADDR_W'(hdr_word.block) << BLOCK_OFS_W;
    case (hdr_word.kind)
      2'd0: hdr_rdata.opcode = OP_READ;
      2'd1: hdr_rdata.opcode = OP_WRITE;
      2'd2: hdr_rdata.opcode = OP_ATOMIC_STORE;
      default: hdr_rdata.opcode = OP_ATOMIC_COMPARE;
    endcase
  end

  // environment
  // Header credits bound the entries held, so an arriving request always finds a free entry.
  // Local memory answers only requests issued to it, with the context they were issued with.
  always_comb begin
    if (first_r) assume (!rst_n);
    if (enq_valid) assume ((32'(enq_src) < SOURCES) && !held_r[enq_entry]);
    if (irt_valid) assume (!irt_busy_r[irt_idx]);
    if (done_valid) assume (irt_busy_r[done_idx]);
  end

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!rst_n) begin
      accepted_r <= '0;
      issued_r   <= '0;
      held_r     <= '0;
      irt_busy_r <= '0;
    end else begin
      if (enq_valid) begin
        accepted_r[enq_pick]  <= accepted_r[enq_pick] + 1'b1;
        held_r[enq_entry]     <= 1'b1;
        held_src_r[enq_entry] <= enq_pick;
        stamp_r[enq_entry]    <= accepted_r[enq_pick];
      end
      if (hdr_release) begin
        issued_r[release_pick]  <= issued_r[release_pick] + 1'b1;
        held_r[hdr_release_idx] <= 1'b0;
      end
      if (done_valid) irt_busy_r[done_idx] <= 1'b0;
      if (irt_alloc) begin
        irt_busy_r[irt_idx] <= 1'b1;
        irt_src_r[irt_idx]  <= hdr_release_src;
        irt_hz_r[irt_idx]   <= irt_ctx.hz;
        irt_tag_r[irt_idx]  <= irt_ctx.block_tag;
      end
    end
  end

  // requests waiting or in the pick pipeline, per source
  logic [SOURCES-1:0][COUNT_W+1:0] waiting;

  always_comb begin
    for (int unsigned src = 0; src < SOURCES; src++) begin
      waiting[src] = (COUNT_W + 2)'(u_dut.count_r[src]) +
          (COUNT_W + 2)'(u_dut.pk_valid_r && !u_dut.pk_fresh_r && (u_dut.pk_src_r == SRC_W'(src))) +
          (COUNT_W + 2)'(u_dut.d1_valid_r && (u_dut.d1_src_r == SRC_W'(src))) +
          (COUNT_W + 2)'(u_dut.d2_valid_r && (u_dut.d2_src_r == SRC_W'(src)));
    end
  end

  // A request is issued only while its source holds it, as the oldest request of that source
  // not yet issued, with its own header and source. Every request accepted and not issued is
  // still counted by its source.
  always_comb begin
    if (!first_r && rst_n) begin
      if (hdr_release) begin
        assert (held_r[hdr_release_idx] && (held_src_r[hdr_release_idx] == release_pick));
        assert (32'(hdr_release_src) < SOURCES);
        assert (stamp_r[hdr_release_idx] == issued_r[release_pick]);
        assert (irt_ctx.tag == TAG_W'(issued_r[release_pick]));
        assert (irt_ctx.src == hdr_release_src);
      end
      if (aw_valid) assert (hdr_release && (aw_src == hdr_release_src));
      for (int unsigned src = 0; src < SOURCES; src++) begin
        assert (32'(waiting[src]) == 32'(SEQ_W'(accepted_r[src] - issued_r[src])));
      end
    end
  end

  logic [SOURCES-1:0][SEQ_W-1:0] held_count;
  logic [SOURCES-1:0] prio;
  word_t stored[ENTRIES];

  assign prio = u_dut.u_arb.prio_r;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) stored[entry] = u_hdr_ram.mem_r[entry];
  end

  always_comb begin
    held_count = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (held_r[entry]) held_count[held_src_r[entry]] += 1'b1;
    end
  end

  // queue shape, for induction
  // The requests of a source, oldest first, sit in the pick pipeline (d2, d1, then a pick
  // that has left the source state), at the head, behind it (or on its way from the link
  // store), and then along the links. Consecutive held entries of a source are linked.
  always_comb begin
    logic [SEQ_W-1:0] front;
    logic             in_d2;
    logic             in_d1;
    logic             in_pick;
    logic             fetching;
    if (!first_r && rst_n) begin
      assert ((prio != '0) && ((prio & (prio - 1'b1)) == '0));
      if (u_dut.pk_fresh_r) begin
        assert (u_dut.pk_valid_r && (u_dut.count_r[u_dut.pk_src_r] != '0));
        assert (!u_dut.elig_r[u_dut.pk_src_r]);
      end
      if (u_dut.pk_valid_r) assert (32'(u_dut.pk_src_r) < SOURCES);
      if (u_dut.d1_valid_r) assert (32'(u_dut.d1_src_r) < SOURCES);
      if (u_dut.d2_valid_r) assert (32'(u_dut.d2_src_r) < SOURCES);
      if (u_dut.fetch_r) begin
        assert (32'(u_dut.fetch_src_r) < SOURCES);
        assert (u_dut.count_r[u_dut.fetch_src_r] > COUNT_W'(1));
        assert (!(u_dut.pk_fresh_r && (u_dut.pk_src_r == u_dut.fetch_src_r)));
      end
      if (u_dut.d1_valid_r) assert (hdr_word == u_hdr_ram.mem_r[u_dut.d1_entry_r]);
      if (u_dut.d2_valid_r) begin
        assert (u_dut.d2_ctx_r.tag == TAG_W'(stamp_r[u_dut.d2_entry_r]));
        assert (u_dut.d2_ctx_r.src == u_dut.d2_src_r);
      end

      for (int unsigned src = 0; src < SOURCES; src++) begin
        assert (held_count[src] == SEQ_W'(accepted_r[src] - issued_r[src]));
        assert (!u_dut.elig_r[src] || (u_dut.count_r[src] != '0));
        in_d2    = u_dut.d2_valid_r && (u_dut.d2_src_r == SRC_W'(src));
        in_d1    = u_dut.d1_valid_r && (u_dut.d1_src_r == SRC_W'(src));
        in_pick  = u_dut.pk_valid_r && !u_dut.pk_fresh_r && (u_dut.pk_src_r == SRC_W'(src));
        fetching = u_dut.fetch_r && (u_dut.fetch_src_r == SRC_W'(src));
        front    = issued_r[src] + SEQ_W'(in_d2) + SEQ_W'(in_d1) + SEQ_W'(in_pick);
        if (in_d2) begin
          assert (held_r[u_dut.d2_entry_r] && (held_src_r[u_dut.d2_entry_r] == PICK_W'(src)));
          assert (stamp_r[u_dut.d2_entry_r] == issued_r[src]);
        end
        if (in_d1) begin
          assert (held_r[u_dut.d1_entry_r] && (held_src_r[u_dut.d1_entry_r] == PICK_W'(src)));
          assert (stamp_r[u_dut.d1_entry_r] == issued_r[src] + SEQ_W'(in_d2));
        end
        if (in_pick) begin
          assert (held_r[u_dut.pk_entry_r] && (held_src_r[u_dut.pk_entry_r] == PICK_W'(src)));
          assert (stamp_r[u_dut.pk_entry_r] == issued_r[src] + SEQ_W'(in_d2) + SEQ_W'(in_d1));
        end
        if (u_dut.count_r[src] != '0) begin
          assert (held_r[u_dut.head_r[src]] && (held_src_r[u_dut.head_r[src]] == PICK_W'(src)));
          assert (stamp_r[u_dut.head_r[src]] == front);
        end
        if (u_dut.count_r[src] > COUNT_W'(1) && fetching) begin
          assert (held_r[u_dut.u_links.rdata_r] &&
                  (held_src_r[u_dut.u_links.rdata_r] == PICK_W'(src)));
          assert (stamp_r[u_dut.u_links.rdata_r] == front + 1'b1);
        end
        if (u_dut.count_r[src] > COUNT_W'(1) && !fetching) begin
          assert (held_r[u_dut.second_r[src]] && (held_src_r[u_dut.second_r[src]] == PICK_W'(src)));
          assert (stamp_r[u_dut.second_r[src]] == front + 1'b1);
        end
        if (accepted_r[src] != issued_r[src]) begin
          assert (held_r[u_dut.tail_r[src]] && (held_src_r[u_dut.tail_r[src]] == PICK_W'(src)));
          assert (stamp_r[u_dut.tail_r[src]] == accepted_r[src] - 1'b1);
        end
      end

      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (held_r[entry]) begin
          assert (32'(held_src_r[entry]) < SOURCES);
          assert (SEQ_W'(stamp_r[entry] - issued_r[held_src_r[entry]]) <
                  SEQ_W'(accepted_r[held_src_r[entry]] - issued_r[held_src_r[entry]]));
          assert (stored[entry].seq == stamp_r[entry]);
          assert (stored[entry].src == held_src_r[entry]);
          for (int unsigned other = 0; other < ENTRIES; other++) begin
            if (other != entry && held_r[other] && (held_src_r[other] == held_src_r[entry])) begin
              assert (stamp_r[other] != stamp_r[entry]);
              if (stamp_r[other] == stamp_r[entry] + 1'b1) begin
                assert (u_dut.u_links.mem_r[entry] == ENTRY_W'(other));
              end
            end
          end
        end
      end
    end
  end

endmodule
