module tb_top;

  import acg_pkg::*;
  import acg_tb_pkg::*;

  localparam int ID_W = 8;
  localparam int NODE_A = 0;
  localparam int NODE_B = 1;
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_CTRL_INTERVAL = 12'h030;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h040;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h044;
  localparam logic [11:0] REG_WINDOW = 12'h400;
  localparam logic [31:0] ID_VALUE = 32'h4143_0100;
  localparam longint unsigned REMOTE_BASE[2] = '{64'h1_0000_0000, 64'h2_0000_0000};
  localparam longint unsigned REGION_BYTES = 64'h100_0000;
  localparam longint unsigned ATOMIC_OFFSET = 64'h10_0000;
  localparam longint unsigned RACE_OFFSET = 64'h20_0000;
  localparam longint unsigned DISABLED_BASE = 64'h3_0000_0000;
  localparam longint unsigned MISS_BASE = 64'h4_0000_0000;

  logic clk;
  logic rst_n[2];
  logic rst_release[2];
  string test_name;
  string test_label;
  int node_ids[2];
  longint unsigned max_cycles;
  longint unsigned stall_limit;
  bit link_checked;
  bit test_started;
  bit test_claimed;
  bit test_finished;

  // every test body runs as a process of its own, started once bring-up is done; Verilator
  // inlines tasks into their caller, so one dispatcher calling every test would become a single
  // C++ function too large to compile in reasonable time. KNOBS names the plusargs that the
  // body reads beyond the common configuration, and any other one given stops the test.
  `define ACG_TB_TEST(MATCH, KNOBS, BODY) \
    initial begin \
      wait (test_started); \
      if (MATCH) begin \
        test_claimed = 1; \
        knobs_check_start(test_label, KNOBS); \
        BODY \
        test_finished = 1; \
      end \
    end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // cycle count moves on the falling edge so every process sees one value per rising edge
  always @(negedge clk) cycle++;

  `include "dv/top/acg_tb_tests_power.svh"

  for (genvar n = 0; n < 2; n++) begin : g_node
    logic s_awvalid;
    logic s_awready;
    logic [ID_W-1:0] s_awid;
    logic [ADDR_W-1:0] s_awaddr;
    logic [AXI_LEN_W-1:0] s_awlen;
    logic [AXI_SIZE_W-1:0] s_awsize;
    logic [AXI_BURST_W-1:0] s_awburst;
    logic [AXI_ATOP_W-1:0] s_awatop;
    logic s_wvalid;
    logic s_wready;
    logic [AXI_DATA_W-1:0] s_wdata;
    logic [AXI_STRB_W-1:0] s_wstrb;
    logic s_wlast;
    logic s_bvalid;
    logic s_bready;
    logic [ID_W-1:0] s_bid;
    logic [AXI_RESP_W-1:0] s_bresp;
    logic s_arvalid;
    logic s_arready;
    logic [ID_W-1:0] s_arid;
    logic [ADDR_W-1:0] s_araddr;
    logic [AXI_LEN_W-1:0] s_arlen;
    logic [AXI_SIZE_W-1:0] s_arsize;
    logic [AXI_BURST_W-1:0] s_arburst;
    logic s_rvalid;
    logic s_rready;
    logic [ID_W-1:0] s_rid;
    logic [AXI_DATA_W-1:0] s_rdata;
    logic [AXI_RESP_W-1:0] s_rresp;
    logic s_rlast;

    logic m_awvalid;
    logic m_awready;
    logic [M_ID_W-1:0] m_awid;
    logic [ADDR_W-1:0] m_awaddr;
    logic [AXI_LEN_W-1:0] m_awlen;
    logic [AXI_SIZE_W-1:0] m_awsize;
    logic [AXI_BURST_W-1:0] m_awburst;
    logic m_awlock;
    logic [AXI_CACHE_W-1:0] m_awcache;
    logic [AXI_PROT_W-1:0] m_awprot;
    logic m_wvalid;
    logic m_wready;
    logic [AXI_DATA_W-1:0] m_wdata;
    logic [AXI_STRB_W-1:0] m_wstrb;
    logic m_wlast;
    logic m_bvalid;
    logic m_bready;
    logic [M_ID_W-1:0] m_bid;
    logic [AXI_RESP_W-1:0] m_bresp;
    logic m_arvalid;
    logic m_arready;
    logic [M_ID_W-1:0] m_arid;
    logic [ADDR_W-1:0] m_araddr;
    logic [AXI_LEN_W-1:0] m_arlen;
    logic [AXI_SIZE_W-1:0] m_arsize;
    logic [AXI_BURST_W-1:0] m_arburst;
    logic m_arlock;
    logic [AXI_CACHE_W-1:0] m_arcache;
    logic [AXI_PROT_W-1:0] m_arprot;
    logic m_rvalid;
    logic m_rready;
    logic [M_ID_W-1:0] m_rid;
    logic [AXI_DATA_W-1:0] m_rdata;
    logic [AXI_RESP_W-1:0] m_rresp;
    logic m_rlast;

    logic tx_valid;
    logic tx_ready;
    logic [BEAT_W-1:0] tx_data;
    logic tx_last;
    logic rx_valid;
    logic [BEAT_W-1:0] rx_data;
    logic rx_last;
    logic rx_fec_err;
    logic [LANES-1:0] pcs_lane_mask;
    logic pcs_req;
    logic pcs_ack;
    logic [LANES-1:0] pcs_lanes;
    logic pcs_stopped;

    logic apb_psel;
    logic apb_penable;
    logic apb_pwrite;
    logic [11:0] apb_paddr;
    logic [31:0] apb_pwdata;
    logic [3:0] apb_pstrb;
    logic [2:0] apb_pprot;
    logic [31:0] apb_prdata;
    logic apb_pready;
    logic apb_pslverr;
    logic irq;

    wire bfm_rst_n = rst_n[n] || rst_release[n];
    wire tx_beat = tx_valid && tx_ready;

