module acg_ibc
  import acg_pkg::*;
  import acg_ibc_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_req_hdr_valid,
    input  txn_hdr_t                                      i_req_hdr,
    input  slot_info_vec_t                                i_req_info,
    input  logic           [      PAY_W-1:0]              i_slots,
    output logic                                          o_m_awvalid,
    input  logic                                          i_m_awready,
    output logic           [     M_ID_W-1:0]              o_m_awid,
    output logic           [     ADDR_W-1:0]              o_m_awaddr,
    output logic           [  AXI_LEN_W-1:0]              o_m_awlen,
    output logic           [ AXI_SIZE_W-1:0]              o_m_awsize,
    output logic           [AXI_BURST_W-1:0]              o_m_awburst,
    output logic                                          o_m_awlock,
    output logic           [AXI_CACHE_W-1:0]              o_m_awcache,
    output logic           [ AXI_PROT_W-1:0]              o_m_awprot,
    output logic                                          o_m_wvalid,
    input  logic                                          i_m_wready,
    output logic           [ AXI_DATA_W-1:0]              o_m_wdata,
    output logic           [ AXI_STRB_W-1:0]              o_m_wstrb,
    output logic                                          o_m_wlast,
    input  logic                                          i_m_bvalid,
    output logic                                          o_m_bready,
    input  logic           [     M_ID_W-1:0]              i_m_bid,
    input  logic           [ AXI_RESP_W-1:0]              i_m_bresp,
    output logic                                          o_m_arvalid,
    input  logic                                          i_m_arready,
    output logic           [     M_ID_W-1:0]              o_m_arid,
    output logic           [     ADDR_W-1:0]              o_m_araddr,
    output logic           [  AXI_LEN_W-1:0]              o_m_arlen,
    output logic           [ AXI_SIZE_W-1:0]              o_m_arsize,
    output logic           [AXI_BURST_W-1:0]              o_m_arburst,
    output logic                                          o_m_arlock,
    output logic           [AXI_CACHE_W-1:0]              o_m_arcache,
    output logic           [ AXI_PROT_W-1:0]              o_m_arprot,
    input  logic                                          i_m_rvalid,
    output logic                                          o_m_rready,
    input  logic           [     M_ID_W-1:0]              i_m_rid,
    input  logic           [ AXI_DATA_W-1:0]              i_m_rdata,
    input  logic           [ AXI_RESP_W-1:0]              i_m_rresp,
    input  logic                                          i_m_rlast,
    output logic                                          o_rsp_valid,
    input  logic                                          i_rsp_ready,
    output txn_t                                          o_rsp_txn,
    output logic                                          o_credit_req_hdr,
    output logic                                          o_credit_req_data,
    input  logic           [     NODE_W-1:0]              i_node_id,
    input  logic           [NUM_SOURCES-1:0][ADMIT_W-1:0] i_admit_limit,
    input  hold_limit_t    [NUM_SOURCES-1:0]              i_hold_limit,
    output logic                                          o_hold_excess,
    input  logic           [            3:0]              i_atomic_retry_limit,
    input  logic           [    EPOCH_W-1:0]              i_epoch,
    input  logic                                          i_link_reset,
    output logic                                          o_store_busy,
    output logic                                          o_decerr,
    output logic                                          o_slverr,
    output err_report_t                                   o_err_decerr,
    output err_report_t                                   o_err_slverr,
    output logic                                          o_err_slverr_second,
    output logic           [NUM_SOURCES-1:0]              o_admit_stall
);

  localparam int unsigned AX_W = M_ID_W + ADDR_W + AXI_LEN_W + 1;

  // intake to scheduler
  logic                                          credit_req_hdr;
  logic                                          credit_req_data;
  logic                                          enq_valid;
  logic        [          SRC_W-1:0]             enq_src;
  logic        [      IBC_HDR_W-1:0]             enq_entry;
  logic        [  IBC_GRANULE_W-1:0]             enq_granule;
  logic                                          open_valid_nxt;
  logic        [      IBC_HDR_W-1:0]             open_entry_nxt;
  logic        [IBC_HDR_ENTRIES-1:0]             aborted;
  logic                                          hdr_ren;
  logic        [      IBC_HDR_W-1:0]             hdr_raddr;
  entry_t                                        hdr_rdata;
  logic                                          hdr_release;
  logic        [      IBC_HDR_W-1:0]             hdr_release_idx;
  logic        [          SRC_W-1:0]             hdr_release_src;
  logic        [        IBC_HDR_W:0]             hdr_used;
  logic        [    IBC_GRANULE_W:0]             gran_used;
  logic                                          enq_has_data;
  logic                                          intake_staged;

  // write-data buffer
  logic        [                1:0]             push_first;
  stage_t      [                1:0]             first;
  logic        [                1:0]             push_second;
  stage_t      [                1:0]             second;
  logic        [                1:0]             read_free;
  logic        [                1:0]             buf_read;
  logic        [  IBC_GRANULE_W-1:0]             buf_read_granule;
  logic        [                1:0][BANK_W-1:0] buf_read_data;
  logic                                          gran_release;
  logic        [  IBC_GRANULE_W-1:0]             gran_release_idx;

  // issue
  logic                                          irt_valid;
  logic        [          IRT_W-1:0]             irt_idx;
  logic                                          irt_alloc;
  ctx_t                                          irt_ctx;
  logic                                          sched_ar_valid;
  logic        [         ADDR_W-1:0]             sched_ar_addr;
  logic                                          sched_ar_len;
  logic                                          sched_aw_valid;
  logic        [         ADDR_W-1:0]             sched_aw_addr;
  logic                                          sched_aw_len;
  logic        [          SRC_W-1:0]             sched_aw_src;
  logic                                          sched_atomic_valid;
  atomic_req_t                                   sched_atomic_req;
  logic                                          sched_job_valid;
  job_t                                          sched_job;
  logic                                          err_valid;
  logic        [     AXI_RESP_W-1:0]             err_resp;
  logic                                          err_ready;
  logic                                          done_valid;
  logic        [          SRC_W-1:0]             done_src;
  hz_kind_e                                      done_hz;
  logic        [    BLOCK_TAG_W-1:0]             done_tag;
  logic        [          IRT_W-1:0]             done_idx;

  // atomics
  logic                                          atomic_ready;
  logic        [     SLOT_IDX_W-1:0]             atomic_free_slot;
  logic                                          opnd_valid;
  logic        [     SLOT_IDX_W-1:0]             opnd_slot;
  logic        [          WIN_W-1:0]             opnd_data;
  logic                                          atomic_ar_req;
  logic        [     SLOT_IDX_W-1:0]             atomic_ar_slot;
  logic        [         ADDR_W-1:0]             atomic_ar_addr;
  logic                                          atomic_ar_grant;
  logic                                          atomic_aw_req;
  logic        [     SLOT_IDX_W-1:0]             atomic_aw_slot;
  logic        [         ADDR_W-1:0]             atomic_aw_addr;
  logic                                          atomic_aw_lock;
  logic                                          atomic_aw_grant;
  logic        [     SLOT_IDX_W-1:0]             wslot;
  logic        [          WIN_W-1:0]             slot_window;
  logic        [      WIN_BYTES-1:0]             slot_strb;
  logic        [                1:0]             slot_pos;
  logic                                          atomic_r_valid;
  logic        [     SLOT_IDX_W-1:0]             atomic_r_slot;
  logic                                          atomic_b_valid;
  logic        [     SLOT_IDX_W-1:0]             atomic_b_slot;
  logic        [     AXI_RESP_W-1:0]             atomic_b_resp;
  logic                                          atomic_done_valid;
  logic        [          IRT_W-1:0]             atomic_done_irt;
  logic        [     AXI_RESP_W-1:0]             atomic_done_resp;
  logic        [          IRT_W-1:0]             atomic_slot_irt_r  [ATOMIC_POOL];
  logic        [IBC_IRT_ENTRIES-1:0]             atomic_mem_err_r;
  logic                                          atomic_done_fail;
  logic                                          sched_slverr;
  err_report_t                                   sched_err_slverr;
  logic                                          rsp_atomic_fail;
  err_report_t                                   rsp_err_atomic;
  logic        [         SLOT_W-1:0]             atomic_done_data;
  logic                                          atomic_done_ready;

  // channel sharing
  logic                                          ar_ready;
  logic                                          aw_sched_ready;
  logic                                          job_ready;
  logic                                          job_valid;
  job_t                                          job;
  logic        [           AX_W-1:0]             ar_in;
  logic        [           AX_W-1:0]             ar_out;

  // local read return, registered
  logic                                          m_r_valid_r;
  logic        [         M_ID_W-1:0]             m_r_id_r;
  logic        [     AXI_DATA_W-1:0]             m_r_data_r;
  logic        [     AXI_RESP_W-1:0]             m_r_resp_r;
  logic                                          m_r_last_r;

  acg_ibc_intake u_intake (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_req_hdr_valid   (i_req_hdr_valid),
      .i_req_hdr         (i_req_hdr),
      .i_req_info        (i_req_info),
      .i_slots           (i_slots),
      .i_node_id         (i_node_id),
      .i_epoch           (i_epoch),
      .i_link_reset      (i_link_reset),
      .o_enq_valid       (enq_valid),
      .o_enq_src         (enq_src),
      .o_enq_entry       (enq_entry),
      .o_enq_granule     (enq_granule),
      .o_open_valid_nxt  (open_valid_nxt),
      .o_open_entry_nxt  (open_entry_nxt),
      .o_aborted         (aborted),
      .i_hdr_ren         (hdr_ren),
      .i_hdr_raddr       (hdr_raddr),
      .o_hdr_rdata       (hdr_rdata),
      .i_hdr_release     (hdr_release),
      .i_hdr_release_idx (hdr_release_idx),
      .i_gran_release    (gran_release),
      .i_gran_release_idx(gran_release_idx),
      .o_push_first      (push_first),
      .o_first           (first),
      .o_push_second     (push_second),
      .o_second          (second),
      .o_hdr_used        (hdr_used),
      .o_gran_used       (gran_used),
      .o_enq_has_data    (enq_has_data),
      .o_staged          (intake_staged)
  );

  // held entries per source, checked and never enforced
  acg_ibc_hold u_hold (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_hold_limit      (i_hold_limit),
      .i_alloc           (enq_valid),
      .i_alloc_src       (enq_src),
      .i_alloc_data      (enq_has_data),
      .i_alloc_granule   (enq_granule),
      .i_hdr_release     (hdr_release),
      .i_hdr_release_src (hdr_release_src),
      .i_gran_release    (gran_release),
      .i_gran_release_idx(gran_release_idx),
      .o_excess          (o_hold_excess)
  );

  acg_ibc_wbuf u_wbuf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push_first  (push_first),
      .i_first       (first),
      .i_push_second (push_second),
      .i_second      (second),
      .o_read_free   (read_free),
      .i_read        (buf_read),
      .i_read_granule(buf_read_granule),
      .o_read_data   (buf_read_data)
  );

  acg_ibc_sched u_sched (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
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
      .o_credit_req_hdr (credit_req_hdr),
      .i_epoch          (i_epoch),
      .i_link_reset     (i_link_reset),
      .i_admit_limit    (i_admit_limit),
      .i_done_valid     (done_valid),
      .i_done_src       (done_src),
      .i_done_hz        (done_hz),
      .i_done_tag       (done_tag),
      .i_done_idx       (done_idx),
      .i_irt_valid      (irt_valid),
      .i_irt_idx        (irt_idx),
      .o_irt_alloc      (irt_alloc),
      .o_irt_ctx        (irt_ctx),
      .i_ar_ok          (ar_ready && !atomic_ar_req),
      .i_aw_ok          (aw_sched_ready),
      .i_atomic_ok      (atomic_ready && job_ready && !atomic_aw_req),
      .i_job_ok         (job_ready && !atomic_aw_req),
      .i_err_ok         (err_ready),
      .o_ar_valid       (sched_ar_valid),
      .o_ar_addr        (sched_ar_addr),
      .o_ar_len         (sched_ar_len),
      .o_aw_valid       (sched_aw_valid),
      .o_aw_addr        (sched_aw_addr),
      .o_aw_len         (sched_aw_len),
      .o_aw_src         (sched_aw_src),
      .o_atomic_valid   (sched_atomic_valid),
      .o_atomic_req     (sched_atomic_req),
      .i_atomic_slot    (atomic_free_slot),
      .o_job_valid      (sched_job_valid),
      .o_job            (sched_job),
      .o_err_valid      (err_valid),
      .o_err_resp       (err_resp),
      .o_decerr         (o_decerr),
      .o_slverr         (sched_slverr),
      .o_err_decerr     (o_err_decerr),
      .o_err_slverr     (sched_err_slverr),
      .o_admit_stall    (o_admit_stall)
  );

  // atomics own the address channels over new requests
  assign atomic_ar_grant = atomic_ar_req && ar_ready;

  assign ar_in = atomic_ar_req ?
      {MID_ATOMIC_BASE + M_ID_W'(atomic_ar_slot), atomic_ar_addr, AXI_LEN_W'(0), 1'b1} :
      {MID_READ_BASE | M_ID_W'(irt_idx), sched_ar_addr, AXI_LEN_W'(sched_ar_len), 1'b0};

  acg_skid #(
      .WIDTH(AX_W)
  ) u_ar_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(atomic_ar_req || sched_ar_valid),
      .o_ready(ar_ready),
      .i_data (ar_in),
      .o_valid(o_m_arvalid),
      .i_ready(i_m_arready),
      .o_data (ar_out)
  );

  assign {o_m_arid, o_m_araddr, o_m_arlen, o_m_arlock} = ar_out;

  assign o_m_arsize                                    = AXI_SIZE_W'(7);
  assign o_m_arburst                                   = BURST_INCR;
  assign o_m_arcache                                   = 4'b0011;
  assign o_m_arprot                                    = '0;

  acg_ibc_aw u_aw (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_job_ready   (job_ready),
      .i_sched_valid (sched_aw_valid),
      .o_sched_ready (aw_sched_ready),
      .i_sched_src   (sched_aw_src),
      .i_sched_addr  (sched_aw_addr),
      .i_sched_len   (sched_aw_len),
      .i_atomic_req  (atomic_aw_req),
      .o_atomic_grant(atomic_aw_grant),
      .i_atomic_slot (atomic_aw_slot),
      .i_atomic_addr (atomic_aw_addr),
      .i_atomic_lock (atomic_aw_lock),
      .o_m_awvalid   (o_m_awvalid),
      .i_m_awready   (i_m_awready),
      .o_m_awid      (o_m_awid),
      .o_m_awaddr    (o_m_awaddr),
      .o_m_awlen     (o_m_awlen),
      .o_m_awlock    (o_m_awlock)
  );

  assign o_m_awsize  = AXI_SIZE_W'(7);
  assign o_m_awburst = BURST_INCR;
  assign o_m_awcache = 4'b0011;
  assign o_m_awprot  = '0;

  // w jobs follow aw order
  always_comb begin
    job = sched_job;
    if (atomic_aw_grant) begin
      job      = '0;
      job.kind = JOB_ATOMIC;
      job.slot = atomic_aw_slot;
    end
  end
  assign job_valid = atomic_aw_grant || sched_job_valid;

  acg_ibc_feeder u_feeder (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_job_valid       (job_valid),
      .i_job             (job),
      .o_job_ready       (job_ready),
      .i_read_free       (read_free),
      .o_read            (buf_read),
      .o_read_granule    (buf_read_granule),
      .i_read_data       (buf_read_data),
      .o_gran_release    (gran_release),
      .o_gran_release_idx(gran_release_idx),
      .o_credit_req_data (credit_req_data),
      .i_epoch           (i_epoch),
      .o_opnd_valid      (opnd_valid),
      .o_opnd_slot       (opnd_slot),
      .o_opnd_data       (opnd_data),
      .o_wslot           (wslot),
      .i_slot_window     (slot_window),
      .i_slot_strb       (slot_strb),
      .i_slot_pos        (slot_pos),
      .o_m_wvalid        (o_m_wvalid),
      .i_m_wready        (i_m_wready),
      .o_m_wdata         (o_m_wdata),
      .o_m_wstrb         (o_m_wstrb),
      .o_m_wlast         (o_m_wlast)
  );

  acg_ibc_atomic u_atomic (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_retry_limit(i_atomic_retry_limit),
      .o_ready      (atomic_ready),
      .o_free_slot  (atomic_free_slot),
      .i_alloc      (sched_atomic_valid),
      .i_req        (sched_atomic_req),
      .i_opnd_valid (opnd_valid),
      .i_opnd_slot  (opnd_slot),
      .i_opnd_data  (opnd_data),
      .o_ar_req     (atomic_ar_req),
      .o_ar_slot    (atomic_ar_slot),
      .o_ar_addr    (atomic_ar_addr),
      .i_ar_grant   (atomic_ar_grant),
      .i_r_valid    (atomic_r_valid),
      .i_r_slot     (atomic_r_slot),
      .i_r_data     (m_r_data_r),
      .i_r_resp     (m_r_resp_r),
      .o_aw_req     (atomic_aw_req),
      .o_aw_slot    (atomic_aw_slot),
      .o_aw_addr    (atomic_aw_addr),
      .o_aw_lock    (atomic_aw_lock),
      .i_aw_grant   (atomic_aw_grant),
      .i_wslot      (wslot),
      .o_slot_window(slot_window),
      .o_slot_strb  (slot_strb),
      .o_slot_pos   (slot_pos),
      .i_b_valid    (atomic_b_valid),
      .i_b_slot     (atomic_b_slot),
      .i_b_resp     (atomic_b_resp),
      .o_done_valid (atomic_done_valid),
      .o_done_irt   (atomic_done_irt),
      .o_done_resp  (atomic_done_resp),
      .o_done_data  (atomic_done_data),
      .i_done_ready (atomic_done_ready)
  );

  // R beats are registered before the read-return buffer looks up their entry, because that
  // lookup drives the RAM write enables. RREADY is high from the first cycle after reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) m_r_valid_r <= 1'b0;
    else m_r_valid_r <= i_m_rvalid && o_m_rready;
  end

  always_ff @(posedge i_clk) begin
    if (i_m_rvalid) begin
      m_r_id_r   <= i_m_rid;
      m_r_data_r <= i_m_rdata;
      m_r_resp_r <= i_m_rresp;
      m_r_last_r <= i_m_rlast;
    end
  end

  acg_ibc_rsp u_rsp (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_node_id          (i_node_id),
      .i_epoch            (i_epoch),
      .i_link_reset       (i_link_reset),
      .o_irt_valid        (irt_valid),
      .o_irt_idx          (irt_idx),
      .i_irt_alloc        (irt_alloc),
      .i_irt_ctx          (irt_ctx),
      .i_read_issue       (sched_ar_valid),
      .i_read_len         (sched_ar_len),
      .i_write_issue      (sched_aw_valid),
      .i_write_src        (sched_aw_src),
      .i_err_valid        (err_valid),
      .i_err_resp         (err_resp),
      .o_err_ready        (err_ready),
      .o_m_rready         (o_m_rready),
      .i_r_valid          (m_r_valid_r),
      .i_r_id             (m_r_id_r),
      .i_r_data           (m_r_data_r),
      .i_r_resp           (m_r_resp_r),
      .i_r_last           (m_r_last_r),
      .i_m_bvalid         (i_m_bvalid),
      .o_m_bready         (o_m_bready),
      .i_m_bid            (i_m_bid),
      .i_m_bresp          (i_m_bresp),
      .o_atomic_r_valid   (atomic_r_valid),
      .o_atomic_r_slot    (atomic_r_slot),
      .o_atomic_b_valid   (atomic_b_valid),
      .o_atomic_b_slot    (atomic_b_slot),
      .o_atomic_b_resp    (atomic_b_resp),
      .i_atomic_done_valid(atomic_done_valid),
      .i_atomic_done_irt  (atomic_done_irt),
      .i_atomic_done_resp (atomic_done_resp),
      .i_atomic_done_fail (atomic_done_fail),
      .i_atomic_done_data (atomic_done_data),
      .o_atomic_done_ready(atomic_done_ready),
      .o_done_valid       (done_valid),
      .o_done_src         (done_src),
      .o_done_hz          (done_hz),
      .o_done_tag         (done_tag),
      .o_done_idx         (done_idx),
      .o_rsp_valid        (o_rsp_valid),
      .i_rsp_ready        (i_rsp_ready),
      .o_rsp_txn          (o_rsp_txn),
      .o_atomic_fail      (rsp_atomic_fail),
      .o_err_atomic       (rsp_err_atomic)
  );

  // An atomic answered SLVERR by local memory is not the completer's own error, so the errors
  // of each atomic's read and write are kept by its issued-request entry.
  always_ff @(posedge i_clk) begin
    if (sched_atomic_valid) atomic_slot_irt_r[atomic_free_slot] <= sched_atomic_req.irt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      atomic_mem_err_r <= '0;
    end else begin
      if (sched_atomic_valid) atomic_mem_err_r[sched_atomic_req.irt] <= 1'b0;
      if (atomic_r_valid && m_r_resp_r[1])
        atomic_mem_err_r[atomic_slot_irt_r[atomic_r_slot]] <= 1'b1;
      if (atomic_b_valid && atomic_b_resp[1])
        atomic_mem_err_r[atomic_slot_irt_r[atomic_b_slot]] <= 1'b1;
    end
  end

  assign atomic_done_fail = (atomic_done_resp == RESP_SLVERR) && !atomic_mem_err_r[atomic_done_irt];

  // both sources are registered reports, and the scheduler's wins a shared cycle
  assign o_slverr = sched_slverr || rsp_atomic_fail;
  assign o_err_slverr = sched_err_slverr.valid ? sched_err_slverr : rsp_err_atomic;
  assign o_err_slverr_second = sched_err_slverr.valid && rsp_err_atomic.valid;

  // Credits leave a cycle after their release. One from an older epoch can meet the link
  // reset that moves the epoch, so the reset cycle passes none.
  assign o_credit_req_hdr = credit_req_hdr && !i_link_reset;
  assign o_credit_req_data = credit_req_data && !i_link_reset;

  // Requests of an older link still hold header entries or granules, which the peer's next
  // grants count. Issued reads and atomics hold neither, because their responses are dropped.
  assign o_store_busy = (hdr_used != '0) || (gran_used != '0) || intake_staged;

`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_arvalid && !i_m_arready |=> o_m_arvalid && $stable(
      ar_out
  ));
  a_one_ar_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(atomic_ar_grant && sched_ar_valid));
  a_one_aw_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(atomic_aw_grant && sched_aw_valid));
  a_read_ids :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_arvalid && !o_m_arlock |-> o_m_arid[M_ID_W-1:IRT_W] == MID_READ_BASE[M_ID_W-1:IRT_W]);
  a_credit_hdr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_credit_req_hdr |-> $past(
      hdr_used
  ) != '0);
  a_credit_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_credit_req_data |-> $past(
      gran_used
  ) != '0);
`endif

endmodule
