module acg_ibc_rsp_data
  import acg_pkg::*;
  import acg_ibc_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [    NODE_W-1:0] i_node_id,
    input  logic                  i_link_reset,
    input  logic                  i_beat_valid,
    input  logic [     IRT_W-1:0] i_beat_idx,
    input  logic                  i_beat_bank,
    input  logic [AXI_DATA_W-1:0] i_beat_data,
    input  logic                  i_fetch,
    input  logic [     IRT_W-1:0] i_fetch_idx,
    input  logic                  i_load,
    input  ctx_t                  i_ctx,
    input  logic [AXI_RESP_W-1:0] i_status,
    input  logic                  i_is_read,
    input  logic [    SLOT_W-1:0] i_chunk,
    output logic                  o_free,
    output logic                  o_rsp_valid,
    input  logic                  i_rsp_ready,
    output txn_t                  o_rsp_txn
);

  logic     [             1:0][AXI_DATA_W-1:0] read_data;
  txn_hdr_t                                    rsp_hdr;
  logic     [BLOCK_CHUNKS-1:0][    SLOT_W-1:0] rsp_data;
  logic                                        out_advance;
  logic                                        out_valid_r;
  txn_hdr_t                                    out_hdr_r;
  logic     [BLOCK_CHUNKS-1:0][    SLOT_W-1:0] out_data_r;
  logic                                        spare_valid_r;
  txn_hdr_t                                    spare_hdr_r;
  logic     [BLOCK_CHUNKS-1:0][    SLOT_W-1:0] spare_data_r;

  // read data, one entry per issued-request entry and one bank per beat
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    acg_ram_1r1w #(
        .DEPTH(IBC_IRT_ENTRIES),
        .WIDTH(AXI_DATA_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ren  (i_fetch),
        .i_raddr(i_fetch_idx),
        .o_rdata(read_data[bank]),
        .i_wen  (i_beat_valid && (i_beat_bank == 1'(bank))),
        .i_waddr(i_beat_idx),
        .i_wdata(i_beat_data)
    );
  end

  // the completion path alone uses these context fields
  logic unused_ctx;
  assign unused_ctx = ^{i_ctx.epoch, i_ctx.hz, i_ctx.block_tag};

  // response header
  always_comb begin
    logic is_atomic_op;
    is_atomic_op = opcode_e'(i_ctx.opcode) inside {OP_ATOMIC_STORE, OP_ATOMIC_LOAD,
                                                   OP_ATOMIC_SWAP, OP_ATOMIC_COMPARE};
    rsp_hdr = '0;
    rsp_hdr.vc = VC_RSP;
    case (opcode_e'(i_ctx.opcode))
      OP_READ: rsp_hdr.opcode = OP_READ_RESP;
      OP_ATOMIC_LOAD, OP_ATOMIC_SWAP, OP_ATOMIC_COMPARE: rsp_hdr.opcode = OP_ATOMIC_RESP;
      default: rsp_hdr.opcode = OP_WRITE_RESP;
    endcase
    rsp_hdr.src    = i_node_id;
    rsp_hdr.dst    = i_ctx.src;
    rsp_hdr.tag    = i_ctx.tag;
    rsp_hdr.gen    = i_ctx.gen;
    rsp_hdr.addr   = i_ctx.addr;
    rsp_hdr.len_m1 = i_ctx.len_m1;
    if (is_atomic_op) begin
      rsp_hdr.first_chunk = i_ctx.addr[BLOCK_OFS_W-1-:CHUNK_W];
      rsp_hdr.last_chunk  = i_ctx.addr[BLOCK_OFS_W-1-:CHUNK_W];
    end else begin
      rsp_hdr.first_chunk = i_ctx.first_chunk;
      rsp_hdr.last_chunk  = i_ctx.last_chunk;
    end
    rsp_hdr.has_data = (rsp_hdr.opcode != OP_WRITE_RESP) &&
        (i_status == RESP_OKAY || i_status == RESP_EXOKAY);
    rsp_hdr.has_mask = 1'b0;
    rsp_hdr.size = i_ctx.size;
    rsp_hdr.atop = i_ctx.atop;
    rsp_hdr.resp = i_status;
  end

  // An atomic's chunk is repeated at every position, because only the chunk inside the
  // response's range is sent.
  always_comb begin
    logic first_word;
    first_word = i_ctx.first_chunk[CHUNK_W-1];
    if (i_is_read) begin
      rsp_data[WORD_GROUPS-1:0]            = read_data[0];
      rsp_data[BLOCK_CHUNKS-1:WORD_GROUPS] = first_word ? read_data[0] : read_data[1];
    end else begin
      rsp_data = {BLOCK_CHUNKS{i_chunk}};
    end
  end

  // output word and spare
  // A response is built only while the spare is empty, and the spare takes it when the output
  // stalls. The packer's ready then reaches only these two words and not the completion path.
  assign out_advance = !out_valid_r || i_rsp_ready;
  assign o_free      = !spare_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r   <= 1'b0;
      spare_valid_r <= 1'b0;
    end else if (i_link_reset) begin
      out_valid_r   <= 1'b0;
      spare_valid_r <= 1'b0;
    end else if (out_advance) begin
      out_valid_r   <= spare_valid_r || i_load;
      spare_valid_r <= 1'b0;
    end else if (i_load) begin
      spare_valid_r <= 1'b1;
    end
  end

  // each word loads only with a response, its data only when it carries data
  always_ff @(posedge i_clk) begin
    if (out_advance && spare_valid_r) begin
      out_hdr_r <= spare_hdr_r;
      if (spare_hdr_r.has_data) out_data_r <= spare_data_r;
    end else if (out_advance && i_load) begin
      out_hdr_r <= rsp_hdr;
      if (rsp_hdr.has_data) out_data_r <= rsp_data;
    end
    if (!out_advance && i_load) begin
      spare_hdr_r <= rsp_hdr;
      if (rsp_hdr.has_data) spare_data_r <= rsp_data;
    end
  end

  assign o_rsp_valid    = out_valid_r;
  assign o_rsp_txn.hdr  = out_hdr_r;
  assign o_rsp_txn.mask = '0;
  assign o_rsp_txn.data = out_data_r;

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rsp_valid && !i_rsp_ready && !i_link_reset |=> o_rsp_valid && $stable(
      o_rsp_txn
  ));
  a_load_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> o_free);
  a_spare_behind_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r |-> out_valid_r);
  c_spare_used :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r && !i_rsp_ready);
`endif

endmodule
