module acg_ibc_rsp_select
  import acg_pkg::*;
  import acg_ibc_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic        [     NODE_W-1:0] i_node_id,
    input  logic        [    EPOCH_W-1:0] i_epoch,
    input  logic                          i_link_reset,
    output logic                          o_irt_valid,
    output logic        [      IRT_W-1:0] o_irt_idx,
    input  logic                          i_irt_alloc,
    input  ctx_t                          i_irt_ctx,
    input  logic                          i_read_issue,
    input  logic                          i_read_len,
    input  logic                          i_err_valid,
    input  logic        [ AXI_RESP_W-1:0] i_err_resp,
    output logic                          o_err_ready,
    output logic                          o_m_rready,
    input  logic                          i_r_valid,
    input  logic        [     M_ID_W-1:0] i_r_id,
    input  logic        [ AXI_RESP_W-1:0] i_r_resp,
    input  logic                          i_r_last,
    input  logic                          i_m_bvalid,
    output logic                          o_m_bready,
    input  logic        [     M_ID_W-1:0] i_m_bid,
    input  logic        [ AXI_RESP_W-1:0] i_m_bresp,
    output logic                          o_atomic_r_valid,
    output logic        [ SLOT_IDX_W-1:0] o_atomic_r_slot,
    output logic                          o_atomic_b_valid,
    output logic        [ SLOT_IDX_W-1:0] o_atomic_b_slot,
    output logic        [ AXI_RESP_W-1:0] o_atomic_b_resp,
    input  logic                          i_atomic_done_valid,
    input  logic        [      IRT_W-1:0] i_atomic_done_irt,
    input  logic        [ AXI_RESP_W-1:0] i_atomic_done_resp,
    input  logic                          i_atomic_done_fail,
    input  logic        [     SLOT_W-1:0] i_atomic_done_data,
    output logic                          o_atomic_done_ready,
    output logic                          o_done_valid,
    output logic        [      SRC_W-1:0] o_done_src,
    output hz_kind_e                      o_done_hz,
    output logic        [BLOCK_TAG_W-1:0] o_done_tag,
    output logic        [      IRT_W-1:0] o_done_idx,
    output logic                          o_atomic_fail,
    output err_report_t                   o_err_atomic,
    output logic                          o_write_pop,
    output logic        [      SRC_W-1:0] o_write_pop_src,
    input  logic        [      IRT_W-1:0] i_write_head,
    output logic                          o_load,
    output ctx_t                          o_ctx,
    output logic        [ AXI_RESP_W-1:0] o_status,
    output logic                          o_is_read,
    output logic        [     SLOT_W-1:0] o_chunk,
    output logic                          o_beat_valid,
    output logic                          o_beat_bank,
    output logic                          o_fetch,
    output logic        [      IRT_W-1:0] o_fetch_idx,
    input  logic                          i_out_free
);

  localparam int unsigned B_DEPTH = 4;
  localparam int unsigned ERR_DEPTH = 4;

  typedef enum logic [1:0] {
    C_READ   = 2'd0,
    C_WRITE  = 2'd1,
    C_ATOMIC = 2'd2,
    C_ERROR  = 2'd3
  } done_kind_e;

  // completion select
  logic        [                3:0] c0_req;
  logic        [                3:0] c0_grant;
  logic        [                1:0] c0_kind;
  logic                              c0_any;
  logic                              c1_valid_r;
  done_kind_e                        c1_kind_r;
  logic        [          IRT_W-1:0] c1_idx_r;
  logic        [     AXI_RESP_W-1:0] c1_resp_r;
  logic        [         SLOT_W-1:0] c1_chunk_r;
  logic                              c1_fail_r;
  txn_hdr_t                          req_hdr;
  err_report_t                       atomic_report_r;
  logic                              atomic_fail;
  logic                              c1_keep;
  logic                              c1_stale_r;
  logic                              out_load;

  // stale entries, so no epoch compare sits on the completion path
  logic        [        EPOCH_W-1:0] epoch_seen_r;
  logic                              epoch_moved;
  logic        [IBC_IRT_ENTRIES-1:0] stale_r;

  // issued-request table
  logic                              c0_go;
  logic        [          IRT_W-1:0] c0_idx;
  ctx_t                              ctx;
  logic                              c1_finish;
  logic                              c1_release;

  // the table's fill count has no reader
  /* verilator lint_off PINCONNECTEMPTY */
  acg_ibc_freelist #(
      .DEPTH(IBC_IRT_ENTRIES)
  ) u_irt_free (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_valid      (o_irt_valid),
      .o_idx        (o_irt_idx),
      .i_alloc      (i_irt_alloc),
      .i_release    (c1_release),
      .i_release_idx(c1_idx_r),
      .o_used       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  acg_ram_1r1w #(
      .DEPTH(IBC_IRT_ENTRIES),
      .WIDTH($bits(ctx_t))
  ) u_irt_ram (
      .i_clk  (i_clk),
      .i_ren  (c0_go),
      .i_raddr(c0_idx),
      .o_rdata(ctx),
      .i_wen  (i_irt_alloc),
      .i_waddr(o_irt_idx),
      .i_wdata(i_irt_ctx)
  );

  logic [  $clog2(B_DEPTH+1)-1:0] b_count;
  logic [$clog2(ERR_DEPTH+1)-1:0] err_count;

  // b channel
  logic                           b_valid;
  logic [             M_ID_W-1:0] b_id;
  logic [         AXI_RESP_W-1:0] b_resp;
  logic                           b_atomic;
  logic                           b_pop;

  acg_fifo #(
      .WIDTH(M_ID_W + AXI_RESP_W),
      .DEPTH(B_DEPTH)
  ) u_bq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(i_m_bvalid),
      .o_ready(o_m_bready),
      .i_data ({i_m_bid, i_m_bresp}),
      .o_valid(b_valid),
      .i_ready(b_pop),
      .o_data ({b_id, b_resp}),
      .o_count(b_count)
  );

  assign b_atomic         = b_id[M_ID_W-1];
  assign o_atomic_b_valid = b_valid && b_atomic;
  assign o_atomic_b_slot  = b_id[SLOT_IDX_W-1:0];
  assign o_atomic_b_resp  = b_resp;
  assign o_write_pop_src  = b_id[SRC_W-1:0];

  // error responses
  logic                  err_valid;
  logic [     IRT_W-1:0] err_idx;
  logic [AXI_RESP_W-1:0] err_resp;
  logic                  err_pop;

  acg_fifo #(
      .WIDTH(IRT_W + AXI_RESP_W),
      .DEPTH(ERR_DEPTH)
  ) u_errq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(i_err_valid),
      .o_ready(o_err_ready),
      .i_data ({o_irt_idx, i_err_resp}),
      .o_valid(err_valid),
      .i_ready(err_pop),
      .o_data ({err_idx, err_resp}),
      .o_count(err_count)
  );

  // read data, one buffer entry per issued-request entry, which is also the read's id
  logic                  r_take;
  logic                  r_is_read;
  logic                  r_read;
  logic                  r_atomic;
  logic                  rb_valid;
  logic [     IRT_W-1:0] rb_idx;
  logic [AXI_RESP_W-1:0] rb_resp;
  logic                  rb_pop;

  assign r_take           = i_r_valid;
  assign r_is_read        = i_r_id[M_ID_W-1:IRT_W] == MID_READ_BASE[M_ID_W-1:IRT_W];
  assign r_read           = r_take && r_is_read;
  assign r_atomic         = r_take && !r_is_read;
  assign o_atomic_r_valid = r_atomic;
  assign o_atomic_r_slot  = i_r_id[SLOT_IDX_W-1:0];

  acg_ibc_rbuf u_rbuf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_open      (i_read_issue),
      .i_open_idx  (o_irt_idx),
      .i_open_len  (i_read_len),
      .o_m_rready  (o_m_rready),
      .i_r_valid   (r_read),
      .i_r_idx     (i_r_id[IRT_W-1:0]),
      .i_r_resp    (i_r_resp),
      .i_r_last    (i_r_last),
      .o_r_beat    (o_beat_bank),
      .o_done_valid(rb_valid),
      .o_done_idx  (rb_idx),
      .o_done_resp (rb_resp),
      .i_done_pop  (rb_pop)
  );

  assign o_beat_valid     = r_read;
  assign o_fetch          = rb_pop;
  assign o_fetch_idx      = rb_idx;

  assign c0_req[C_READ]   = rb_valid;
  assign c0_req[C_WRITE]  = b_valid && !b_atomic;
  assign c0_req[C_ATOMIC] = i_atomic_done_valid;
  assign c0_req[C_ERROR]  = err_valid;

  acg_rr_arb #(
      .N(4)
  ) u_done_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (c0_req),
      .i_advance  (c0_go),
      .o_valid    (c0_any),
      .o_grant    (c0_grant),
      .o_grant_idx(c0_kind)
  );

  assign c0_go = c0_any && (!c1_valid_r || c1_finish);

  always_comb begin
    case (done_kind_e'(c0_kind))
      C_READ:   c0_idx = rb_idx;
      C_WRITE:  c0_idx = i_write_head;
      C_ATOMIC: c0_idx = i_atomic_done_irt;
      default:  c0_idx = err_idx;
    endcase
  end

  assign rb_pop              = c0_go && c0_grant[C_READ];
  assign o_write_pop         = c0_go && c0_grant[C_WRITE];
  assign b_pop               = o_write_pop || o_atomic_b_valid;
  assign o_atomic_done_ready = c0_go && c0_grant[C_ATOMIC];
  assign err_pop             = c0_go && c0_grant[C_ERROR];

  // An entry turns stale when the link epoch moves, and a stale entry is released without a
  // response. In the first cycle of a new epoch the flag is not yet set, and the link reset of
  // that cycle clears the output register instead.
  assign epoch_moved         = (i_epoch != epoch_seen_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_seen_r <= '0;
      stale_r      <= '1;
    end else begin
      epoch_seen_r <= i_epoch;
      if (epoch_moved) stale_r <= '1;
      else if (i_irt_alloc) stale_r[o_irt_idx] <= (i_irt_ctx.epoch != i_epoch);
    end
  end

  // completion out
  assign c1_keep      = !c1_stale_r;
  assign c1_finish    = c1_valid_r && (!c1_keep || i_out_free);
  assign c1_release   = c1_finish;
  assign out_load     = c1_finish && c1_keep;

  assign o_done_valid = c1_finish;
  assign o_done_src   = ctx.src;
  assign o_done_hz    = ctx.hz;
  assign o_done_tag   = ctx.block_tag;
  assign o_done_idx   = c1_idx_r;

  assign o_load       = out_load;
  assign o_ctx        = ctx;
  assign o_status     = c1_resp_r;
  assign o_is_read    = (c1_kind_r == C_READ);
  assign o_chunk      = c1_chunk_r;

  // an atomic past its retry limit is reported with its request header
  always_comb begin
    req_hdr             = '0;
    req_hdr.vc          = VC_REQ;
    req_hdr.opcode      = ctx.opcode;
    req_hdr.src         = ctx.src;
    req_hdr.dst         = i_node_id;
    req_hdr.tag         = ctx.tag;
    req_hdr.gen         = ctx.gen;
    req_hdr.addr        = ctx.addr;
    req_hdr.len_m1      = ctx.len_m1;
    req_hdr.first_chunk = ctx.first_chunk;
    req_hdr.last_chunk  = ctx.last_chunk;
    req_hdr.has_data    = 1'b1;
    req_hdr.size        = ctx.size;
    req_hdr.atop        = ctx.atop;
  end

  assign atomic_fail = out_load && c1_fail_r && !i_link_reset;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) atomic_report_r.valid <= 1'b0;
    else atomic_report_r.valid <= atomic_fail;
  end

  always_ff @(posedge i_clk) begin
    if (atomic_fail) begin
      atomic_report_r.cause <= 4'd3;
      atomic_report_r.slot  <= '0;
      atomic_report_r.data  <= req_hdr;
    end
  end

  assign o_atomic_fail = atomic_report_r.valid;
  assign o_err_atomic  = atomic_report_r;

  // completion registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid_r <= 1'b0;
      c1_kind_r  <= C_READ;
      c1_idx_r   <= '0;
      c1_resp_r  <= '0;
      c1_fail_r  <= 1'b0;
      c1_stale_r <= 1'b0;
    end else begin
      if (c0_go) begin
        c1_valid_r <= 1'b1;
        c1_stale_r <= stale_r[c0_idx] || epoch_moved;
        c1_fail_r  <= c0_grant[C_ATOMIC] && i_atomic_done_fail;
        c1_kind_r  <= done_kind_e'(c0_kind);
        c1_idx_r   <= c0_idx;
        case (done_kind_e'(c0_kind))
          C_READ:   c1_resp_r <= rb_resp;
          C_WRITE:  c1_resp_r <= b_resp;
          C_ATOMIC: c1_resp_r <= i_atomic_done_resp;
          default:  c1_resp_r <= err_resp;
        endcase
      end else begin
        if (c1_finish) c1_valid_r <= 1'b0;
        if (epoch_moved) c1_stale_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (c0_go && c0_grant[C_ATOMIC]) c1_chunk_r <= i_atomic_done_data;
  end

`ifndef SYNTHESIS
  a_r_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> r_is_read ||
      (i_r_id >= MID_ATOMIC_BASE && i_r_id < MID_ATOMIC_BASE + M_ID_W'(ATOMIC_POOL)));
  a_r_atomic_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_atomic |-> i_r_last);
  a_b_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_m_bvalid |-> i_m_bid[M_ID_W-1-:2] == 2'b01 ||
      (i_m_bid >= MID_ATOMIC_BASE && i_m_bid < MID_ATOMIC_BASE + M_ID_W'(ATOMIC_POOL)));
  a_queue_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(b_count) <= B_DEPTH && 32'(err_count) <= ERR_DEPTH);
  a_err_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_err_valid |-> o_err_ready);
  c_atomic_beside_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r_atomic && rb_valid);
  a_stale_matches_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c1_valid_r && !epoch_moved && !$past(
      epoch_moved
  ) |-> c1_stale_r == (ctx.epoch != i_epoch));
  c_discard_old_epoch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) c1_finish && !c1_keep);
`endif

endmodule
