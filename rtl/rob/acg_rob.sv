module acg_rob
  import acg_pkg::*;
  import acg_rob_pkg::*;
#(
    localparam int unsigned ID_W = AXI_ID_MAX_W,
    localparam int unsigned WORDS = WORDS_PER_GRANULE,
    localparam int unsigned R_RELEASE_DEPTH = 2,
    localparam int unsigned B_RELEASE_DEPTH = 4
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    output logic                               o_tag_valid,
    output logic           [        TAG_W-1:0] o_tag,
    output logic           [        GEN_W-1:0] o_tag_gen,
    output logic                               o_granule_valid,
    output logic           [ROB_GRANULE_W-1:0] o_granule,
    input  logic                               i_alloc_valid,
    input  alloc_t                             i_alloc,
    input  logic                               i_rsp_hdr_valid,
    input  txn_hdr_t                           i_rsp_hdr,
    input  slot_info_vec_t                     i_rsp_info,
    input  logic           [        PAY_W-1:0] i_slots,
    output logic                               o_s_rvalid,
    output logic           [         ID_W-1:0] o_s_rid,
    output logic           [   AXI_DATA_W-1:0] o_s_rdata,
    output logic           [   AXI_RESP_W-1:0] o_s_rresp,
    output logic                               o_s_rlast,
    input  logic                               i_s_rready,
    output logic                               o_s_bvalid,
    output logic           [         ID_W-1:0] o_s_bid,
    output logic           [   AXI_RESP_W-1:0] o_s_bresp,
    input  logic                               i_s_bready,
    output logic                               o_credit_rsp_hdr,
    output logic                               o_credit_rsp_data,
    input  logic           [      STAMP_W-1:0] i_tag_timeout,
    input  logic                               i_link_reset,
    output logic                               o_timeout,
    output logic                               o_late_rsp,
    output err_report_t                        o_err_timeout,
    output err_report_t                        o_err_late_rsp,
    output logic                               o_release_valid,
    output logic           [        TAG_W-1:0] o_release_tag,
    output logic           [       NODE_W-1:0] o_release_dst,
    output logic                               o_release_write
);

  localparam int unsigned LIST_R = 0;
  localparam int unsigned LIST_B = 1;
  localparam int unsigned LISTS = 2;

  tag_entry_t tag_head;
  logic granule_pop;
  piece_t alloc_piece;

  // intake
  logic claim_valid;
  logic [TAG_W-1:0] claim_tag;
  logic [GEN_W-1:0] claim_gen;
  logic [GEN_W-1:0] claim_tag_gen;
  logic claim_complete;
  logic [AXI_RESP_W-1:0] claim_resp;
  logic claim_accept;
  logic [ID_W-1:0] claim_id;
  logic [NODE_W-1:0] claim_dst;
  logic claim_write;
  logic claim_late;
  logic claim_on_r;
  logic data_end_valid;
  logic [TAG_W-1:0] data_end_tag;
  logic [WORDS-1:0][1:0] write_valid;
  word_write_t [WORDS-1:0][1:0] write;
  logic [WORDS-1:0] write_intent;
  logic hdr_credit;
  logic data_credit;
  logic late;

  // tag state
  logic fail_valid;
  logic [TAG_W-1:0] fail_tag;
  logic [ID_W-1:0] fail_id;
  logic fail_on_r;
  logic fail_on_b;
  logic timeout;
  logic reclaim_valid;
  tag_entry_t reclaim;
  logic fence_r;

  // lists
  logic [LISTS-1:0] append_valid;
  logic [LISTS-1:0][1:0] event_valid;
  logic [LISTS-1:0] ready_valid;
  logic [LISTS-1:0][TAG_W-1:0] ready_tag;
  logic [LISTS-1:0] pick;
  logic [LISTS-1:0] retire_valid;
  logic [LISTS-1:0][ID_W-1:0] retire_id;
  logic [LISTS-1:0][TAG_W-1:0] retire_tag;
  logic [LISTS-1:0][TAG_W-1:0] check_tag;
  logic [LISTS-1:0] next_sendable;

  // r drain
  logic [AXI_RESP_W-1:0] r_lookup_resp;
  logic r_lookup_done;
  logic [ROB_GRANULE_W-1:0] word_granule;
  logic [WORDS-1:0] word_valid;
  logic [WORDS-1:0] bank_busy;
  logic [WORDS-1:0] bank_empty;
  logic [WORDS-1:0] read_valid;
  logic [ROB_GRANULE_W-1:0] read_granule;
  logic [WORDS-1:0][BEAT_W-1:0] bank_rdata;
  logic r_release_valid;
  logic [TAG_W-1:0] r_release_tag;
  logic [GEN_W-1:0] r_release_tag_gen;
  logic r_release_granule;
  logic [ROB_GRANULE_W-1:0] r_release_granule_idx;
  logic r_release_free;
  logic [GEN_W-1:0] r_release_gen;

  // b drain
  logic [AXI_RESP_W-1:0] b_lookup_resp;
  logic b_release_free;
  logic [GEN_W-1:0] b_release_gen;
  logic [GEN_W-1:0] b_retire_gen;

  // tag returns
  logic r_return_ready;
  logic r_return_valid;
  tag_entry_t r_return;
  logic r_return_pop;
  logic b_return_ready;
  logic b_return_valid;
  tag_entry_t b_return;
  logic b_return_pop;
  logic [$clog2(R_RELEASE_DEPTH+1)-1:0] r_return_count;
  logic [$clog2(B_RELEASE_DEPTH+1)-1:0] b_return_count;
  logic return_turn_r;
  logic tag_push;
  tag_entry_t tag_push_entry;

  logic hdr_credit_r;
  logic data_credit_r;
  logic late_r;
  logic timeout_r;
  logic [NODE_W-1:0] fail_dst;
  logic [GEN_W-1:0] fail_gen;
  txn_hdr_t rsp_hdr_r;
  err_report_t timeout_report_r;
  err_report_t late_report_r;
  logic release_valid_r;
  logic [TAG_W-1:0] release_tag_r;
  logic [NODE_W-1:0] release_dst_r;
  logic release_write_r;

  // free lists
  acg_rob_free_list #(
      .ENTRIES(NUM_TAGS),
      .WIDTH  ($bits(tag_entry_t))
  ) u_tag_free (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_valid    (o_tag_valid),
      .o_data     (tag_head),
      .i_pop      (i_alloc_valid),
      .i_push     (tag_push),
      .i_push_data(tag_push_entry)
  );

  assign o_tag       = tag_head.tag;
  assign o_tag_gen   = tag_head.gen;
  assign granule_pop = i_alloc_valid && i_alloc.needs_granule;

  acg_rob_free_list #(
      .ENTRIES(ROB_GRANULES),
      .WIDTH  (ROB_GRANULE_W)
  ) u_granule_free (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_valid    (o_granule_valid),
      .o_data     (o_granule),
      .i_pop      (granule_pop),
      .i_push     (r_release_valid && r_release_granule),
      .i_push_data(r_release_granule_idx)
  );

  always_comb begin
    alloc_piece.id          = i_alloc.id;
    alloc_piece.has_granule = i_alloc.needs_granule;
    alloc_piece.granule     = o_granule;
    alloc_piece.last_piece  = i_alloc.last_piece;
    alloc_piece.start       = i_alloc.start;
    alloc_piece.size        = i_alloc.size;
    alloc_piece.beats       = i_alloc.beats;
    alloc_piece.gen         = o_tag_gen;
    alloc_piece.local_err   = i_alloc.local_err;
    alloc_piece.local_resp  = i_alloc.local_resp;
  end

  acg_rob_intake u_intake (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_link_reset       (i_link_reset),
      .i_alloc_valid      (i_alloc_valid),
      .i_alloc_tag        (o_tag),
      .i_alloc_id         (i_alloc.id),
      .i_alloc_has_granule(i_alloc.needs_granule),
      .i_alloc_granule    (o_granule),
      .i_alloc_dst        (i_alloc.dst),
      .i_alloc_write      (i_alloc.on_b),
      .i_alloc_on_r       (i_alloc.on_r),
      .i_alloc_gen        (o_tag_gen),
      .i_rsp_hdr_valid    (i_rsp_hdr_valid),
      .i_rsp_hdr          (i_rsp_hdr),
      .i_rsp_info         (i_rsp_info),
      .i_slots            (i_slots),
      .o_claim_valid      (claim_valid),
      .o_claim_tag        (claim_tag),
      .o_claim_id         (claim_id),
      .o_claim_dst        (claim_dst),
      .o_claim_write      (claim_write),
      .o_claim_on_r       (claim_on_r),
      .o_claim_gen        (claim_gen),
      .o_claim_tag_gen    (claim_tag_gen),
      .o_claim_complete   (claim_complete),
      .o_claim_resp       (claim_resp),
      .i_claim_accept     (claim_accept),
      .o_data_end_valid   (data_end_valid),
      .o_data_end_tag     (data_end_tag),
      .o_write_valid      (write_valid),
      .o_write            (write),
      .o_write_intent     (write_intent),
      .o_hdr_credit       (hdr_credit),
      .o_data_credit      (data_credit),
      .o_late             (late)
  );

  acg_rob_tags u_tags (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_link_reset       (i_link_reset),
      .i_tag_timeout      (i_tag_timeout),
      .i_fence            (fence_r),
      .i_alloc_valid      (i_alloc_valid),
      .i_alloc_tag        (o_tag),
      .i_alloc_gen        (o_tag_gen),
      .i_alloc_id         (i_alloc.id),
      .i_alloc_dst        (i_alloc.dst),
      .i_alloc_on_r       (i_alloc.on_r),
      .i_alloc_on_b       (i_alloc.on_b),
      .i_alloc_done       (i_alloc.local_err),
      .i_claim_valid      (claim_valid),
      .i_claim_tag        (claim_tag),
      .i_claim_gen        (claim_gen),
      .i_claim_tag_gen    (claim_tag_gen),
      .i_claim_complete   (claim_complete),
      .i_claim_resp       (claim_resp),
      .o_claim_accept     (claim_accept),
      .o_claim_late       (claim_late),
      .i_data_end_valid   (data_end_valid),
      .i_data_end_tag     (data_end_tag),
      .o_fail_valid       (fail_valid),
      .o_fail_tag         (fail_tag),
      .o_fail_id          (fail_id),
      .o_fail_dst         (fail_dst),
      .o_fail_gen         (fail_gen),
      .o_fail_on_r        (fail_on_r),
      .o_fail_on_b        (fail_on_b),
      .o_timeout          (timeout),
      .o_reclaim_valid    (reclaim_valid),
      .o_reclaim          (reclaim),
      .i_probe_tag        (check_tag),
      .o_probe_sendable   (next_sendable),
      .i_r_tag            (r_release_tag),
      .o_r_lookup_resp    (r_lookup_resp),
      .o_r_lookup_done    (r_lookup_done),
      .i_r_release_valid  (r_release_valid),
      .i_r_release_tag_gen(r_release_tag_gen),
      .o_r_release_free   (r_release_free),
      .o_r_release_gen    (r_release_gen),
      .i_b_tag            (retire_tag[LIST_B]),
      .o_b_lookup_resp    (b_lookup_resp),
      .i_b_release_valid  (retire_valid[LIST_B]),
      .i_b_release_tag_gen(b_retire_gen),
      .o_b_release_free   (b_release_free),
      .o_b_release_gen    (b_release_gen)
  );

  // per-id lists, r then b
  assign append_valid[LIST_R] = i_alloc_valid && i_alloc.on_r;
  assign append_valid[LIST_B] = i_alloc_valid && i_alloc.on_b;
  assign event_valid[LIST_R]  = {fail_valid && fail_on_r, claim_accept && claim_on_r};
  assign event_valid[LIST_B]  = {fail_valid && fail_on_b, claim_accept && claim_write};

  for (genvar list = 0; list < LISTS; list++) begin : g_list
    acg_rob_list u_list (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_append_valid (append_valid[list]),
        .i_append_id    (i_alloc.id),
        .i_append_tag   (o_tag),
        .i_append_done  (i_alloc.local_err),
        .i_event_valid  (event_valid[list]),
        .i_event_id     ({fail_id, claim_id}),
        .i_event_tag    ({fail_tag, claim_tag}),
        .o_ready_valid  (ready_valid[list]),
        .o_ready_tag    (ready_tag[list]),
        .i_pick         (pick[list]),
        .i_retire_valid (retire_valid[list]),
        .i_retire_id    (retire_id[list]),
        .i_retire_tag   (retire_tag[list]),
        .o_check_tag    (check_tag[list]),
        .i_next_sendable(next_sendable[list])
    );
  end

  // response data banks
  for (genvar word = 0; word < WORDS; word++) begin : g_bank
    acg_rob_bank u_bank (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_write_valid   (write_valid[word]),
        .i_write         (write[word]),
        .i_write_intent  (write_intent[word]),
        .i_clear_valid   (granule_pop),
        .i_clear_granule (o_granule),
        .i_lookup_granule(word_granule),
        .o_lookup_valid  (word_valid[word]),
        .o_busy          (bank_busy[word]),
        .o_empty         (bank_empty[word]),
        .i_read_valid    (read_valid[word]),
        .i_read_granule  (read_granule),
        .o_rdata         (bank_rdata[word])
    );
  end

  // old writes land before any tag is failed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fence_r <= 1'b0;
    else if (i_link_reset) fence_r <= 1'b1;
    else if (bank_empty == '1) fence_r <= 1'b0;
  end

  acg_rob_rdrain u_rdrain (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_alloc_valid        (i_alloc_valid),
      .i_alloc_tag          (o_tag),
      .i_alloc_piece        (alloc_piece),
      .i_ready_valid        (ready_valid[LIST_R]),
      .i_ready_tag          (ready_tag[LIST_R]),
      .o_pick               (pick[LIST_R]),
      .o_retire_valid       (retire_valid[LIST_R]),
      .o_retire_id          (retire_id[LIST_R]),
      .o_retire_tag         (retire_tag[LIST_R]),
      .i_lookup_resp        (r_lookup_resp),
      .i_lookup_done        (r_lookup_done),
      .i_banks_idle         (bank_busy == '0),
      .o_word_granule       (word_granule),
      .i_word_valid         (word_valid),
      .i_bank_busy          (bank_busy),
      .o_read_valid         (read_valid),
      .o_read_granule       (read_granule),
      .i_rdata              (bank_rdata),
      .o_release_valid      (r_release_valid),
      .o_release_tag        (r_release_tag),
      .o_release_gen        (r_release_tag_gen),
      .o_release_granule    (r_release_granule),
      .o_release_granule_idx(r_release_granule_idx),
      .i_release_ready      (r_return_ready),
      .o_s_rvalid           (o_s_rvalid),
      .o_s_rid              (o_s_rid),
      .o_s_rdata            (o_s_rdata),
      .o_s_rresp            (o_s_rresp),
      .o_s_rlast            (o_s_rlast),
      .i_s_rready           (i_s_rready)
  );

  acg_rob_bdrain #(
      .RELEASE_DEPTH(B_RELEASE_DEPTH)
  ) u_bdrain (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_alloc_valid     (i_alloc_valid && i_alloc.on_b),
      .i_alloc_tag       (o_tag),
      .i_alloc_id        (i_alloc.id),
      .i_alloc_last_piece(i_alloc.last_piece),
      .i_alloc_gen       (o_tag_gen),
      .i_alloc_local_err (i_alloc.local_err),
      .i_alloc_local_resp(i_alloc.local_resp),
      .i_ready_valid     (ready_valid[LIST_B]),
      .i_ready_tag       (ready_tag[LIST_B]),
      .o_pick            (pick[LIST_B]),
      .o_retire_valid    (retire_valid[LIST_B]),
      .o_retire_id       (retire_id[LIST_B]),
      .o_retire_tag      (retire_tag[LIST_B]),
      .o_retire_gen      (b_retire_gen),
      .i_lookup_resp     (b_lookup_resp),
      .i_release_count   (b_return_count),
      .o_s_bvalid        (o_s_bvalid),
      .o_s_bid           (o_s_bid),
      .o_s_bresp         (o_s_bresp),
      .i_s_bready        (i_s_bready)
  );

  // released tags back to the free list, one per cycle
  acg_fifo #(
      .WIDTH($bits(tag_entry_t)),
      .DEPTH(R_RELEASE_DEPTH)
  ) u_r_return (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(r_release_valid && r_release_free),
      .o_ready(r_return_ready),
      .i_data ({r_release_gen, r_release_tag}),
      .o_valid(r_return_valid),
      .i_ready(r_return_pop),
      .o_data (r_return),
      .o_count(r_return_count)
  );

  acg_fifo #(
      .WIDTH($bits(tag_entry_t)),
      .DEPTH(B_RELEASE_DEPTH)
  ) u_b_return (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(retire_valid[LIST_B] && b_release_free),
      .o_ready(b_return_ready),
      .i_data ({b_release_gen, retire_tag[LIST_B]}),
      .o_valid(b_return_valid),
      .i_ready(b_return_pop),
      .o_data (b_return),
      .o_count(b_return_count)
  );

  // a tag leaving quarantine goes first, and the drains' returns wait a cycle in their fifos
  always_comb begin
    r_return_pop   = r_return_valid && !reclaim_valid && (!b_return_valid || !return_turn_r);
    b_return_pop   = b_return_valid && !reclaim_valid && !r_return_pop;
    tag_push       = reclaim_valid || r_return_pop || b_return_pop;
    tag_push_entry = reclaim_valid ? reclaim : (r_return_pop ? r_return : b_return);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) return_turn_r <= 1'b0;
    else if (r_return_valid && b_return_valid && !reclaim_valid) return_turn_r <= !return_turn_r;
  end

  // credits and events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_credit_r  <= 1'b0;
      data_credit_r <= 1'b0;
      late_r        <= 1'b0;
      timeout_r     <= 1'b0;
    end else begin
      hdr_credit_r  <= hdr_credit;
      data_credit_r <= data_credit;
      late_r        <= late;
      timeout_r     <= timeout;
    end
  end

  // the destination's count is released by the response, or by the late response of a timeout
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) release_valid_r <= 1'b0;
    else release_valid_r <= claim_accept || claim_late;
  end

  always_ff @(posedge i_clk) begin
    if (claim_accept || claim_late) begin
      release_tag_r   <= claim_tag;
      release_dst_r   <= claim_dst;
      release_write_r <= claim_write;
    end
  end

  assign o_release_valid = release_valid_r;
  assign o_release_tag   = release_tag_r;
  assign o_release_dst   = release_dst_r;
  assign o_release_write = release_write_r;

  // error reports
  always_ff @(posedge i_clk) begin
    if (i_rsp_hdr_valid) rsp_hdr_r <= i_rsp_hdr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timeout_report_r.valid <= 1'b0;
      late_report_r.valid    <= 1'b0;
    end else begin
      timeout_report_r.valid <= timeout;
      late_report_r.valid    <= late;
    end
  end

  always_ff @(posedge i_clk) begin
    if (timeout) begin
      timeout_report_r.cause <= 4'd1;
      timeout_report_r.slot <= '0;
      timeout_report_r.data <= SLOT_W'({
        6'd0, fail_on_b, fail_on_r, fail_id, 2'd0, fail_dst, 5'd0, fail_gen, 7'd0, fail_tag
      });
    end
    if (late) begin
      late_report_r.cause <= claim_late ? 4'd1 : 4'd2;
      late_report_r.slot  <= '0;
      late_report_r.data  <= rsp_hdr_r;
    end
  end

  assign o_err_timeout     = timeout_report_r;
  assign o_err_late_rsp    = late_report_r;

  assign o_credit_rsp_data = data_credit_r;
  assign o_credit_rsp_hdr  = hdr_credit_r;
  assign o_late_rsp        = late_r;
  assign o_timeout         = timeout_r;

`ifndef SYNTHESIS
  // a remote request leaves its destination's count exactly once, by a response or a link reset
  logic [NUM_TAGS-1:0] counted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      counted_r <= '0;
    end else begin
      if (claim_accept || claim_late) counted_r[claim_tag] <= 1'b0;
      if (i_alloc_valid && !i_alloc.local_err) counted_r[o_tag] <= 1'b1;
    end
  end

  a_release_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      claim_accept || claim_late |-> counted_r[claim_tag]);
  a_reuse_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !counted_r[o_tag]);
  a_alloc_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> o_tag_valid);
  a_alloc_granule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) granule_pop |-> o_granule_valid);
  a_b_return_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire_valid[LIST_B] && b_release_free |-> b_return_ready);
  a_r_return_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_release_valid && r_release_free |-> r_return_ready &&
      (32'(r_return_count) < R_RELEASE_DEPTH));
`endif

endmodule
