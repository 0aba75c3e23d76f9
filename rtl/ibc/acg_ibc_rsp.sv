module acg_ibc_rsp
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
    input  logic                          i_write_issue,
    input  logic        [      SRC_W-1:0] i_write_src,
    input  logic                          i_err_valid,
    input  logic        [ AXI_RESP_W-1:0] i_err_resp,
    output logic                          o_err_ready,
    output logic                          o_m_rready,
    input  logic                          i_r_valid,
    input  logic        [     M_ID_W-1:0] i_r_id,
    input  logic        [ AXI_DATA_W-1:0] i_r_data,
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
    output logic                          o_rsp_valid,
    input  logic                          i_rsp_ready,
    output txn_t                          o_rsp_txn,
    output logic                          o_atomic_fail,
    output err_report_t                   o_err_atomic
);

  logic                  write_pop;
  logic [     SRC_W-1:0] write_pop_src;
  logic [     IRT_W-1:0] write_head;
  logic                  load;
  ctx_t                  ctx;
  logic [AXI_RESP_W-1:0] status;
  logic                  is_read;
  logic [    SLOT_W-1:0] chunk;
  logic                  beat_valid;
  logic                  beat_bank;
  logic                  fetch;
  logic [     IRT_W-1:0] fetch_idx;
  logic                  out_free;

  acg_ibc_rsp_select u_select (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_node_id          (i_node_id),
      .i_epoch            (i_epoch),
      .i_link_reset       (i_link_reset),
      .o_irt_valid        (o_irt_valid),
      .o_irt_idx          (o_irt_idx),
      .i_irt_alloc        (i_irt_alloc),
      .i_irt_ctx          (i_irt_ctx),
      .i_read_issue       (i_read_issue),
      .i_read_len         (i_read_len),
      .i_err_valid        (i_err_valid),
      .i_err_resp         (i_err_resp),
      .o_err_ready        (o_err_ready),
      .o_m_rready         (o_m_rready),
      .i_r_valid          (i_r_valid),
      .i_r_id             (i_r_id),
      .i_r_resp           (i_r_resp),
      .i_r_last           (i_r_last),
      .i_m_bvalid         (i_m_bvalid),
      .o_m_bready         (o_m_bready),
      .i_m_bid            (i_m_bid),
      .i_m_bresp          (i_m_bresp),
      .o_atomic_r_valid   (o_atomic_r_valid),
      .o_atomic_r_slot    (o_atomic_r_slot),
      .o_atomic_b_valid   (o_atomic_b_valid),
      .o_atomic_b_slot    (o_atomic_b_slot),
      .o_atomic_b_resp    (o_atomic_b_resp),
      .i_atomic_done_valid(i_atomic_done_valid),
      .i_atomic_done_irt  (i_atomic_done_irt),
      .i_atomic_done_resp (i_atomic_done_resp),
      .i_atomic_done_fail (i_atomic_done_fail),
      .i_atomic_done_data (i_atomic_done_data),
      .o_atomic_done_ready(o_atomic_done_ready),
      .o_done_valid       (o_done_valid),
      .o_done_src         (o_done_src),
      .o_done_hz          (o_done_hz),
      .o_done_tag         (o_done_tag),
      .o_done_idx         (o_done_idx),
      .o_atomic_fail      (o_atomic_fail),
      .o_err_atomic       (o_err_atomic),
      .o_write_pop        (write_pop),
      .o_write_pop_src    (write_pop_src),
      .i_write_head       (write_head),
      .o_load             (load),
      .o_ctx              (ctx),
      .o_status           (status),
      .o_is_read          (is_read),
      .o_chunk            (chunk),
      .o_beat_valid       (beat_valid),
      .o_beat_bank        (beat_bank),
      .o_fetch            (fetch),
      .o_fetch_idx        (fetch_idx),
      .i_out_free         (out_free)
  );

  // writes of one source share one id, so each source keeps its own list
  acg_ibc_rsp_wlist u_wlist (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_push    (i_write_issue),
      .i_push_src(i_write_src),
      .i_push_idx(o_irt_idx),
      .i_pop     (write_pop),
      .i_pop_src (write_pop_src),
      .o_head    (write_head)
  );

  acg_ibc_rsp_data u_data (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_node_id   (i_node_id),
      .i_link_reset(i_link_reset),
      .i_beat_valid(beat_valid),
      .i_beat_idx  (i_r_id[IRT_W-1:0]),
      .i_beat_bank (beat_bank),
      .i_beat_data (i_r_data),
      .i_fetch     (fetch),
      .i_fetch_idx (fetch_idx),
      .i_load      (load),
      .i_ctx       (ctx),
      .i_status    (status),
      .i_is_read   (is_read),
      .i_chunk     (chunk),
      .o_free      (out_free),
      .o_rsp_valid (o_rsp_valid),
      .i_rsp_ready (i_rsp_ready),
      .o_rsp_txn   (o_rsp_txn)
  );

`ifndef SYNTHESIS
  // the table entry that a write completion reads must belong to the source of its B
  a_write_head_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      write_pop
  ) |-> ctx.src == $past(
      write_pop_src
  ));
`endif

endmodule
