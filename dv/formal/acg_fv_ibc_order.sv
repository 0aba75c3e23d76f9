module acg_fv_ibc_order
  import acg_pkg::*;
  import acg_ibc_pkg::*;
#(
    parameter  int unsigned SOURCES    = 2,
    parameter  int unsigned ENTRIES    = 4,
    parameter  int unsigned ISSUED     = 2,
    parameter  int unsigned BLOCK_BITS = 1,
    localparam int unsigned ENTRY_W    = $clog2(ENTRIES),
    localparam int unsigned ISSUED_W   = $clog2(ISSUED)
) (
    input logic                                     i_clk,
    input logic                                     rst_n,
    input logic                                     enq_valid,
    input logic       [     SRC_W-1:0]              enq_src,
    input logic       [   ENTRY_W-1:0]              enq_entry,
    input logic                                     open_valid_nxt,
    input logic       [   ENTRY_W-1:0]              open_entry_nxt,
    input logic       [   ENTRIES-1:0]              aborted,
    input logic       [           1:0]              hdr_kind,
    input parse_err_e                               hdr_err,
    input logic                                     hdr_has_data,
    input logic       [BLOCK_BITS-1:0]              hdr_block,
    input logic       [   EPOCH_W-1:0]              epoch,
    input logic                                     link_reset,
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

  logic                       first_r = 1'b1;
  entry_t                     hdr_rdata;
  logic     [      SRC_W-1:0] hdr_release_src;
  logic                       irt_alloc;
  ctx_t                       irt_ctx;
  logic     [     ISSUED-1:0] irt_busy_r;
  logic     [      SRC_W-1:0] irt_src_r       [ISSUED];
  hz_kind_e                   irt_hz_r        [ISSUED];
  logic     [BLOCK_TAG_W-1:0] irt_tag_r       [ISSUED];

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
      .o_hdr_ren        (),
      .o_hdr_raddr      (),
      .i_hdr_rdata      (hdr_rdata),
      .o_hdr_release    (),
      .o_hdr_release_idx(),
      .o_hdr_release_src(hdr_release_src),
      .o_credit_req_hdr (),
      .i_epoch          (epoch),
      .i_link_reset     (link_reset),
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
      .o_aw_valid       (),
      .o_aw_addr        (),
      .o_aw_len         (),
      .o_aw_src         (),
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

  // header buffer
  // The header of an entry names the source it was taken for, as the scheduler's own record
  // of that entry shows. Every other field is free at every read, and the address varies only
  // in its lowest block bits, so the hazard table sees few distinct blocks.
  always_comb begin
    hdr_rdata          = '0;
    hdr_rdata.src      = u_dut.held_src_r[u_dut.read_entry_r];
    hdr_rdata.err      = hdr_err;
    hdr_rdata.has_data = hdr_has_data;
    hdr_rdata.addr     = ADDR_W'(hdr_block) << BLOCK_OFS_W;
    case (hdr_kind)
      2'd0: hdr_rdata.opcode = OP_READ;
      2'd1: hdr_rdata.opcode = OP_WRITE;
      2'd2: hdr_rdata.opcode = OP_ATOMIC_STORE;
      default: hdr_rdata.opcode = OP_ATOMIC_COMPARE;
    endcase
  end

  // issued-request table
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!rst_n) begin
      irt_busy_r <= '0;
    end else begin
      if (done_valid) irt_busy_r[done_idx] <= 1'b0;
      if (irt_alloc) begin
        irt_busy_r[irt_idx] <= 1'b1;
        irt_src_r[irt_idx]  <= hdr_release_src;
        irt_hz_r[irt_idx]   <= irt_ctx.hz;
        irt_tag_r[irt_idx]  <= irt_ctx.block_tag;
      end
    end
  end

  // environment
  // Header credits bound the entries held, so an arriving request always finds a free entry.
  // Local memory answers only requests issued to it, with the context they were issued with.
  always_comb begin
    if (first_r) assume (!rst_n);
    if (enq_valid) assume ((32'(enq_src) < SOURCES) && !u_dut.held_r[enq_entry]);
    if (irt_valid) assume (!irt_busy_r[irt_idx]);
    if (done_valid) assume (irt_busy_r[done_idx]);
  end

endmodule
