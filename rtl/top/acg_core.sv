module acg_core
  import acg_pkg::*;
#(
    parameter int unsigned ID_W = 8,
    parameter bit REQUESTER = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // axi subordinate
    input  logic                   i_s_awvalid,
    output logic                   o_s_awready,
    input  logic [       ID_W-1:0] i_s_awid,
    input  logic [     ADDR_W-1:0] i_s_awaddr,
    input  logic [  AXI_LEN_W-1:0] i_s_awlen,
    input  logic [ AXI_SIZE_W-1:0] i_s_awsize,
    input  logic [AXI_BURST_W-1:0] i_s_awburst,
    input  logic [ AXI_ATOP_W-1:0] i_s_awatop,
    input  logic                   i_s_wvalid,
    output logic                   o_s_wready,
    input  logic [ AXI_DATA_W-1:0] i_s_wdata,
    input  logic [ AXI_STRB_W-1:0] i_s_wstrb,
    input  logic                   i_s_wlast,
    output logic                   o_s_bvalid,
    input  logic                   i_s_bready,
    output logic [       ID_W-1:0] o_s_bid,
    output logic [ AXI_RESP_W-1:0] o_s_bresp,
    input  logic                   i_s_arvalid,
    output logic                   o_s_arready,
    input  logic [       ID_W-1:0] i_s_arid,
    input  logic [     ADDR_W-1:0] i_s_araddr,
    input  logic [  AXI_LEN_W-1:0] i_s_arlen,
    input  logic [ AXI_SIZE_W-1:0] i_s_arsize,
    input  logic [AXI_BURST_W-1:0] i_s_arburst,
    output logic                   o_s_rvalid,
    input  logic                   i_s_rready,
    output logic [       ID_W-1:0] o_s_rid,
    output logic [ AXI_DATA_W-1:0] o_s_rdata,
    output logic [ AXI_RESP_W-1:0] o_s_rresp,
    output logic                   o_s_rlast,

    // axi manager
    output logic                   o_m_awvalid,
    input  logic                   i_m_awready,
    output logic [     M_ID_W-1:0] o_m_awid,
    output logic [     ADDR_W-1:0] o_m_awaddr,
    output logic [  AXI_LEN_W-1:0] o_m_awlen,
    output logic [ AXI_SIZE_W-1:0] o_m_awsize,
    output logic [AXI_BURST_W-1:0] o_m_awburst,
    output logic                   o_m_awlock,
    output logic [AXI_CACHE_W-1:0] o_m_awcache,
    output logic [ AXI_PROT_W-1:0] o_m_awprot,
    output logic                   o_m_wvalid,
    input  logic                   i_m_wready,
    output logic [ AXI_DATA_W-1:0] o_m_wdata,
    output logic [ AXI_STRB_W-1:0] o_m_wstrb,
    output logic                   o_m_wlast,
    input  logic                   i_m_bvalid,
    output logic                   o_m_bready,
    input  logic [     M_ID_W-1:0] i_m_bid,
    input  logic [ AXI_RESP_W-1:0] i_m_bresp,
    output logic                   o_m_arvalid,
    input  logic                   i_m_arready,
    output logic [     M_ID_W-1:0] o_m_arid,
    output logic [     ADDR_W-1:0] o_m_araddr,
    output logic [  AXI_LEN_W-1:0] o_m_arlen,
    output logic [ AXI_SIZE_W-1:0] o_m_arsize,
    output logic [AXI_BURST_W-1:0] o_m_arburst,
    output logic                   o_m_arlock,
    output logic [AXI_CACHE_W-1:0] o_m_arcache,
    output logic [ AXI_PROT_W-1:0] o_m_arprot,
    input  logic                   i_m_rvalid,
    output logic                   o_m_rready,
    input  logic [     M_ID_W-1:0] i_m_rid,
    input  logic [ AXI_DATA_W-1:0] i_m_rdata,
    input  logic [ AXI_RESP_W-1:0] i_m_rresp,
    input  logic                   i_m_rlast,

    // flit transmit
    output logic              o_tx_valid,
    input  logic              i_tx_ready,
    output logic [BEAT_W-1:0] o_tx_data,
    output logic              o_tx_last,

    // flit receive
    input logic              i_rx_valid,
    input logic [BEAT_W-1:0] i_rx_data,
    input logic              i_rx_last,
    input logic              i_rx_fec_err,

    // pcs lane control
    output logic [LANES-1:0] o_pcs_lane_mask,
    output logic             o_pcs_req,
    input  logic             i_pcs_ack,

    // apb
    input  logic        i_apb_psel,
    input  logic        i_apb_penable,
    input  logic        i_apb_pwrite,
    input  logic [11:0] i_apb_paddr,
    input  logic [31:0] i_apb_pwdata,
    input  logic [ 3:0] i_apb_pstrb,
    input  logic [ 2:0] i_apb_pprot,
    output logic [31:0] o_apb_prdata,
    output logic        o_apb_pready,
    output logic        o_apb_pslverr,

    output logic o_irq
);

  // handshake outputs held low during reset
  logic s_awready_int;
  logic s_wready_int;
  logic s_arready_int;
  logic s_rvalid_int;
  logic s_bvalid_int;
  logic m_awvalid_int;
  logic m_wvalid_int;
  logic m_bready_int;
  logic m_arvalid_int;
  logic m_rready_int;
  logic tx_valid_int;
  logic pcs_req_int;
  logic apb_pready_int;
  logic irq_int;

  assign o_s_awready  = s_awready_int && i_rst_n;
  assign o_s_wready   = s_wready_int && i_rst_n;
  assign o_s_arready  = s_arready_int && i_rst_n;
  assign o_s_rvalid   = s_rvalid_int && i_rst_n;
  assign o_s_bvalid   = s_bvalid_int && i_rst_n;
  assign o_m_awvalid  = m_awvalid_int && i_rst_n;
  assign o_m_wvalid   = m_wvalid_int && i_rst_n;
  assign o_m_bready   = m_bready_int && i_rst_n;
  assign o_m_arvalid  = m_arvalid_int && i_rst_n;
  assign o_m_rready   = m_rready_int && i_rst_n;
  assign o_tx_valid   = tx_valid_int && i_rst_n;
  assign o_pcs_req    = pcs_req_int && i_rst_n;
  assign o_apb_pready = apb_pready_int && i_rst_n;
  assign o_irq        = irq_int && i_rst_n;

  // register block outputs
  csr_cfg_t cfg;
  window_t [NUM_WINDOWS-1:0] windows;
  logic [NUM_SOURCES-1:0][ADMIT_W-1:0] admit_limit;
  dst_limit_t [NUM_NODES-1:0] dst_limit;
  hold_limit_t [NUM_SOURCES-1:0] hold_limit;
  csr_event_t events;
  csr_event_t dll_events;
  width_e width;

  // link state
  logic link_up;
  logic link_reset;
  logic [EPOCH_W-1:0] epoch;
  logic lanes_up;
  logic pay_hold;
  logic pay_stopped;
  logic tx_quiet;
  pm_fields_t pm_tx;
  pm_fields_t pm_rx;
  logic pm_rx_valid;
  logic pm_rx_init;
  logic pm_sent;

  // request queue
  logic req_valid;
  logic req_ready;
  txn_t req_txn;

  // response queue
  logic rsp_valid;
  logic rsp_ready;
  txn_t rsp_txn;

  // packer to link layer
  logic pay_valid;
  logic pay_ready;
  pay_beat_t pay;
  logic [7:0] backlog;

  // link layer to unpacker
  logic rx_pay_valid;
  pay_beat_t rx_pay;

  // unpacker outputs
  logic req_hdr_valid;
  txn_hdr_t req_hdr;
  slot_info_vec_t req_info;
  logic rsp_hdr_valid;
  txn_hdr_t rsp_hdr;
  slot_info_vec_t rsp_info;
  logic [PAY_W-1:0] rx_slots;
  err_report_t rx_error;
  err_report_t link_error;

  // credits
  logic credit_req_hdr;
  logic credit_req_data;
  logic credit_rsp_hdr;
  logic credit_rsp_data;
  credit_vec_t own_credit_cum;
  logic peer_credit_init;
  credit_vec_t peer_grant;
  logic peer_credit_update;
  credit_vec_t peer_credit_cum;

  // unit events
  logic ore_decerr;
  logic rob_timeout;
  logic rob_late_rsp;
  logic ibc_decerr;
  logic ibc_slverr;
  logic ibc_store_busy;
  logic ibc_hold_excess;
  logic rsp_dropped;

  // error logs and admission stalls
  err_report_vec_t err_reports;
  logic [NUM_ERR_CLASSES-1:0] err_second;
  logic [NUM_SOURCES-1:0] admit_stall;
  err_report_t ore_err_decerr;
  err_report_t ore_err_protocol;
  logic ore_err_protocol_second;
  logic ore_axi_protocol;
  err_report_t rob_err_timeout;
  err_report_t rob_err_late_rsp;
  err_report_t ibc_err_decerr;
  err_report_t ibc_err_slverr;
  logic ibc_err_slverr_second;
  err_report_t dll_err_crc;
  err_report_t dll_err_nak;
  err_report_t dll_err_replay_limit;
  err_report_t dll_err_link_down;
  err_report_t credit_report;
  logic credit_overflow;
  width_e width_r;


  if (REQUESTER) begin : g_requester
    // tag allocation
    logic tag_valid;
    logic [TAG_W-1:0] tag;
    logic [GEN_W-1:0] tag_gen;
    logic granule_valid;
    logic [ROB_GRANULE_W-1:0] granule;
    logic alloc_valid;
    alloc_t alloc;
    logic release_valid;
    logic [TAG_W-1:0] release_tag;
    logic [NODE_W-1:0] release_dst;
    logic release_write;

    // subordinate ids are carried at full width inside
    logic [AXI_ID_MAX_W-1:0] s_bid;
    logic [AXI_ID_MAX_W-1:0] s_rid;

    acg_ore u_ore (
        .i_clk                (i_clk),
        .i_rst_n              (i_rst_n),
        .i_s_awvalid          (i_s_awvalid),
        .o_s_awready          (s_awready_int),
        .i_s_awid             (AXI_ID_MAX_W'(i_s_awid)),
        .i_s_awaddr           (i_s_awaddr),
        .i_s_awlen            (i_s_awlen),
        .i_s_awsize           (i_s_awsize),
        .i_s_awburst          (i_s_awburst),
        .i_s_awatop           (i_s_awatop),
        .i_s_wvalid           (i_s_wvalid),
        .o_s_wready           (s_wready_int),
        .i_s_wdata            (i_s_wdata),
        .i_s_wstrb            (i_s_wstrb),
        .i_s_wlast            (i_s_wlast),
        .i_s_arvalid          (i_s_arvalid),
        .o_s_arready          (s_arready_int),
        .i_s_arid             (AXI_ID_MAX_W'(i_s_arid)),
        .i_s_araddr           (i_s_araddr),
        .i_s_arlen            (i_s_arlen),
        .i_s_arsize           (i_s_arsize),
        .i_s_arburst          (i_s_arburst),
        .i_node_id            (cfg.node_id),
        .i_windows            (windows),
        .i_dst_limit          (dst_limit),
        .i_tag_valid          (tag_valid),
        .i_tag                (tag),
        .i_tag_gen            (tag_gen),
        .i_granule_valid      (granule_valid),
        .i_granule            (granule),
        .o_alloc_valid        (alloc_valid),
        .o_alloc              (alloc),
        .o_req_valid          (req_valid),
        .i_req_ready          (req_ready),
        .o_req_txn            (req_txn),
        .i_release_valid      (release_valid),
        .i_release_tag        (release_tag),
        .i_release_dst        (release_dst),
        .i_release_write      (release_write),
        .i_link_reset         (link_reset),
        .o_decerr             (ore_decerr),
        .o_axi_protocol       (ore_axi_protocol),
        .o_err_decerr         (ore_err_decerr),
        .o_err_protocol       (ore_err_protocol),
        .o_err_protocol_second(ore_err_protocol_second)
    );

    acg_rob u_rob (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .o_tag_valid      (tag_valid),
        .o_tag            (tag),
        .o_tag_gen        (tag_gen),
        .o_granule_valid  (granule_valid),
        .o_granule        (granule),
        .i_alloc_valid    (alloc_valid),
        .i_alloc          (alloc),
        .i_rsp_hdr_valid  (rsp_hdr_valid),
        .i_rsp_hdr        (rsp_hdr),
        .i_rsp_info       (rsp_info),
        .i_slots          (rx_slots),
        .o_s_rvalid       (s_rvalid_int),
        .i_s_rready       (i_s_rready),
        .o_s_rid          (s_rid),
        .o_s_rdata        (o_s_rdata),
        .o_s_rresp        (o_s_rresp),
        .o_s_rlast        (o_s_rlast),
        .o_s_bvalid       (s_bvalid_int),
        .i_s_bready       (i_s_bready),
        .o_s_bid          (s_bid),
        .o_s_bresp        (o_s_bresp),
        .o_credit_rsp_hdr (credit_rsp_hdr),
        .o_credit_rsp_data(credit_rsp_data),
        .i_tag_timeout    (cfg.tag_timeout),
        .i_link_reset     (link_reset),
        .o_timeout        (rob_timeout),
        .o_late_rsp       (rob_late_rsp),
        .o_err_timeout    (rob_err_timeout),
        .o_err_late_rsp   (rob_err_late_rsp),
        .o_release_valid  (release_valid),
        .o_release_tag    (release_tag),
        .o_release_dst    (release_dst),
        .o_release_write  (release_write)
    );

    assign rsp_dropped = 1'b0;
    assign o_s_rid     = ID_W'(s_rid);
    assign o_s_bid     = ID_W'(s_bid);
  end else begin : g_no_requester
    assign s_awready_int           = 1'b0;
    assign s_wready_int            = 1'b0;
    assign s_arready_int           = 1'b0;
    assign s_rvalid_int            = 1'b0;
    assign o_s_rdata               = '0;
    assign o_s_rresp               = '0;
    assign o_s_rlast               = 1'b0;
    assign s_bvalid_int            = 1'b0;
    assign o_s_bresp               = '0;
    assign o_s_rid                 = '0;
    assign o_s_bid                 = '0;
    assign req_valid               = 1'b0;
    assign req_txn                 = '0;
    assign ore_decerr              = 1'b0;
    assign ore_axi_protocol        = 1'b0;
    assign ore_err_decerr          = '0;
    assign ore_err_protocol        = '0;
    assign ore_err_protocol_second = 1'b0;
    assign rob_timeout             = 1'b0;
    assign rob_late_rsp            = 1'b0;
    assign rob_err_timeout         = '0;
    assign rob_err_late_rsp        = '0;
    // a response has no tag here, so it is dropped and counted and its credits returned
    assign rsp_dropped             = rsp_hdr_valid;
    assign credit_rsp_hdr          = rsp_hdr_valid;
    assign credit_rsp_data         = rsp_hdr_valid && rsp_hdr.has_data;

    // no subordinate port behind this core
    logic unused_subordinate;
    assign unused_subordinate = ^{
      i_s_awvalid,
      i_s_awid,
      i_s_awaddr,
      i_s_awlen,
      i_s_awsize,
      i_s_awburst,
      i_s_awatop,
      i_s_wvalid,
      i_s_wdata,
      i_s_wstrb,
      i_s_wlast,
      i_s_bready,
      i_s_arvalid,
      i_s_arid,
      i_s_araddr,
      i_s_arlen,
      i_s_arsize,
      i_s_arburst,
      i_s_rready,
      dst_limit,
      windows,
      req_ready,
      rsp_hdr,
      rsp_info
    };
  end


  acg_ibc u_ibc (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_req_hdr_valid     (req_hdr_valid),
      .i_req_hdr           (req_hdr),
      .i_req_info          (req_info),
      .i_slots             (rx_slots),
      .o_m_awvalid         (m_awvalid_int),
      .i_m_awready         (i_m_awready),
      .o_m_awid            (o_m_awid),
      .o_m_awaddr          (o_m_awaddr),
      .o_m_awlen           (o_m_awlen),
      .o_m_awsize          (o_m_awsize),
      .o_m_awburst         (o_m_awburst),
      .o_m_awlock          (o_m_awlock),
      .o_m_awcache         (o_m_awcache),
      .o_m_awprot          (o_m_awprot),
      .o_m_wvalid          (m_wvalid_int),
      .i_m_wready          (i_m_wready),
      .o_m_wdata           (o_m_wdata),
      .o_m_wstrb           (o_m_wstrb),
      .o_m_wlast           (o_m_wlast),
      .i_m_bvalid          (i_m_bvalid),
      .o_m_bready          (m_bready_int),
      .i_m_bid             (i_m_bid),
      .i_m_bresp           (i_m_bresp),
      .o_m_arvalid         (m_arvalid_int),
      .i_m_arready         (i_m_arready),
      .o_m_arid            (o_m_arid),
      .o_m_araddr          (o_m_araddr),
      .o_m_arlen           (o_m_arlen),
      .o_m_arsize          (o_m_arsize),
      .o_m_arburst         (o_m_arburst),
      .o_m_arlock          (o_m_arlock),
      .o_m_arcache         (o_m_arcache),
      .o_m_arprot          (o_m_arprot),
      .i_m_rvalid          (i_m_rvalid),
      .o_m_rready          (m_rready_int),
      .i_m_rid             (i_m_rid),
      .i_m_rdata           (i_m_rdata),
      .i_m_rresp           (i_m_rresp),
      .i_m_rlast           (i_m_rlast),
      .o_rsp_valid         (rsp_valid),
      .i_rsp_ready         (rsp_ready),
      .o_rsp_txn           (rsp_txn),
      .o_credit_req_hdr    (credit_req_hdr),
      .o_credit_req_data   (credit_req_data),
      .i_node_id           (cfg.node_id),
      .i_admit_limit       (admit_limit),
      .i_hold_limit        (hold_limit),
      .o_hold_excess       (ibc_hold_excess),
      .i_atomic_retry_limit(cfg.atomic_retry_limit),
      .i_epoch             (epoch),
      .i_link_reset        (link_reset),
      .o_store_busy        (ibc_store_busy),
      .o_decerr            (ibc_decerr),
      .o_slverr            (ibc_slverr),
      .o_err_decerr        (ibc_err_decerr),
      .o_err_slverr        (ibc_err_slverr),
      .o_err_slverr_second (ibc_err_slverr_second),
      .o_admit_stall       (admit_stall)
  );

  acg_txp u_txp (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_req_valid      (req_valid),
      .o_req_ready      (req_ready),
      .i_req_txn        (req_txn),
      .i_rsp_valid      (rsp_valid),
      .o_rsp_ready      (rsp_ready),
      .i_rsp_txn        (rsp_txn),
      .i_credit_init    (peer_credit_init),
      .i_credit_grant   (peer_grant),
      .i_credit_update  (peer_credit_update),
      .i_credit_cum     (peer_credit_cum),
      .o_pay_valid      (pay_valid),
      .i_pay_ready      (pay_ready),
      .o_pay            (pay),
      .i_link_up        (link_up),
      .i_link_reset     (link_reset),
      .i_rsp_grant_limit(cfg.rsp_grant_limit),
      .o_backlog        (backlog)
  );

  acg_rxu u_rxu (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rx_valid       (rx_pay_valid),
      .i_rx             (rx_pay),
      .o_req_hdr_valid  (req_hdr_valid),
      .o_req_hdr        (req_hdr),
      .o_req_info       (req_info),
      .o_rsp_hdr_valid  (rsp_hdr_valid),
      .o_rsp_hdr        (rsp_hdr),
      .o_rsp_info       (rsp_info),
      .o_slots          (rx_slots),
      .i_credit_req_hdr (credit_req_hdr),
      .i_credit_req_data(credit_req_data),
      .i_credit_rsp_hdr (credit_rsp_hdr),
      .i_credit_rsp_data(credit_rsp_data),
      .o_credit_cum     (own_credit_cum),
      .i_link_reset     (link_reset),
      .i_link_up        (link_up),
      .i_grant          (cfg.grant),
      .o_error          (rx_error),
      .o_credit_overflow(credit_overflow),
      .o_credit_report  (credit_report)
  );

  acg_dll u_dll (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_pay_valid       (pay_valid),
      .o_pay_ready       (pay_ready),
      .i_pay             (pay),
      .o_tx_valid        (tx_valid_int),
      .i_tx_ready        (i_tx_ready),
      .o_tx_data         (o_tx_data),
      .o_tx_last         (o_tx_last),
      .i_rx_valid        (i_rx_valid),
      .i_rx_data         (i_rx_data),
      .i_rx_last         (i_rx_last),
      .i_rx_fec_err      (i_rx_fec_err),
      .o_rx_valid        (rx_pay_valid),
      .o_rx              (rx_pay),
      .i_credit_cum      (own_credit_cum),
      .o_credit_init     (peer_credit_init),
      .o_credit_grant    (peer_grant),
      .o_credit_update   (peer_credit_update),
      .o_credit_cum      (peer_credit_cum),
      .o_link_up         (link_up),
      .o_link_reset      (link_reset),
      .o_epoch           (epoch),
      .i_lanes_up        (lanes_up),
      .i_pay_hold        (pay_hold),
      .o_pay_stopped     (pay_stopped),
      .i_pm_tx           (pm_tx),
      .o_pm_sent         (pm_sent),
      .o_pm_rx_valid     (pm_rx_valid),
      .o_pm_rx_init      (pm_rx_init),
      .o_pm_rx           (pm_rx),
      .o_tx_quiet        (tx_quiet),
      .i_store_busy      (ibc_store_busy),
      .i_rx_error        (rx_error),
      .i_credit_overflow (credit_overflow),
      .o_error           (link_error),
      .o_err_crc         (dll_err_crc),
      .o_err_nak         (dll_err_nak),
      .o_err_replay_limit(dll_err_replay_limit),
      .o_err_link_down   (dll_err_link_down),
      .i_cfg             (cfg),
      .o_events          (dll_events)
  );

  acg_lpm u_lpm (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_enable  (cfg.link_enable),
      .i_link_up      (link_up),
      .i_cfg          (cfg.pm),
      .o_pcs_lane_mask(o_pcs_lane_mask),
      .o_pcs_req      (pcs_req_int),
      .i_pcs_ack      (i_pcs_ack),
      .o_lanes_up     (lanes_up),
      .o_pay_hold     (pay_hold),
      .i_pay_stopped  (pay_stopped),
      .o_pm_tx        (pm_tx),
      .i_pm_sent      (pm_sent),
      .i_pm_rx_valid  (pm_rx_valid),
      .i_pm_rx_init   (pm_rx_init),
      .i_pm_rx        (pm_rx),
      .i_tx_quiet     (tx_quiet),
      .i_tx_valid     (o_tx_valid),
      .i_tx_ready     (i_tx_ready),
      .i_rx_valid     (i_rx_valid),
      .i_backlog      (backlog),
      .o_width        (width)
  );

  // unit event pulses into the counters
  always_comb begin
    events                 = dll_events;
    events.tag_timeout     = rob_timeout;
    events.late_response   = rob_late_rsp;
    events.decerr_tx       = ibc_decerr || ore_decerr;
    events.slverr_tx       = ibc_slverr;
    events.hold_excess     = ibc_hold_excess;
    events.rsp_dropped     = rsp_dropped;
    events.credit_overflow = credit_overflow;
    events.axi_protocol    = ore_axi_protocol;
    events.width_change    = (width != width_r) && (width != WIDTH_IDLE) && (width_r != WIDTH_IDLE);
  end

  // lane-count changes, idle entry and exit excluded
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) width_r <= WIDTH_IDLE;
    else width_r <= width;
  end

  // the subordinate's window miss wins a cycle shared with the completer's decerr
  always_comb begin
    err_reports                      = '0;
    err_reports[ERR_MALFORMED]       = link_error;
    err_reports[ERR_CRC]             = dll_err_crc;
    err_reports[ERR_NAK]             = dll_err_nak;
    err_reports[ERR_REPLAY_LIMIT]    = dll_err_replay_limit;
    err_reports[ERR_LINK_DOWN]       = dll_err_link_down;
    err_reports[ERR_TIMEOUT]         = rob_err_timeout;
    err_reports[ERR_LATE_RSP]        = rob_err_late_rsp;
    err_reports[ERR_DECERR]          = ore_err_decerr.valid ? ore_err_decerr : ibc_err_decerr;
    err_reports[ERR_SLVERR]          = ibc_err_slverr;
    err_reports[ERR_CREDIT_OVERFLOW] = credit_report;
    err_reports[ERR_AXI_PROTOCOL]    = ore_err_protocol;
  end

  // a report that lost its cycle to another of its class still counts
  always_comb begin
    err_second                   = '0;
    err_second[ERR_DECERR]       = ore_err_decerr.valid && ibc_err_decerr.valid;
    err_second[ERR_SLVERR]       = ibc_err_slverr_second;
    err_second[ERR_AXI_PROTOCOL] = ore_err_protocol_second;
  end

  acg_csr u_csr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_apb_psel   (i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite (i_apb_pwrite),
      .i_apb_paddr  (i_apb_paddr),
      .i_apb_pwdata (i_apb_pwdata),
      .i_apb_pstrb  (i_apb_pstrb),
      .i_apb_pprot  (i_apb_pprot),
      .o_apb_prdata (o_apb_prdata),
      .o_apb_pready (apb_pready_int),
      .o_apb_pslverr(o_apb_pslverr),
      .o_cfg        (cfg),
      .o_windows    (windows),
      .o_admit_limit(admit_limit),
      .o_dst_limit  (dst_limit),
      .o_hold_limit (hold_limit),
      .i_events     (events),
      .i_err        (err_reports),
      .i_err_second (err_second),
      .i_admit_stall(admit_stall),
      .i_width      (width),
      .i_link_up    (link_up),
      .i_lanes_up   (lanes_up),
      .o_irq        (irq_int)
  );

`ifndef SYNTHESIS
  initial begin
    assert (ID_W >= 1 && ID_W <= AXI_ID_MAX_W)
    else $fatal(1, "acg_core: ID_W must be 1 to %0d", AXI_ID_MAX_W);
  end
`endif

endmodule
