module acg_ore
  import acg_pkg::*;
  import acg_ore_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_s_awvalid,
    output logic                            o_s_awready,
    input  logic        [ AXI_ID_MAX_W-1:0] i_s_awid,
    input  logic        [       ADDR_W-1:0] i_s_awaddr,
    input  logic        [    AXI_LEN_W-1:0] i_s_awlen,
    input  logic        [   AXI_SIZE_W-1:0] i_s_awsize,
    input  logic        [  AXI_BURST_W-1:0] i_s_awburst,
    input  logic        [   AXI_ATOP_W-1:0] i_s_awatop,
    input  logic                            i_s_wvalid,
    output logic                            o_s_wready,
    input  logic        [   AXI_DATA_W-1:0] i_s_wdata,
    input  logic        [   AXI_STRB_W-1:0] i_s_wstrb,
    input  logic                            i_s_wlast,
    input  logic                            i_s_arvalid,
    output logic                            o_s_arready,
    input  logic        [ AXI_ID_MAX_W-1:0] i_s_arid,
    input  logic        [       ADDR_W-1:0] i_s_araddr,
    input  logic        [    AXI_LEN_W-1:0] i_s_arlen,
    input  logic        [   AXI_SIZE_W-1:0] i_s_arsize,
    input  logic        [  AXI_BURST_W-1:0] i_s_arburst,
    input  logic        [       NODE_W-1:0] i_node_id,
    input  window_t     [  NUM_WINDOWS-1:0] i_windows,
    input  dst_limit_t  [    NUM_NODES-1:0] i_dst_limit,
    input  logic                            i_tag_valid,
    input  logic        [        TAG_W-1:0] i_tag,
    input  logic        [        GEN_W-1:0] i_tag_gen,
    input  logic                            i_granule_valid,
    // the reorder unit takes the granule it shows, so only its valid is needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [ROB_GRANULE_W-1:0] i_granule,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            o_alloc_valid,
    output alloc_t                          o_alloc,
    output logic                            o_req_valid,
    input  logic                            i_req_ready,
    output txn_t                            o_req_txn,
    input  logic                            i_release_valid,
    input  logic        [        TAG_W-1:0] i_release_tag,
    input  logic        [       NODE_W-1:0] i_release_dst,
    input  logic                            i_release_write,
    // a link reset clears the counts; waiting pieces hold no tag yet and stay
    input  logic                            i_link_reset,
    output logic                            o_decerr,
    output logic                            o_axi_protocol,
    output err_report_t                     o_err_decerr,
    output err_report_t                     o_err_protocol,
    output logic                            o_err_protocol_second
);

  localparam int unsigned SIDES = 2;
  localparam int unsigned SIDE_READ = 0;
  localparam int unsigned SIDE_WRITE = 1;

  areq_t                           ar_req;
  areq_t                           aw_req;
  logic                            rd_valid;
  logic                            rd_ready;
  piece_t                          rd_piece;
  logic                            aw_piece_valid;
  logic                            aw_piece_ready;
  piece_t                          aw_piece;
  logic                            wr_valid;
  logic                            wr_pop;
  piece_t                          wr_piece;
  logic                            wr_has_mask;
  logic        [BLOCK_BYTES*8-1:0] wr_data;
  logic        [  BLOCK_BYTES-1:0] wr_strb;

  logic        [    NUM_NODES-1:0] req_open;
  logic        [    NUM_NODES-1:0] write_open;
  logic        [        SIDES-1:0] resources;
  logic        [        SIDES-1:0] under_limit;
  logic        [        SIDES-1:0] eligible;
  logic        [        SIDES-1:0] arb_req;
  logic        [        SIDES-1:0] grant;
  logic                            grant_idx;
  logic                            grant_valid;
  logic                            link_reset_r;
  logic                            req_free;
  logic                            req_push;
  logic                            req_valid_r;
  txn_t                            req_txn;
  txn_t                            req_txn_r;
  // the W beat count is used by the write buffer only
  /* verilator lint_off UNUSEDSIGNAL */
  piece_t                          sel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            sel_write;
  logic                            decerr_r;
  logic                            local_answer;
  logic        [       SLOT_W-1:0] sel_record;
  err_report_t                     decerr_report_r;
  err_report_t                     proto_report_r;
  err_report_t                     wlast_report;

  // read pieces
  assign ar_req = '{
          id: i_s_arid,
          addr: i_s_araddr,
          len: i_s_arlen,
          size: i_s_arsize,
          burst: i_s_arburst,
          atop: '0
      };

  acg_ore_front #(
      .IS_WRITE(1'b0)
  ) u_ar (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_s_arvalid),
      .o_ready      (o_s_arready),
      .i_req        (ar_req),
      .i_windows    (i_windows),
      .o_piece_valid(rd_valid),
      .i_piece_ready(rd_ready),
      .o_piece      (rd_piece)
  );

  // write pieces
  assign aw_req = '{
          id: i_s_awid,
          addr: i_s_awaddr,
          len: i_s_awlen,
          size: i_s_awsize,
          burst: i_s_awburst,
          atop: i_s_awatop
      };

  acg_ore_front #(
      .IS_WRITE(1'b1)
  ) u_aw (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_s_awvalid),
      .o_ready      (o_s_awready),
      .i_req        (aw_req),
      .i_windows    (i_windows),
      .o_piece_valid(aw_piece_valid),
      .i_piece_ready(aw_piece_ready),
      .o_piece      (aw_piece)
  );

  acg_ore_wbuf u_wbuf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_piece_valid  (aw_piece_valid),
      .o_piece_ready  (aw_piece_ready),
      .i_piece        (aw_piece),
      .i_wvalid       (i_s_wvalid),
      .o_wready       (o_s_wready),
      .i_wdata        (i_s_wdata),
      .i_wstrb        (i_s_wstrb),
      .i_wlast        (i_s_wlast),
      .o_head_valid   (wr_valid),
      .o_head         (wr_piece),
      .o_head_has_mask(wr_has_mask),
      .o_head_data    (wr_data),
      .o_head_strb    (wr_strb),
      .i_head_pop     (wr_pop),
      .o_wlast_report (wlast_report)
  );

  // tag and granule check
  assign resources[SIDE_READ] = rd_valid && i_tag_valid && (i_granule_valid || rd_piece.local_err);
  assign resources[SIDE_WRITE] = wr_valid && i_tag_valid &&
      (i_granule_valid || !wr_piece.on_r || wr_piece.local_err);

  // destination limits; a local answer never reaches the link
  acg_ore_limit u_limit (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_dst_limit    (i_dst_limit),
      .i_link_reset   (i_link_reset),
      .i_alloc_valid  (o_alloc_valid && !sel.local_err),
      .i_alloc_tag    (i_tag),
      .i_alloc_dst    (sel.dst),
      .i_alloc_write  (sel_write),
      .i_release_valid(i_release_valid),
      .i_release_tag  (i_release_tag),
      .i_release_dst  (i_release_dst),
      .i_release_write(i_release_write),
      .o_req_open     (req_open),
      .o_write_open   (write_open)
  );

  assign under_limit[SIDE_READ] = rd_piece.local_err || req_open[rd_piece.dst];
  assign under_limit[SIDE_WRITE] = wr_piece.local_err ||
      (req_open[wr_piece.dst] && write_open[wr_piece.dst]);
  assign eligible = resources & under_limit;
  assign arb_req = eligible;

  acg_rr_arb #(
      .N(SIDES)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (arb_req),
      .i_advance  (o_alloc_valid),
      .o_valid    (grant_valid),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  // Remote pieces are held back in the link reset pulse and the cycle after it, when the packer
  // takes nothing, so no tag is allocated for a request that the reset would drop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) link_reset_r <= 1'b0;
    else link_reset_r <= i_link_reset;
  end

  assign sel_write     = grant_idx;
  assign sel           = sel_write ? wr_piece : rd_piece;
  assign req_free      = (!req_valid_r || i_req_ready) && !i_link_reset && !link_reset_r;
  assign o_alloc_valid = grant_valid && (sel.local_err || req_free);
  assign req_push      = o_alloc_valid && !sel.local_err;
  assign rd_ready      = o_alloc_valid && grant[SIDE_READ];
  assign wr_pop        = o_alloc_valid && grant[SIDE_WRITE];

  // allocation
  always_comb begin
    o_alloc               = '0;
    o_alloc.id            = sel.id;
    o_alloc.on_r          = sel.on_r;
    o_alloc.on_b          = sel.on_b;
    o_alloc.needs_granule = sel.on_r && !sel.local_err;
    o_alloc.local_err     = sel.local_err;
    o_alloc.local_resp    = sel.local_err ? sel.local_resp : RESP_OKAY;
    o_alloc.last_piece    = sel.last_piece;
    o_alloc.start         = sel.addr[BLOCK_OFS_W-1:0];
    o_alloc.size          = sel.size;
    o_alloc.beats         = sel.beats;
    o_alloc.dst           = sel.dst;
  end

  // request transaction
  always_comb begin
    req_txn                 = '0;
    req_txn.hdr.vc          = VC_REQ;
    req_txn.hdr.opcode      = sel.opcode;
    req_txn.hdr.src         = i_node_id;
    req_txn.hdr.dst         = sel.dst;
    req_txn.hdr.tag         = i_tag;
    req_txn.hdr.gen         = i_tag_gen;
    req_txn.hdr.addr        = sel.addr;
    req_txn.hdr.len_m1      = sel.len_m1;
    req_txn.hdr.first_chunk = sel.first_ofs[BLOCK_OFS_W-1-:CHUNK_W];
    req_txn.hdr.last_chunk  = sel.last_ofs[BLOCK_OFS_W-1-:CHUNK_W];
    req_txn.hdr.has_data    = sel_write;
    req_txn.hdr.has_mask    = sel_write && wr_has_mask && (sel.opcode == OP_WRITE);
    req_txn.hdr.size        = sel.size;
    req_txn.hdr.atop        = sel.atop;
    req_txn.data            = wr_data;
    req_txn.mask            = wr_strb;
  end

  // request register toward the packer; a link reset drops the request, whose tag then fails
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else if (i_link_reset) begin
      req_valid_r <= 1'b0;
    end else if (!req_valid_r || i_req_ready) begin
      req_valid_r <= req_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_push) req_txn_r <= req_txn;
  end

  assign o_req_valid = req_valid_r;
  assign o_req_txn   = req_txn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) decerr_r <= 1'b0;
    else decerr_r <= o_alloc_valid && sel.local_err && (sel.local_resp == RESP_DECERR);
  end

  assign o_decerr = decerr_r;

  // error reports of local answers; a local answer is always the whole burst
  assign local_answer = o_alloc_valid && sel.local_err;
  assign sel_record = axi_record(
      sel.addr, sel.id, sel.len, sel.size, sel.burst, sel_write, sel.atop, '0, 1'b0
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decerr_report_r.valid <= 1'b0;
      proto_report_r.valid  <= 1'b0;
    end else begin
      decerr_report_r.valid <= local_answer && (sel.local_resp == RESP_DECERR);
      proto_report_r.valid  <= local_answer && (sel.proto != PROTO_NONE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (local_answer && (sel.local_resp == RESP_DECERR)) begin
      decerr_report_r.cause <= 4'd1;
      decerr_report_r.slot  <= '0;
      decerr_report_r.data  <= sel_record;
    end
    if (local_answer && (sel.proto != PROTO_NONE)) begin
      proto_report_r.cause <= sel.proto;
      proto_report_r.slot  <= '0;
      proto_report_r.data  <= sel_record;
    end
  end

  // the address check wins a cycle shared with a misplaced WLAST
  assign o_err_decerr          = decerr_report_r;
  assign o_err_protocol        = proto_report_r.valid ? proto_report_r : wlast_report;
  assign o_axi_protocol        = proto_report_r.valid || wlast_report.valid;
  assign o_err_protocol_second = proto_report_r.valid && wlast_report.valid;

`ifndef SYNTHESIS
  // verible-verilog-format off
  a_alloc_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_valid |-> i_tag_valid);
  a_alloc_granule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_valid && o_alloc.needs_granule |-> i_granule_valid);
  a_one_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({rd_ready, wr_pop}));
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      o_req_valid && !i_req_ready |=>
      o_req_valid && $stable(
      o_req_txn.hdr
  ) && (!o_req_txn.hdr.has_data || ($stable(
      o_req_txn.data
  ) && $stable(
      o_req_txn.mask
  ))));
  a_alloc_under_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_valid |-> under_limit[sel_write]);
  a_reset_empties_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_reset_r |-> !o_req_valid);

  // manager side of the axi handshakes
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s_arvalid && !o_s_arready |=> i_s_arvalid && $stable(
      ar_req
  ));
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s_awvalid && !o_s_awready |=> i_s_awvalid && $stable(
      aw_req
  ));
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s_wvalid && !o_s_wready |=>
      i_s_wvalid && $stable(
      i_s_wdata
  ) && $stable(
      i_s_wstrb
  ) && $stable(
      i_s_wlast
  ));
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_s_arready && !o_s_awready && !o_s_wready);
  // verible-verilog-format on
`endif

endmodule