`ifdef ACG_TB_COMPLETER_B
    // node B as the completer-only variant, which has no subordinate port
    if (n == NODE_B) begin : g_completer
      acg_link_completer u_dut (
          .i_clk          (clk),
          .i_rst_n        (rst_n[n]),
          .o_m_awvalid    (m_awvalid),
          .i_m_awready    (m_awready),
          .o_m_awid       (m_awid),
          .o_m_awaddr     (m_awaddr),
          .o_m_awlen      (m_awlen),
          .o_m_awsize     (m_awsize),
          .o_m_awburst    (m_awburst),
          .o_m_awlock     (m_awlock),
          .o_m_awcache    (m_awcache),
          .o_m_awprot     (m_awprot),
          .o_m_wvalid     (m_wvalid),
          .i_m_wready     (m_wready),
          .o_m_wdata      (m_wdata),
          .o_m_wstrb      (m_wstrb),
          .o_m_wlast      (m_wlast),
          .i_m_bvalid     (m_bvalid),
          .o_m_bready     (m_bready),
          .i_m_bid        (m_bid),
          .i_m_bresp      (m_bresp),
          .o_m_arvalid    (m_arvalid),
          .i_m_arready    (m_arready),
          .o_m_arid       (m_arid),
          .o_m_araddr     (m_araddr),
          .o_m_arlen      (m_arlen),
          .o_m_arsize     (m_arsize),
          .o_m_arburst    (m_arburst),
          .o_m_arlock     (m_arlock),
          .o_m_arcache    (m_arcache),
          .o_m_arprot     (m_arprot),
          .i_m_rvalid     (m_rvalid),
          .o_m_rready     (m_rready),
          .i_m_rid        (m_rid),
          .i_m_rdata      (m_rdata),
          .i_m_rresp      (m_rresp),
          .i_m_rlast      (m_rlast),
          .o_tx_valid     (tx_valid),
          .i_tx_ready     (tx_ready),
          .o_tx_data      (tx_data),
          .o_tx_last      (tx_last),
          .i_rx_valid     (rx_valid && !tap_drop[n]),
          .i_rx_data      (rx_data ^ tap_flip[n]),
          .i_rx_last      (rx_last),
          .i_rx_fec_err   (rx_fec_err),
          .o_pcs_lane_mask(pcs_lane_mask),
          .o_pcs_req      (pcs_req),
          .i_pcs_ack      (pcs_ack),
          .i_apb_psel     (apb_psel),
          .i_apb_penable  (apb_penable),
          .i_apb_pwrite   (apb_pwrite),
          .i_apb_paddr    (apb_paddr),
          .i_apb_pwdata   (apb_pwdata),
          .i_apb_pstrb    (apb_pstrb),
          .i_apb_pprot    (apb_pprot),
          .o_apb_prdata   (apb_prdata),
          .o_apb_pready   (apb_pready),
          .o_apb_pslverr  (apb_pslverr),
          .o_irq          (irq)
      );

      // the manager model stays in place for the shared test code but talks to nothing, and
      // a request that a test puts on it fails at once instead of hanging
      assign s_awready = 1'b0;
      assign s_wready = 1'b0;
      assign s_arready = 1'b0;
      assign s_bvalid = 1'b0;
      assign s_bid = '0;
      assign s_bresp = '0;
      assign s_rvalid = 1'b0;
      assign s_rid = '0;
      assign s_rdata = '0;
      assign s_rresp = '0;
      assign s_rlast = 1'b0;

      assert property (@(posedge clk) disable iff (!bfm_rst_n)
          !s_awvalid && !s_arvalid && !s_wvalid)
      else tb_fault("completer_subordinate_used", "node B has no subordinate port to issue on");
    end else begin : g_endpoint
`endif
    acg_link_endpoint #(
        .ID_W(ID_W)
    ) u_dut (
        .i_clk          (clk),
        .i_rst_n        (rst_n[n]),
        .i_s_awvalid    (s_awvalid),
        .o_s_awready    (s_awready),
        .i_s_awid       (s_awid),
        .i_s_awaddr     (s_awaddr),
        .i_s_awlen      (s_awlen),
        .i_s_awsize     (s_awsize),
        .i_s_awburst    (s_awburst),
        .i_s_awlock     (1'b0),
        .i_s_awcache    (4'b0011),
        .i_s_awprot     (3'b000),
        .i_s_awatop     (s_awatop),
        .i_s_wvalid     (s_wvalid),
        .o_s_wready     (s_wready),
        .i_s_wdata      (s_wdata),
        .i_s_wstrb      (s_wstrb),
        .i_s_wlast      (s_wlast),
        .o_s_bvalid     (s_bvalid),
        .i_s_bready     (s_bready),
        .o_s_bid        (s_bid),
        .o_s_bresp      (s_bresp),
        .i_s_arvalid    (s_arvalid),
        .o_s_arready    (s_arready),
        .i_s_arid       (s_arid),
        .i_s_araddr     (s_araddr),
        .i_s_arlen      (s_arlen),
        .i_s_arsize     (s_arsize),
        .i_s_arburst    (s_arburst),
        .i_s_arlock     (1'b0),
        .i_s_arcache    (4'b0011),
        .i_s_arprot     (3'b000),
        .o_s_rvalid     (s_rvalid),
        .i_s_rready     (s_rready),
        .o_s_rid        (s_rid),
        .o_s_rdata      (s_rdata),
        .o_s_rresp      (s_rresp),
        .o_s_rlast      (s_rlast),
        .o_m_awvalid    (m_awvalid),
        .i_m_awready    (m_awready),
        .o_m_awid       (m_awid),
        .o_m_awaddr     (m_awaddr),
        .o_m_awlen      (m_awlen),
        .o_m_awsize     (m_awsize),
        .o_m_awburst    (m_awburst),
        .o_m_awlock     (m_awlock),
        .o_m_awcache    (m_awcache),
        .o_m_awprot     (m_awprot),
        .o_m_wvalid     (m_wvalid),
        .i_m_wready     (m_wready),
        .o_m_wdata      (m_wdata),
        .o_m_wstrb      (m_wstrb),
        .o_m_wlast      (m_wlast),
        .i_m_bvalid     (m_bvalid),
        .o_m_bready     (m_bready),
        .i_m_bid        (m_bid),
        .i_m_bresp      (m_bresp),
        .o_m_arvalid    (m_arvalid),
        .i_m_arready    (m_arready),
        .o_m_arid       (m_arid),
        .o_m_araddr     (m_araddr),
        .o_m_arlen      (m_arlen),
        .o_m_arsize     (m_arsize),
        .o_m_arburst    (m_arburst),
        .o_m_arlock     (m_arlock),
        .o_m_arcache    (m_arcache),
        .o_m_arprot     (m_arprot),
        .i_m_rvalid     (m_rvalid),
        .o_m_rready     (m_rready),
        .i_m_rid        (m_rid),
        .i_m_rdata      (m_rdata),
        .i_m_rresp      (m_rresp),
        .i_m_rlast      (m_rlast),
        .o_tx_valid     (tx_valid),
        .i_tx_ready     (tx_ready),
        .o_tx_data      (tx_data),
        .o_tx_last      (tx_last),
        .i_rx_valid     (rx_valid && !tap_drop[n]),
        .i_rx_data      (rx_data ^ tap_flip[n]),
        .i_rx_last      (rx_last),
        .i_rx_fec_err   (rx_fec_err),
        .o_pcs_lane_mask(pcs_lane_mask),
        .o_pcs_req      (pcs_req),
        .i_pcs_ack      (pcs_ack),
        .i_apb_psel     (apb_psel),
        .i_apb_penable  (apb_penable),
        .i_apb_pwrite   (apb_pwrite),
        .i_apb_paddr    (apb_paddr),
        .i_apb_pwdata   (apb_pwdata),
        .i_apb_pstrb    (apb_pstrb),
        .i_apb_pprot    (apb_pprot),
        .o_apb_prdata   (apb_prdata),
        .o_apb_pready   (apb_pready),
        .o_apb_pslverr  (apb_pslverr),
        .o_irq          (irq)
    );
`ifdef ACG_TB_COMPLETER_B
    end
`endif

    acg_tb_axi_mgr #(
        .NODE(n),
        .ID_W(ID_W)
    ) u_mgr (
        .i_clk    (clk),
        .i_rst_n  (bfm_rst_n),
        .o_awvalid(s_awvalid),
        .i_awready(s_awready),
        .o_awid   (s_awid),
        .o_awaddr (s_awaddr),
        .o_awlen  (s_awlen),
        .o_awsize (s_awsize),
        .o_awburst(s_awburst),
        .o_awatop (s_awatop),
        .o_wvalid (s_wvalid),
        .i_wready (s_wready),
        .o_wdata  (s_wdata),
        .o_wstrb  (s_wstrb),
        .o_wlast  (s_wlast),
        .i_bvalid (s_bvalid),
        .o_bready (s_bready),
        .i_bid    (s_bid),
        .i_bresp  (s_bresp),
        .o_arvalid(s_arvalid),
        .i_arready(s_arready),
        .o_arid   (s_arid),
        .o_araddr (s_araddr),
        .o_arlen  (s_arlen),
        .o_arsize (s_arsize),
        .o_arburst(s_arburst),
        .i_rvalid (s_rvalid),
        .o_rready (s_rready),
        .i_rid    (s_rid),
        .i_rdata  (s_rdata),
        .i_rresp  (s_rresp),
        .i_rlast  (s_rlast)
    );

    acg_tb_axi_mem #(
        .NODE(n)
    ) u_mem (
        .i_clk    (clk),
        .i_rst_n  (bfm_rst_n),
        .i_awvalid(m_awvalid),
        .o_awready(m_awready),
        .i_awid   (m_awid),
        .i_awaddr (m_awaddr),
        .i_awlen  (m_awlen),
        .i_awsize (m_awsize),
        .i_awburst(m_awburst),
        .i_awlock (m_awlock),
        .i_wvalid (m_wvalid),
        .o_wready (m_wready),
        .i_wdata  (m_wdata),
        .i_wstrb  (m_wstrb),
        .i_wlast  (m_wlast),
        .o_bvalid (m_bvalid),
        .i_bready (m_bready),
        .o_bid    (m_bid),
        .o_bresp  (m_bresp),
        .i_arvalid(m_arvalid),
        .o_arready(m_arready),
        .i_arid   (m_arid),
        .i_araddr (m_araddr),
        .i_arlen  (m_arlen),
        .i_arsize (m_arsize),
        .i_arburst(m_arburst),
        .i_arlock (m_arlock),
        .o_rvalid (m_rvalid),
        .i_rready (m_rready),
        .o_rid    (m_rid),
        .o_rdata  (m_rdata),
        .o_rresp  (m_rresp),
        .o_rlast  (m_rlast)
    );

    acg_tb_apb #(
        .NODE(n)
    ) u_apb (
        .i_clk    (clk),
        .o_psel   (apb_psel),
        .o_penable(apb_penable),
        .o_pwrite (apb_pwrite),
        .o_paddr  (apb_paddr),
        .o_pwdata (apb_pwdata),
        .o_pstrb  (apb_pstrb),
        .o_pprot  (apb_pprot),
        .i_prdata (apb_prdata),
        .i_pready (apb_pready),
        .i_pslverr(apb_pslverr)
    );

    acg_tb_pcs #(
        .NODE(n)
    ) u_pcs (
        .i_clk      (clk),
        .i_rst_n    (rst_n[n]),
        .i_req      (pcs_req),
        .i_mask     (pcs_lane_mask),
        .i_peer_req (g_node[1-n].pcs_req),
        .i_peer_mask(g_node[1-n].pcs_lane_mask),
        .i_peer_stopped(g_node[1-n].pcs_stopped),
        .i_tx_valid (tx_valid),
        .i_tx_last  (tx_last),
        .o_tx_ready (tx_ready),
        .o_ack      (pcs_ack),
        .o_stopped  (pcs_stopped),
        .o_lanes    (pcs_lanes)
    );

    // switch path from the peer into this node
    acg_tb_channel #(
        .DIRECTION(n)
    ) u_chan (
        .i_clk      (clk),
        .i_src_rst_n(rst_n[1-n]),
        .i_dst_rst_n(bfm_rst_n),
        .i_valid    (g_node[1-n].tx_beat),
        .i_data     (g_node[1-n].tx_data),
        .i_last     (g_node[1-n].tx_last),
        .o_valid    (rx_valid),
        .o_data     (rx_data),
        .o_last     (rx_last),
        .o_fec_err  (rx_fec_err)
    );

    acg_tb_flit_mon #(
        .MONITOR(n)
    ) u_mon_tx (
        .i_clk    (clk),
        .i_rst_n  (rst_n[n]),
        .i_valid  (tx_beat),
        .i_data   (tx_data),
        .i_last   (tx_last),
        .i_fec_err(1'b0)
    );

    acg_tb_flit_mon #(
        .MONITOR(2 + n)
    ) u_mon_rx (
        .i_clk    (clk),
        .i_rst_n  (rst_n[1-n]),
        .i_valid  (rx_valid && !tap_drop[n]),
        .i_data   (rx_data ^ tap_flip[n]),
        .i_last   (rx_last),
        .i_fec_err(rx_fec_err)
    );

    // credits in use never exceed the peer's grant
    int unsigned credit_max[NUM_CREDITS];
    bit credit_error;
    logic [CREDIT_W-1:0] session_grant[NUM_CREDITS];
    logic [2*EPOCH_W:0] grant_session;
    bit grant_taken;

    initial begin
      foreach (credit_max[c]) credit_max[c] = 0;
      credit_error = 0;
      grant_taken = 0;
    end

    always @(posedge clk) begin
      // Only the node's own reset clears its counts here. Its link down shows as its next init
      // flit, where the transmit monitor starts the used counts again, so old-session flits
      // that arrive after the peer's reset are still checked against their own session.
      if (!rst_n[n]) begin
        foreach (u_mon_tx.used[c]) u_mon_tx.used[c] = 0;
        foreach (u_mon_rx.returned[c]) u_mon_rx.returned[c] = '0;
        u_mon_rx.grant_known = 0;
        grant_taken = 0;
      end
      // only while what was sent and what came back belong to one link session
      if (u_mon_rx.grant_known && rst_n[n] && u_mon_tx.session == u_mon_rx.session) begin
        // Take the grant at the first check of a session, because a flit held back by a test
        // can arrive after the peer's next init flit has brought a new grant.
        if (!grant_taken || grant_session != u_mon_tx.session) begin
          foreach (session_grant[c]) session_grant[c] = u_mon_rx.grant[c];
          grant_session = u_mon_tx.session;
          grant_taken = 1;
        end
        for (int c = 0; c < NUM_CREDITS; c++) begin
          logic [CREDIT_W-1:0] in_use;
          in_use = CREDIT_W'(u_mon_tx.used[c]) - u_mon_rx.returned[c];
          if (in_use > credit_max[c]) credit_max[c] = in_use;
          if (in_use > session_grant[c] && !credit_error) begin
            credit_error = 1;
            tb_error($sformatf("node %0d: credit pool %0d has %0d in use, grant %0d", n, c, in_use,
                               session_grant[c]));
          end
        end
      end
    end

    logic reset_seen;
    bit trace_link;

    initial trace_link = $test$plusargs("trace_link");

    logic [BEAT_W-1:0] tx_data_last;
    logic tx_last_q;
    logic tx_wait_q;

    always @(posedge clk) begin
      tx_data_last <= tx_data;
      tx_last_q <= tx_last;
      tx_wait_q <= tx_valid && !tx_ready;
    end

    always @(posedge clk)
      if (trace_link && (tx_valid || pcs_req || pcs_ack || rx_valid))
        $display("[%0d] node %0d tx %b/%b last %b kind %0d seq %0d pcs %b %b %b lanes %b rx %b",
                 cycle, n, tx_valid, tx_ready, tx_last, tx_data[1:0], tx_data[13:2], pcs_req,
                 pcs_lane_mask, pcs_ack, pcs_lanes, rx_valid);

    always @(posedge clk) reset_seen <= !rst_n[n];

    // outputs settle one edge into reset
    wire held_in_reset = cycle > 2 && !rst_n[n] && reset_seen;

    // transmit handshake and no port busy in reset
    assert property (@(posedge clk) disable iff (!rst_n[n]) tx_valid && !tx_ready |=> tx_valid)
    else
      tb_fault($sformatf("tx_valid_dropped_%0d", n),
               $sformatf("node %0d: TX valid dropped without ready", n));
    assert property (@(posedge clk) disable iff (!rst_n[n])
        tx_wait_q |-> tx_data == tx_data_last && tx_last == tx_last_q)
    else
      tb_fault($sformatf("tx_beat_changed_%0d", n),
               $sformatf("node %0d: TX beat changed while waiting", n));
    assert property (@(posedge clk) held_in_reset |-> !s_awready && !s_wready && !s_arready)
    else
      tb_fault($sformatf("ready_in_reset_%0d", n),
               $sformatf("node %0d: subordinate ready during reset", n));
    assert property (@(posedge clk) held_in_reset |-> !s_bvalid && !s_rvalid && !tx_valid)
    else
      tb_fault($sformatf("valid_in_reset_%0d", n),
               $sformatf("node %0d: valid output during reset", n));
    assert property (@(posedge clk) held_in_reset |-> !m_awvalid && !m_wvalid && !m_arvalid)
    else
      tb_fault($sformatf("request_in_reset_%0d", n),
               $sformatf("node %0d: manager request during reset", n));
    assert property (@(posedge clk) cycle > 2 && rst_n[n] && reset_seen |->
        pcs_lane_mask == 4'b1111 && !pcs_req)
    else
      tb_fault($sformatf("lanes_after_reset_%0d", n),
               $sformatf("node %0d: lane mask %b request %b leaving reset", n, pcs_lane_mask,
                         pcs_req));
    assert property (@(posedge clk) held_in_reset |->
        !m_bready && !m_rready && !apb_pready && !pcs_req && !irq)
    else
      tb_fault($sformatf("control_in_reset_%0d", n),
               $sformatf("node %0d: ready, PCS request or interrupt during reset", n));
  end

  // hierarchical helpers by node index
  task automatic apb_write(int node, logic [11:0] addr, logic [31:0] data);
    if (node == 0) g_node[0].u_apb.write(addr, data);
    else g_node[1].u_apb.write(addr, data);
  endtask

  task automatic apb_read(int node, logic [11:0] addr, output logic [31:0] data);
    if (node == 0) g_node[0].u_apb.read(addr, data);
    else g_node[1].u_apb.read(addr, data);
  endtask

  task automatic apb_access(int node, bit write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    if (node == 0) g_node[0].u_apb.access(write, addr, wdata, 4'hF, rdata, error);
    else g_node[1].u_apb.access(write, addr, wdata, 4'hF, rdata, error);
  endtask

  task automatic issue(int node, acg_tb_txn txn);
    if (node == 0) g_node[0].u_mgr.issue(txn);
    else g_node[1].u_mgr.issue(txn);
  endtask

  task automatic wait_idle(int node, longint unsigned limit);
    longint unsigned start;
    start = cycle;
    while (outstanding_of(node) != 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        tb_error($sformatf("node %0d: %0d requests still open after %0d cycles", node,
                           outstanding_of(node), limit));
        dump_open(node);
        break;
      end
    end
  endtask

  function automatic int unsigned outstanding_of(int node);
    return (node == 0) ? g_node[0].u_mgr.outstanding : g_node[1].u_mgr.outstanding;
  endfunction

  // request headers that a node sent, from an event index and a cycle on
  function automatic int unsigned requests_sent(int node, int unsigned first_event = 0,
                                                longint unsigned from_cycle = 0,
                                                bit writes_only = 0);
    int unsigned count;
    count = 0;
    for (int unsigned k = first_event; k < hdr_events.size(); k++)
      if (hdr_events[k].monitor == node && hdr_events[k].opcode < OP_READ_RESP &&
          hdr_events[k].cycle >= from_cycle && (!writes_only || hdr_events[k].opcode != OP_READ))
        count++;
    return count;
  endfunction

  function automatic void dump_open(int node);
    int shown;
    shown = 0;
    for (int id = 0; id < (1 << ID_W); id++) begin
      if (node == 0) begin
        foreach (g_node[0].u_mgr.reads_open[id][i])
          if (shown++ < 8) $display("  open: %s", g_node[0].u_mgr.reads_open[id][i].describe());
        foreach (g_node[0].u_mgr.writes_open[id][i])
          if (shown++ < 8) $display("  open: %s", g_node[0].u_mgr.writes_open[id][i].describe());
      end else begin
        foreach (g_node[1].u_mgr.reads_open[id][i])
          if (shown++ < 8) $display("  open: %s", g_node[1].u_mgr.reads_open[id][i].describe());
        foreach (g_node[1].u_mgr.writes_open[id][i])
          if (shown++ < 8) $display("  open: %s", g_node[1].u_mgr.writes_open[id][i].describe());
      end
    end
  endfunction

  // reset of one or both nodes
  task automatic hold_reset(bit node_a, bit node_b, int unsigned length);
    @(posedge clk);
    if (node_a) rst_n[0] <= 1'b0;
    if (node_b) rst_n[1] <= 1'b0;
    repeat (length - 1) @(posedge clk);
    if (node_a) rst_release[0] <= 1'b1;
    if (node_b) rst_release[1] <= 1'b1;
    @(posedge clk);
    if (node_a) begin
      rst_n[0] <= 1'b1;
      rst_release[0] <= 1'b0;
    end
    if (node_b) begin
      rst_n[1] <= 1'b1;
      rst_release[1] <= 1'b0;
    end
  endtask

  // node ids, windows and link enable
  task automatic program_node(int node);
    int peer;
    longint unsigned page;
    longint unsigned mask;
    logic [31:0] value;
    peer = 1 - node;
    page = REMOTE_BASE[peer] >> WINDOW_LSB;
    mask = ~((REGION_BYTES >> WINDOW_LSB) - 1) & 64'hF_FFFF_FFFF;
    apb_read(node, REG_ID, value);
    tb_check(value == ID_VALUE, $sformatf("node %0d ID register %h", node, value));
    apb_write(node, REG_CTRL, {18'd0, 6'(node_ids[node]), 8'd0});

    // window 0 to the peer, window 1 left disabled
    apb_write(node, REG_WINDOW + 12'h0, page[31:0]);
    apb_write(node, REG_WINDOW + 12'h8, mask[31:0]);
    apb_write(node, REG_WINDOW + 12'hC, {28'd0, mask[35:32]});
    apb_write(node, REG_WINDOW + 12'h4, {1'b1, 17'd0, 6'(node_ids[peer]), 4'd0, page[35:32]});
    apb_write(node, REG_WINDOW + 12'h10, 32'(DISABLED_BASE >> WINDOW_LSB));
    apb_write(node, REG_WINDOW + 12'h18, mask[31:0]);
    apb_write(node, REG_WINDOW + 12'h1C, {28'd0, mask[35:32]});
    apb_write(node, REG_WINDOW + 12'h14,
              {18'd0, 6'(node_ids[peer]), 4'd0, 4'(DISABLED_BASE >> 44)});
    apb_read(node, REG_WINDOW + 12'h4, value);
    tb_check(value == {1'b1, 17'd0, 6'(node_ids[peer]), 4'd0, page[35:32]},
             $sformatf("node %0d window 0 read back %h", node, value));
    model.set_window(node, 0, 1, page, mask, node_ids[peer]);
    model.set_window(node, 1, 0, DISABLED_BASE >> WINDOW_LSB, mask, node_ids[peer]);
    apb_write(node, REG_IRQ_ENABLE, 32'h3F);
    apb_write(node, REG_CTRL, {18'd0, 6'(node_ids[node]), 7'd0, 1'b1});
  endtask

  `define ACG_TB_NODE_OF(NODE, EXPR) ((NODE) == 0 ? g_node[0].EXPR : g_node[1].EXPR)

  // only a flit that the channel damaged or a reset cut may raise an error event
  task automatic check_irq(int node);
    logic [31:0] status;
    logic [31:0] allowed;
    bit error;
    allowed = 0;
    if (node == 0 && g_node[0].u_chan.flits_truncated + g_node[0].u_chan.flits_flipped +
        g_node[0].u_chan.flits_fec + g_node[1].u_mon_tx.flits_cut != 0)
      allowed = 32'h1;
    if (node == 1 && g_node[1].u_chan.flits_truncated + g_node[1].u_chan.flits_flipped +
        g_node[1].u_chan.flits_fec + g_node[0].u_mon_tx.flits_cut != 0)
      allowed = 32'h1;
    allowed |= irq_allowed[node];
    // a lost or damaged flit leads to a nak, a window miss to DECERR at the subordinate, an
    // illegal atomic may count as an AXI protocol violation, and a completer SLVERR reaches the
    // peer's manager unless a link fault discarded it
    if (allowed[IRQ_CRC_ERROR] || `ACG_TB_NODE_OF(node, u_chan.flits_dropped) != 0 ||
        tap_hits[node] != 0 || allowed[IRQ_LINK_DOWN] || allowed[IRQ_PEER_RESET])
      allowed[IRQ_NAK] = 1'b1;
    if (`ACG_TB_NODE_OF(node, u_mgr.decerr_count) != 0) allowed[IRQ_DECERR] = 1'b1;
    if (`ACG_TB_NODE_OF(node, u_mgr.illegal_atomics) != 0) allowed[IRQ_AXI_PROTOCOL] = 1'b1;
    if (`ACG_TB_NODE_OF(1 - node, u_mgr.slverr_count) != 0 || allowed[IRQ_LINK_DOWN] ||
        allowed[IRQ_PEER_RESET] || allowed[IRQ_MALFORMED])
      allowed[IRQ_SLVERR] = 1'b1;
    apb_access(node, 1'b0, REG_IRQ_STATUS, '0, status, error);
    tb_check((status & ~allowed) == 0 && !error,
             $sformatf("node %0d IRQ_STATUS %h at the end", node, status));
    if (status != 0) apb_write(node, REG_IRQ_STATUS, status);
    apb_access(node, 1'b0, 12'h0FC0, '0, status, error);
    tb_check(error && status == 0, $sformatf("node %0d: unmapped read gave %h, PSLVERR %0d", node,
                                             status, error));
  endtask

  `undef ACG_TB_NODE_OF

  task automatic wait_link_up(int node, longint unsigned limit);
    logic [31:0] status;
    longint unsigned start;
    start = cycle;
    forever begin
      apb_read(node, REG_STATUS, status);
      if (status[0]) break;
      if (cycle - start > limit) begin
        tb_error($sformatf("node %0d: link not up after %0d cycles (STATUS %h)", node, limit,
                           status));
        break;
      end
      repeat (16) @(posedge clk);
    end
  endtask

  task automatic bring_up();
    fork
      program_node(0);
      program_node(1);
    join
    fork
      wait_link_up(0, 20000);
      wait_link_up(1, 20000);
    join
    $display("[%0d] link up", cycle);
  endtask

  // knobs from plusargs
  task automatic configure();
    int unsigned value;
    max_cycles = plusarg_int("max_cycles", 400000);
    stall_limit = plusarg_int("stall_limit", 40000);
    node_ids[0] = plusarg_int("node_a", 5);
    node_ids[1] = plusarg_int("node_b", 9);
    model.set_node_id(0, node_ids[0]);
    model.set_node_id(1, node_ids[1]);
    g_node[0].u_mon_tx.src_id = node_ids[0];
    g_node[0].u_mon_tx.dst_id = node_ids[1];
    g_node[1].u_mon_tx.src_id = node_ids[1];
    g_node[1].u_mon_tx.dst_id = node_ids[0];
    g_node[0].u_mon_rx.transmit_side = 0;
    g_node[1].u_mon_rx.transmit_side = 0;
    g_node[0].u_mon_rx.src_id = node_ids[1];
    g_node[1].u_mon_rx.src_id = node_ids[0];
    `define ACG_TB_NODE_KNOBS(N) \
      g_node[N].u_mgr.remote_base = REMOTE_BASE[1-N]; \
      g_node[N].u_mgr.atomic_base = REMOTE_BASE[1-N] + ATOMIC_OFFSET; \
      g_node[N].u_mgr.miss_base = MISS_BASE; \
      g_node[N].u_mgr.remote_span = knob_value("span", 32'h1_0000); \
      g_node[N].u_mgr.valid_gap_pct = plusarg_int("axi_gap", 20); \
      g_node[N].u_mgr.rready_pct = plusarg_int("rready", 80); \
      g_node[N].u_mgr.bready_pct = plusarg_int("bready", 80); \
      g_node[N].u_mgr.max_outstanding = plusarg_int("outstanding", 32); \
      g_node[N].u_mgr.id_pool = knob_value("ids", 16); \
      g_node[N].u_mgr.mix_read = knob_value("mix_read", 40); \
      g_node[N].u_mgr.mix_write = knob_value("mix_write", 40); \
      g_node[N].u_mgr.mix_atomic = knob_value("mix_atomic", 10); \
      g_node[N].u_mgr.mix_miss = knob_value("mix_miss", 5); \
      g_node[N].u_mgr.max_len = knob_value("max_len", 15); \
      g_node[N].u_mgr.short_only = knob_value("short", 0); \
      g_node[N].u_mem.latency_min = plusarg_int("mem_lat_min", 10); \
      g_node[N].u_mem.latency_max = plusarg_int("mem_lat_max", 60); \
      g_node[N].u_mem.class_step = plusarg_int("mem_class_step", 0); \
      g_node[N].u_mem.ready_pct = plusarg_int("mem_ready", 80); \
      g_node[N].u_mem.valid_pct = plusarg_int("mem_valid", 80); \
      g_node[N].u_mem.exclusive_enable = plusarg_int("excl", 1) != 0; \
      g_node[N].u_mem.exclusive_fail_pct = plusarg_int("excl_fail", 0); \
      g_node[N].u_mem.interleave = plusarg_int("interleave", 1) != 0; \
      g_node[N].u_mem.peer_id = node_ids[1-N]; \
      g_node[N].u_pcs.lane_delay = plusarg_int("pcs_delay", 1000); \
      g_node[N].u_pcs.wake_delay = plusarg_int("wake_delay", 200); \
      g_node[N].u_chan.delay = plusarg_int("chan_delay", 100); \
      g_node[N].u_chan.drop_pct = plusarg_int("drop", 0); \
      g_node[N].u_chan.flip_pct = plusarg_int("flip", 0); \
      g_node[N].u_chan.fec_pct = plusarg_int("fec", 0); \
      g_node[N].u_chan.dup_pct = plusarg_int("dup", 0);
    model.retry_can_fail = plusarg_int("excl_fail", 0) != 0;
    `ACG_TB_NODE_KNOBS(0)
    `ACG_TB_NODE_KNOBS(1)
    `undef ACG_TB_NODE_KNOBS
    // acks from B to A take the extra delay
    g_node[0].u_chan.extra_delay = plusarg_int("ack_delay", 0);
    link_knobs();
  endtask

  // test bodies
  task automatic test_smoke();
    acg_tb_txn txn;
    for (int node = 0; node < 2; node++) begin
      for (int i = 0; i < 4; i++) begin
        longint unsigned addr;
        addr = REMOTE_BASE[1-node] + 64'h1000 * i + 64'h100 * node;
        if (node == 0) txn = g_node[0].u_mgr.make_write(i, addr, 1, 7, BURST_INCR, i[0]);
        else txn = g_node[1].u_mgr.make_write(i, addr, 1, 7, BURST_INCR, i[0]);
        issue(node, txn);
      end
      wait_idle(node, 20000);
      for (int i = 0; i < 4; i++) begin
        longint unsigned addr;
        addr = REMOTE_BASE[1-node] + 64'h1000 * i + 64'h100 * node;
        if (node == 0) txn = g_node[0].u_mgr.make_read(i + 4, addr, 1, 7, BURST_INCR);
        else txn = g_node[1].u_mgr.make_read(i + 4, addr, 1, 7, BURST_INCR);
        issue(node, txn);
      end
      wait_idle(node, 20000);
    end
    traffic_both(plusarg_int("traffic", 40));
  endtask

  task automatic traffic_both(int unsigned count);
    fork
      g_node[0].u_mgr.random_traffic(count);
      g_node[1].u_mgr.random_traffic(count);
    join
  endtask

  // an AtomicCompare meets a write to the same bytes, from node A itself on another AXI ID or
  // from node B's own accelerator straight into its memory
  task automatic test_atomics();
    int unsigned rounds;
    bit exclusive;
    rounds = plusarg_int("races", 24);
    exclusive = plusarg_int("excl", 1) != 0;
    traffic_both(plusarg_int("traffic", 400));
    for (int unsigned round = 0; round < rounds; round++) begin
      longint unsigned addr;
      acg_tb_txn atomic;
      acg_tb_txn plain;
      logic [127:0] compare;
      logic [127:0] swap;
      logic [127:0] local_value;
      logic [127:0] old;
      logic [127:0] final_value;
      addr = REMOTE_BASE[1] + RACE_OFFSET + 64'h100 * (round % 8) + 16 * ($urandom % 8);
      compare = '0;
      for (int i = 0; i < 8; i++) compare[i*8+:8] = g_node[0].u_mgr.expected_now(addr + i);
      swap = {64'd0, $urandom, $urandom};
      local_value = {64'd0, $urandom, $urandom};
      atomic = g_node[0].u_mgr.make_atomic(40 + round % 8, addr, 4, ATOP_COMPARE, compare, swap);
      if (round % 2 == 0) begin
        plain = g_node[0].u_mgr.make_write(50, addr & ~64'h7F, 0, 7, BURST_INCR, 0);
        if (round % 4 == 0) begin
          issue(0, atomic);
          issue(0, plain);
        end else begin
          issue(0, plain);
          issue(0, atomic);
        end
        wait_idle(0, 40000);
        continue;
      end

      g_node[1].u_mem.race_addr = addr;
      g_node[1].u_mem.race_data = local_value;
      g_node[1].u_mem.race_bytes = 8;
      // every fourth round writes locally long after the atomic read, so that the local write
      // can also follow the atomic write
      g_node[1].u_mem.race_delay = (round % 4 == 3) ? 200 : 1 + round % 6;
      g_node[1].u_mem.race_done = 0;
      g_node[1].u_mem.race_armed = 1;
      issue(0, atomic);
      wait_idle(0, 40000);
      for (int i = 0; i < 400 && !g_node[1].u_mem.race_done; i++) @(posedge clk);
      g_node[1].u_mem.race_armed = 0;
      if (!g_node[1].u_mem.race_done || atomic.rdata.size() == 0) begin
        tb_error($sformatf("race round %0d: the local write did not happen", round));
        continue;
      end
      old = '0;
      final_value = '0;
      for (int i = 0; i < 8; i++) begin
        old[i*8+:8] = atomic.rdata[0][(addr%LANE_BYTES+i)*8+:8];
        final_value[i*8+:8] = memories[1].peek(addr + i);
      end

      // the local write lands after the atomic read, so it forces a retry or follows the
      // atomic write, and only without exclusive support may the atomic write overtake it
      if (old == local_value) begin
        cover_hit("race_atomic_after_local_write");
        tb_check(final_value == local_value,
                 $sformatf("race round %0d: old %h, memory %h", round, old, final_value));
      end else if (final_value == local_value) begin
        cover_hit("race_local_write_after_atomic");
      end else begin
        cover_hit("race_local_write_lost");
        tb_check(!exclusive && final_value == (old == compare ? swap : old),
                 $sformatf("race round %0d: old %h, memory %h, local %h, swap %h", round, old,
                           final_value, local_value, swap));
      end
    end

    // read the race blocks back through the link
    for (int block = 0; block < 8; block++) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_read(60, REMOTE_BASE[1] + RACE_OFFSET + 64'h100 * block, 1, 7,
                                      BURST_INCR);
      issue(0, txn);
    end
  endtask

  task automatic test_decerr();
    int unsigned sent;
    hdr_events = {};
    record_headers = 1;
    fork
      begin
        for (int i = 0; i < 32; i++) begin
          acg_tb_txn txn;
          longint unsigned addr;
          addr = (i % 2 == 0 ? DISABLED_BASE : MISS_BASE) + 64'h1000 * i;
          case (i % 4)
            0: txn = g_node[0].u_mgr.make_read(i % 8, addr, 3, 7, BURST_INCR);
            1: txn = g_node[0].u_mgr.make_write(i % 8, addr, 2, 6, BURST_INCR, 1);
            2: txn = g_node[0].u_mgr.make_atomic(100 + i % 8, addr, 3, {ATOP_LOAD, 1'b0, 3'd0},
                                                 128'h5, '0);
            default: txn = g_node[0].u_mgr.make_atomic(100 + i % 8, addr, 2, ATOP_STORE << 4,
                                                       128'h7, '0);
          endcase
          issue(0, txn);
          if (i % 4 >= 2) wait_idle(0, 20000);
        end

        // atomics that break the AXI5 rules on a window hit
        for (int i = 0; i < 8; i++) begin
          acg_tb_txn txn;
          longint unsigned addr;
          addr = REMOTE_BASE[1] + ATOMIC_OFFSET + 64'h100 * i;
          case (i % 4)
            0: txn = g_node[0].u_mgr.make_atomic(110, addr + 2, 3, ATOP_LOAD << 4, 128'h1, '0);
            1: txn = g_node[0].u_mgr.make_atomic(110, addr, 4, ATOP_SWAP, 128'h1, '0);
            2: txn = g_node[0].u_mgr.make_atomic(110, addr + 4, 4, ATOP_COMPARE, 128'h1, 128'h2);
            default: begin
              txn = g_node[0].u_mgr.make_atomic(110, addr, 2, ATOP_STORE << 4, 128'h1, '0);
              txn.burst = BURST_WRAP;
            end
          endcase
          issue(0, txn);
          wait_idle(0, 20000);
        end
      end
      g_node[1].u_mgr.random_traffic(plusarg_int("traffic", 200));
    join
    wait_idle(0, 20000);
    record_headers = 0;

    // node A's misses and illegal atomics are answered locally, so it sends no request
    sent = requests_sent(0);
    tb_check(sent == 0, $sformatf("decerr: node A sent %0d request headers", sent));
  endtask

  // same-id reads finish out of order behind a slow write to one block
  task automatic test_ooo();
    int unsigned rounds;
    int unsigned inversions;
    rounds = plusarg_int("rounds", 40);
    hdr_events = {};
    record_headers = 1;
    g_node[0].u_mgr.keep_done = 1;
    for (int unsigned round = 0; round < rounds; round++) begin
      longint unsigned blocked;
      acg_tb_txn txn;
      blocked = REMOTE_BASE[1] + 64'h100 * ($urandom % 64);
      txn = g_node[0].u_mgr.make_write(1, blocked, 1, 7, BURST_INCR, 0);
      issue(0, txn);
      txn = g_node[0].u_mgr.make_read(5, blocked, 1, 7, BURST_INCR);
      issue(0, txn);
      for (int i = 0; i < 4; i++) begin
        txn = g_node[0].u_mgr.make_read(5, REMOTE_BASE[1] + 64'h8000 + 64'h100 * ($urandom % 64),
                                        $urandom % 2, 7, BURST_INCR);
        issue(0, txn);
      end
      if (round % 8 == 7) wait_idle(0, 40000);
    end
    wait_idle(0, 40000);
    record_headers = 0;
    g_node[0].u_mgr.keep_done = 0;

    // response headers of one id arriving against acceptance order
    inversions = 0;
    foreach (g_node[0].u_mgr.done_list[i]) begin
      acg_tb_txn first;
      first = g_node[0].u_mgr.done_list[i];
      if (first.kind != TXN_READ) continue;
      foreach (g_node[0].u_mgr.done_list[j]) begin
        acg_tb_txn second;
        second = g_node[0].u_mgr.done_list[j];
        if (second.kind != TXN_READ || second.id != first.id) continue;
        if (second.t_accept <= first.t_accept) continue;
        if (response_cycle(second) < response_cycle(first)) inversions++;
      end
    end
    g_node[0].u_mgr.done_list = {};
    for (int i = 0; i < inversions; i++) cover_hit("same_id_out_of_order");
    $display("[%0d] same-id responses out of acceptance order: %0d pairs", cycle, inversions);
    traffic_both(plusarg_int("traffic", 200));
  endtask

  function automatic longint unsigned response_cycle(acg_tb_txn txn);
    foreach (hdr_events[k])
      if (hdr_events[k].monitor == 2 && hdr_events[k].opcode == OP_READ_RESP &&
          hdr_events[k].addr == ADDR_W'(txn.addr) && hdr_events[k].cycle > txn.t_accept)
        return hdr_events[k].cycle;
    return NEVER;
  endfunction

  // both nodes reset together in mid-traffic, then APB and AXI in the first cycle after reset
  task automatic test_reset();
    acg_tb_txn first;
    logic [31:0] value;
    bit error;
    fork
      traffic_both(plusarg_int("traffic", 300));
      begin
        repeat (plusarg_int("reset_at", 3000)) @(posedge clk);
        // reset only with requests open in both directions
        while (outstanding_of(0) < 4 || outstanding_of(1) < 4) @(posedge clk);
        $display("[%0d] reset of both nodes", cycle);
        g_node[0].u_mgr.hold = 1;
        g_node[1].u_mgr.hold = 1;
        fork
          hold_reset(1, 1, 16);
          begin
            // queued in reset so that it is presented in the first cycle after it
            repeat (4) @(posedge clk);
            g_node[0].u_mgr.reset_state();
            g_node[1].u_mgr.reset_state();
            model.clear_windows(0);
            model.clear_windows(1);
            first = g_node[0].u_mgr.make_read(3, REMOTE_BASE[1], 0, 7, BURST_INCR);
            g_node[0].u_mgr.issue_now(first);
          end
        join
        // hold_reset returns on the releasing edge, so the setup phase is the first cycle
        $display("[%0d] reset released, first cycle after reset is %0d", cycle, cycle + 1);
        apb_access(1, 1'b0, REG_ID, '0, value, error);
        tb_check(value == ID_VALUE && !error,
                 $sformatf("APB read in the first cycle after reset: %h error %0d", value, error));
        wait_idle(0, 2000);
        tb_check(first.t_accept != NEVER && first.rresp.size() == 1,
                 "AXI read in the first cycle after reset got no response");
        if (first.t_accept != NEVER)
          $display("[%0d] first AR after reset accepted at %0d", cycle, first.t_accept);
        bring_up();
        g_node[0].u_mgr.hold = 0;
        g_node[1].u_mgr.hold = 0;
      end
    join
  endtask

  // idle x4 latencies, from the ports and the flit monitors
  task automatic test_latency();
    longint unsigned worst_request;
    longint unsigned worst_response;
    int unsigned samples;
    worst_request = 0;
    worst_response = 0;
    samples = 0;
    if (g_node[0].u_mgr.rready_pct != 100 || g_node[0].u_mgr.valid_gap_pct != 0)
      $fatal(1, "latency is measured with +rready=100 and +axi_gap=0");
    for (int i = 0; i < 8; i++) begin
      acg_tb_txn txn;
      hdr_event_t request;
      hdr_event_t response;
      bit found_request;
      bit found_response;
      repeat (3000) @(posedge clk);
      hdr_events = {};
      record_headers = 1;
      txn = g_node[0].u_mgr.make_read(i, REMOTE_BASE[1] + 64'h4000 + 64'h100 * i, 1, 7,
                                      BURST_INCR);
      issue(0, txn);
      wait_idle(0, 20000);
      record_headers = 0;
      found_request = 0;
      found_response = 0;
      foreach (hdr_events[k]) begin
        if (!found_request && hdr_events[k].monitor == 0 && hdr_events[k].opcode == OP_READ &&
            hdr_events[k].addr == ADDR_W'(txn.addr)) begin
          request = hdr_events[k];
          found_request = 1;
        end
      end
      foreach (hdr_events[k]) begin
        if (found_request && !found_response && hdr_events[k].monitor == 2 &&
            hdr_events[k].opcode == OP_READ_RESP && hdr_events[k].tag == request.tag) begin
          response = hdr_events[k];
          found_response = 1;
        end
      end
      tb_check(found_request, $sformatf("latency read %0d: request header not seen", i));
      tb_check(found_response, $sformatf("latency read %0d: response header not seen", i));
      if (!found_request || !found_response || txn.rtime.size() == 0) continue;
      $display("[%0d] read %0d: AR %0d, request flit %0d, response flit %0d, RVALID %0d, lanes %b",
               cycle, i, txn.t_accept, request.cycle, response.cycle, txn.rtime[0],
               g_node[0].pcs_lanes);
      samples++;
      if (request.cycle - txn.t_accept > worst_request)
        worst_request = request.cycle - txn.t_accept;
      if (txn.rtime[0] - response.cycle > worst_response)
        worst_response = txn.rtime[0] - response.cycle;
    end
    $display("FIGURE ar_to_first_flit_beat_cycles %0d (target at most 12, x4 idle, %0d samples)",
             worst_request, samples);
    $display("FIGURE response_flit_to_rvalid_cycles %0d (target at most 10, x4 idle)",
             worst_response);
    tb_check(samples > 0, "latency: no sample");
    tb_check(worst_request <= 12, $sformatf("AR to first flit beat %0d cycles, limit 12",
                                            worst_request));
    tb_check(worst_response <= 10, $sformatf("response flit to RVALID %0d cycles, limit 10",
                                             worst_response));
  endtask

  // 256-byte remote reads at full rate across a 1 us round trip
  task automatic test_bandwidth();
    int unsigned count;
    longint unsigned warmup;
    longint unsigned bytes_start;
    longint unsigned cycle_start;
    longint unsigned bytes_end;
    longint unsigned cycle_end;
    real per_cycle;
    real gbps;
    count = plusarg_int("traffic", 4000);
    warmup = plusarg_int("warmup", 1500);
    fork
      for (int i = 0; i < count; i++) begin
        acg_tb_txn txn;
        txn = g_node[0].u_mgr.make_read($urandom % 16, REMOTE_BASE[1] + 64'h100 * (i % 4096), 1,
                                        7, BURST_INCR);
        issue(0, txn);
      end
      begin
        wait (g_node[0].u_mgr.first_r_cycle != NEVER);
        repeat (warmup) @(posedge clk);
        bytes_start = g_node[0].u_mgr.read_bytes;
        cycle_start = cycle;
      end
    join
    wait_idle(0, 100000);
    bytes_end = g_node[0].u_mgr.read_bytes;
    cycle_end = g_node[0].u_mgr.last_r_cycle;
    per_cycle = real'(bytes_end - bytes_start) / real'(cycle_end - cycle_start + 1);
    gbps = per_cycle * 8.0 * 0.45;
    $display("FIGURE read_bytes_per_cycle %0.2f over %0d cycles (target at least 100.8)",
             per_cycle, cycle_end - cycle_start + 1);
    $display("FIGURE read_throughput_gbps %0.1f (target at least 362.9, 90%% of 403.2)", gbps);
    tb_check(per_cycle >= 100.8, $sformatf("read throughput %0.2f bytes per cycle, target 100.8",
                                           per_cycle));
  endtask

  `include "dv/top/acg_tb_tests_link.svh"
  `include "dv/top/acg_tb_tests_csr.svh"
  `include "dv/top/acg_tb_tests_order.svh"
  `include "dv/top/acg_tb_tests_recovery.svh"
  `include "dv/top/acg_tb_tests_config.svh"
  `include "dv/top/acg_tb_tests_stress.svh"
  `include "dv/top/acg_tb_tests_probe_axi.svh"
  `include "dv/top/acg_tb_tests_probe_regs.svh"
  `include "dv/top/acg_tb_tests_probe_epoch.svh"
  `include "dv/top/acg_tb_tests_probe_rob.svh"
  `include "dv/top/acg_tb_tests_probe_link.svh"
  `include "dv/top/acg_tb_tests_probe_ibc.svh"
  `include "dv/top/acg_tb_tests_probe_pm.svh"

`ifdef ACG_TB_COMPLETER_B
  `include "dv/top_completer/acg_tb_tests_completer.svh"
`else
  `ACG_TB_TEST(test_name == "smoke", {"traffic ", RANDOM_TRAFFIC_KNOBS},
               test_smoke();)
  `ACG_TB_TEST(test_name inside {"random", "flood", "link_errors"},
               {"traffic ", RANDOM_TRAFFIC_KNOBS},
               traffic_both(plusarg_int("traffic", 600));)
  `ACG_TB_TEST(test_name inside {"atomics", "atomics_noexcl"},
               {"races traffic ", RANDOM_TRAFFIC_KNOBS},
               test_atomics();)
  `ACG_TB_TEST(test_name == "decerr", {"traffic ", RANDOM_TRAFFIC_KNOBS},
               test_decerr();)
  `ACG_TB_TEST(test_name == "ooo", {"rounds traffic ", RANDOM_TRAFFIC_KNOBS},
               test_ooo();)
  `ACG_TB_TEST(test_name == "reset", {"traffic reset_at ", RANDOM_TRAFFIC_KNOBS},
               test_reset();)
  `ACG_TB_TEST(test_name == "latency", "",
               test_latency();)
  `ACG_TB_TEST(test_name == "bandwidth", "traffic warmup",
               test_bandwidth();)
`endif

  initial begin
    wait (test_started);
    @(posedge clk);
    if (!test_claimed) $fatal(1, "unknown test %s", test_name);
  end

  // occupancy seen at the ports
  int unsigned max_requests_open[2];
  longint unsigned credit_in_use_max[2][NUM_CREDITS];

  always @(posedge clk) begin
    for (int node = 0; node < 2; node++) begin
      int unsigned open;
      open = (node == 0) ? g_node[0].u_mgr.accepted_count - g_node[0].u_mgr.completed_count :
          g_node[1].u_mgr.accepted_count - g_node[1].u_mgr.completed_count;
      if (open > max_requests_open[node]) max_requests_open[node] = open;
    end
  end

  // watchdogs
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      dump_open(0);
      dump_open(1);
      $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, max_cycles);
    end
    if ((g_node[0].u_mgr.outstanding != 0 &&
         cycle - g_node[0].u_mgr.last_progress > stall_limit) ||
        (g_node[1].u_mgr.outstanding != 0 &&
         cycle - g_node[1].u_mgr.last_progress > stall_limit)) begin
      dump_open(0);
      dump_open(1);
      $fatal(1, "watchdog: no response for %0d cycles", stall_limit);
    end
  end

  task automatic define_covers();
    string names[$];
    names = '{"read_incr", "read_wrap", "read_fixed", "read_narrow", "read_unaligned_incr",
              "read_long_burst", "write_incr", "write_wrap", "write_fixed", "write_narrow",
              "write_unaligned_incr", "write_long_burst", "write_partial_strobe",
              "write_strobe_outside_lanes", "write_with_mask_slots", "window_miss",
              "atomic_illegal", "atomic_big_endian", "compare_equal", "compare_differs",
              "memory_r_interleaved", "memory_exclusive_failed", "memory_exclusive_unsupported",
              "subordinate_r_backpressure", "subordinate_b_backpressure",
              "beat_with_request_and_response_header", "transaction_across_flits",
              "control_flit", "same_id_out_of_order", "reset_with_open_requests",
              "final_byte_order_free", "race_atomic_after_local_write",
              "race_local_write_after_atomic", "race_local_write_lost", "flit_replayed",
              "flit_crc_error_seen", "read_saw_fixed_middle_beat", "atomic_retries_exhausted"};
    foreach (names[i]) cover_define(names[i]);
    for (int size = 0; size < 4; size++) begin
      cover_define($sformatf("atomic_store_size%0d", size));
      cover_define($sformatf("atomic_load_size%0d", size));
      cover_define($sformatf("atomic_swap_size%0d", size));
    end
    for (int size = 1; size < 6; size++) cover_define($sformatf("atomic_compare_size%0d", size));
    for (int op = 0; op < 8; op++) begin
      cover_define($sformatf("atomic_store_op%0d", op));
      cover_define($sformatf("atomic_load_op%0d", op));
    end
  endtask

  // cover points a test exists to reach
  function automatic void require_covers();
    string needed[$];
    case (test_name)
      "atomics", "atomics_noexcl": begin
        foreach (cover_hits[name])
          if (name.substr(0, 6) == "atomic_" && name != "atomic_illegal" &&
              name != "atomic_retries_exhausted")
            needed.push_back(name);
        needed.push_back("compare_equal");
        needed.push_back("compare_differs");
        needed.push_back(test_name == "atomics" ? "memory_exclusive_failed" :
                         "memory_exclusive_unsupported");
        needed.push_back(test_name == "atomics" ? "race_atomic_after_local_write" :
                         "race_local_write_lost");
      end
      "random": needed = '{"read_wrap", "read_fixed", "read_narrow", "read_unaligned_incr",
                           "write_wrap", "write_fixed", "write_partial_strobe",
                           "write_strobe_outside_lanes", "subordinate_r_backpressure",
                           "memory_r_interleaved", "transaction_across_flits"};
      "decerr": needed = '{"window_miss", "atomic_illegal"};
      "link_errors": needed = '{"flit_replayed", "flit_crc_error_seen"};
      "ooo": needed = '{"same_id_out_of_order"};
      "reset": needed = '{"reset_with_open_requests"};
      "flood": needed = '{"beat_with_request_and_response_header"};
      default: ;
    endcase
    foreach (needed[i])
      tb_check(cover_hits.exists(needed[i]) && cover_hits[needed[i]] != 0,
               $sformatf("cover point %s not reached", needed[i]));
  endfunction

  // a channel knob that was given must have reached at least one flit
  function automatic void check_impairments();
    int unsigned hits[string];
    hits["drop"] = 0;
    hits["dup"] = 0;
    hits["flip"] = 0;
    hits["fec"] = 0;
    hits["field"] = 0;
    hits["init_drop"] = 0;
    hits["init_dup"] = 0;
    hits["credit_loss"] = 0;
    for (int into = 0; into < 2; into++) begin
      if (into == 0) begin
        hits["drop"] += g_node[0].u_chan.flits_dropped;
        hits["dup"] += g_node[0].u_chan.flits_duplicated;
        hits["flip"] += g_node[0].u_chan.flits_flipped;
        foreach (g_node[0].u_chan.field_flips[f]) hits["flip"] -= g_node[0].u_chan.field_flips[f];
        hits["fec"] += g_node[0].u_chan.flits_fec;
        hits["field"] += g_node[0].u_chan.field_random_flips;
        hits["init_drop"] += g_node[0].u_chan.init_dropped;
        hits["init_dup"] += g_node[0].u_chan.init_duplicated;
        hits["credit_loss"] += g_node[0].u_chan.credit_flits_lost[0] +
            g_node[0].u_chan.credit_flits_lost[1];
      end else begin
        hits["drop"] += g_node[1].u_chan.flits_dropped;
        hits["dup"] += g_node[1].u_chan.flits_duplicated;
        hits["flip"] += g_node[1].u_chan.flits_flipped;
        foreach (g_node[1].u_chan.field_flips[f]) hits["flip"] -= g_node[1].u_chan.field_flips[f];
        hits["fec"] += g_node[1].u_chan.flits_fec;
        hits["field"] += g_node[1].u_chan.field_random_flips;
        hits["init_drop"] += g_node[1].u_chan.init_dropped;
        hits["init_dup"] += g_node[1].u_chan.init_duplicated;
        hits["credit_loss"] += g_node[1].u_chan.credit_flits_lost[0] +
            g_node[1].u_chan.credit_flits_lost[1];
      end
    end
    foreach (hits[name])
      if (knob_value(name, 0) != 0)
        tb_check(hits[name] != 0, $sformatf("+%s=%0d was given, but no flit was affected", name,
                                            knob_value(name, 0)));
  endfunction

  task automatic report();
    for (int i = 0; i < g_node[0].u_mon_tx.flits_replayed + g_node[1].u_mon_tx.flits_replayed; i++)
      cover_hit("flit_replayed");
    for (int i = 0; i < g_node[0].u_mon_rx.crc_bad + g_node[1].u_mon_rx.crc_bad; i++)
      cover_hit("flit_crc_error_seen");
    foreach (cover_hits[name]) $display("COVER %s %0d", name, cover_hits[name]);
    foreach (fault_counts[name]) $display("FAULT %s %0d cycles", name, fault_counts[name]);
    for (int node = 0; node < 2; node++) begin
      if (node == 0)
        $display("node A: tx payload %0d control %0d init %0d replayed %0d, rx crc bad %0d",
                 g_node[0].u_mon_tx.flits_payload, g_node[0].u_mon_tx.flits_control,
                 g_node[0].u_mon_tx.flits_init, g_node[0].u_mon_tx.flits_replayed,
                 g_node[0].u_mon_rx.crc_bad);
      else
        $display("node B: tx payload %0d control %0d init %0d replayed %0d, rx crc bad %0d",
                 g_node[1].u_mon_tx.flits_payload, g_node[1].u_mon_tx.flits_control,
                 g_node[1].u_mon_tx.flits_init, g_node[1].u_mon_tx.flits_replayed,
                 g_node[1].u_mon_rx.crc_bad);
    end
    $display("channel: into A %0d flits, %0d flipped, %0d dropped, %0d duplicated",
             g_node[0].u_chan.flits_in, g_node[0].u_chan.flits_flipped,
             g_node[0].u_chan.flits_dropped, g_node[0].u_chan.flits_duplicated);
    $display("channel: into B %0d flits, %0d flipped, %0d dropped, %0d duplicated",
             g_node[1].u_chan.flits_in, g_node[1].u_chan.flits_flipped,
             g_node[1].u_chan.flits_dropped, g_node[1].u_chan.flits_duplicated);
    $display("FIGURE requests_open_max node A %0d node B %0d",
             max_requests_open[0], max_requests_open[1]);
    $display("FIGURE credits_in_use_max node A req_hdr %0d req_data %0d rsp_hdr %0d rsp_data %0d",
             g_node[0].credit_max[0], g_node[0].credit_max[1], g_node[0].credit_max[2],
             g_node[0].credit_max[3]);
    $display("FIGURE credits_in_use_max node B req_hdr %0d req_data %0d rsp_hdr %0d rsp_data %0d",
             g_node[1].credit_max[0], g_node[1].credit_max[1], g_node[1].credit_max[2],
             g_node[1].credit_max[3]);
    $display("FIGURE completer_reads_open_max node A %0d node B %0d",
             g_node[0].u_mem.max_open_reads, g_node[1].u_mem.max_open_reads);
    $display("FIGURE pcs_cycles node A x4 %0d x2 %0d x1 %0d idle %0d, lane changes %0d",
             g_node[0].u_pcs.lane_cycles[4], g_node[0].u_pcs.lane_cycles[2],
             g_node[0].u_pcs.lane_cycles[1], g_node[0].u_pcs.lane_cycles[0],
             g_node[0].u_pcs.changes);
    $display("FIGURE pcs_cycles node B x4 %0d x2 %0d x1 %0d idle %0d, lane changes %0d",
             g_node[1].u_pcs.lane_cycles[4], g_node[1].u_pcs.lane_cycles[2],
             g_node[1].u_pcs.lane_cycles[1], g_node[1].u_pcs.lane_cycles[0],
             g_node[1].u_pcs.changes);
    $display("FIGURE payload_slots node A data %0d empty %0d, node B data %0d empty %0d",
             g_node[0].u_mon_tx.data_slots, g_node[0].u_mon_tx.empty_slots,
             g_node[1].u_mon_tx.data_slots, g_node[1].u_mon_tx.empty_slots);
    $display("FIGURE headers_per_channel_per_beat_max %0d",
             g_node[0].u_mon_tx.max_headers_per_beat > g_node[1].u_mon_tx.max_headers_per_beat ?
             g_node[0].u_mon_tx.max_headers_per_beat : g_node[1].u_mon_tx.max_headers_per_beat);
    $display("model: %0d reads, %0d writes, %0d atomics, %0d error responses, %0d open bytes",
             model.reads_checked, model.writes_checked, model.atomics_checked,
             model.decerr_checked, model.ambiguous_bytes);
    $display("memory: node A %0d reads %0d writes %0d exclusive fails, node B %0d reads %0d writes",
             g_node[0].u_mem.reads_seen, g_node[0].u_mem.writes_seen,
             g_node[0].u_mem.exclusive_fails, g_node[1].u_mem.reads_seen,
             g_node[1].u_mem.writes_seen);
  endtask

  // activity of node A for power analysis; needs a build with --trace-saif or --trace, and the
  // run ends with the window, because a SAIF file is written only when it is closed
  initial begin
    string activity_file;
    longint unsigned activity_start;
    int unsigned activity_cycles;
    if ($value$plusargs("activity_file=%s", activity_file)) begin
      // both read before the test's knob check runs
      activity_start  = plusarg_int("activity_start", 50000);
      activity_cycles = plusarg_int("activity_cycles", 20000);
      wait (cycle >= activity_start);
      @(posedge clk);
      $dumpfile(activity_file);
      $dumpvars(0, g_node[0].u_dut);
      repeat (activity_cycles) @(posedge clk);
      $display("activity of node A written from cycle %0d to %0d", activity_start, cycle);
      $finish;
    end
  end

  initial begin
    int unsigned checked;
    model = new();
    memories[0] = new();
    memories[1] = new();
    record_headers = 0;
    rst_n[0] = 1'b0;
    rst_n[1] = 1'b0;
    rst_release[0] = 1'b0;
    rst_release[1] = 1'b0;
    max_requests_open[0] = 0;
    max_requests_open[1] = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    // a test line of its own (another seed or mix) runs the body of the test named by +base
    test_label = test_name;
    void'($value$plusargs("base=%s", test_name));
    configure();
    define_covers();
    hold_reset(1, 1, 20);
    bring_up();

    test_started = 1;
    wait (test_finished);

    wait_idle(0, 60000);
    wait_idle(1, 60000);
    repeat (2000) @(posedge clk);
    check_irq(0);
    check_irq(1);
    repeat (3) @(posedge clk);
    tb_check(!g_node[0].irq && !g_node[1].irq, "interrupt still raised after IRQ_STATUS clear");

    // every accepted request answered once, memory images as predicted
    for (int node = 0; node < 2; node++) begin
      tb_check(outstanding_of(node) == 0, $sformatf("node %0d: %0d requests never answered", node,
                                                    outstanding_of(node)));
      checked = model.check_memory(node, memories[node]);
      $display("node %0d: %0d memory bytes compared", node, checked);
    end
    report();
    require_covers();
    knobs_check_end(test_label);
    check_impairments();
    if (model.reads_checked + model.writes_checked + model.atomics_checked == 0)
      tb_error("no transaction was checked");
    if (error_count != 0) $fatal(1, "test %s: %0d errors", test_label, error_count);
    $display("TEST PASSED %s (%0d checks, %0d cycles)", test_label, check_count, cycle);
    $finish;
  end

endmodule
