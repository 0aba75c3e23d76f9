`timescale 1ps / 1ps

module tb_gls_reset_endpoint;

`include "acg_gls_reset.svh"

  logic s_awready;
  logic s_wready;
  logic s_bvalid;
  logic s_arready;
  logic s_rvalid;
  logic m_awvalid;
  logic m_wvalid;
  logic m_bready;
  logic m_arvalid;
  logic m_rready;
  logic tx_valid;
  logic [3:0] pcs_lane_mask;
  logic pcs_req;
  logic apb_pready;
  logic irq;

  // inputs idle and at zero, outputs from X
  acg_link_endpoint u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_s_awvalid    (1'b0),
      .o_s_awready    (s_awready),
      .i_s_awid       ('0),
      .i_s_awaddr     ('0),
      .i_s_awlen      ('0),
      .i_s_awsize     ('0),
      .i_s_awburst    ('0),
      .i_s_awlock     (1'b0),
      .i_s_awcache    ('0),
      .i_s_awprot     ('0),
      .i_s_awatop     ('0),
      .i_s_wvalid     (1'b0),
      .o_s_wready     (s_wready),
      .i_s_wdata      ('0),
      .i_s_wstrb      ('0),
      .i_s_wlast      (1'b0),
      .o_s_bvalid     (s_bvalid),
      .i_s_bready     (1'b1),
      .o_s_bid        (),
      .o_s_bresp      (),
      .i_s_arvalid    (1'b0),
      .o_s_arready    (s_arready),
      .i_s_arid       ('0),
      .i_s_araddr     ('0),
      .i_s_arlen      ('0),
      .i_s_arsize     ('0),
      .i_s_arburst    ('0),
      .i_s_arlock     (1'b0),
      .i_s_arcache    ('0),
      .i_s_arprot     ('0),
      .o_s_rvalid     (s_rvalid),
      .i_s_rready     (1'b1),
      .o_s_rid        (),
      .o_s_rdata      (),
      .o_s_rresp      (),
      .o_s_rlast      (),
      .o_m_awvalid    (m_awvalid),
      .i_m_awready    (1'b1),
      .o_m_awid       (),
      .o_m_awaddr     (),
      .o_m_awlen      (),
      .o_m_awsize     (),
      .o_m_awburst    (),
      .o_m_awlock     (),
      .o_m_awcache    (),
      .o_m_awprot     (),
      .o_m_wvalid     (m_wvalid),
      .i_m_wready     (1'b1),
      .o_m_wdata      (),
      .o_m_wstrb      (),
      .o_m_wlast      (),
      .i_m_bvalid     (1'b0),
      .o_m_bready     (m_bready),
      .i_m_bid        ('0),
      .i_m_bresp      ('0),
      .o_m_arvalid    (m_arvalid),
      .i_m_arready    (1'b1),
      .o_m_arid       (),
      .o_m_araddr     (),
      .o_m_arlen      (),
      .o_m_arsize     (),
      .o_m_arburst    (),
      .o_m_arlock     (),
      .o_m_arcache    (),
      .o_m_arprot     (),
      .i_m_rvalid     (1'b0),
      .o_m_rready     (m_rready),
      .i_m_rid        ('0),
      .i_m_rdata      ('0),
      .i_m_rresp      ('0),
      .i_m_rlast      (1'b0),
      .o_tx_valid     (tx_valid),
      .i_tx_ready     (1'b1),
      .o_tx_data      (),
      .o_tx_last      (),
      .i_rx_valid     (1'b0),
      .i_rx_data      ('0),
      .i_rx_last      (1'b0),
      .i_rx_fec_err   (1'b0),
      .o_pcs_lane_mask(pcs_lane_mask),
      .o_pcs_req      (pcs_req),
      .i_pcs_ack      (1'b0),
      .i_apb_psel     (1'b0),
      .i_apb_penable  (1'b0),
      .i_apb_pwrite   (1'b0),
      .i_apb_paddr    ('0),
      .i_apb_pwdata   ('0),
      .i_apb_pstrb    ('0),
      .i_apb_pprot    ('0),
      .o_apb_prdata   (),
      .o_apb_pready   (apb_pready),
      .o_apb_pslverr  (),
      .o_irq          (irq)
  );

  task automatic check_control();
    check_known("o_s_awready", 64'(s_awready), 1);
    check_known("o_s_wready", 64'(s_wready), 1);
    check_known("o_s_bvalid", 64'(s_bvalid), 1);
    check_known("o_s_arready", 64'(s_arready), 1);
    check_known("o_s_rvalid", 64'(s_rvalid), 1);
    check_known("o_m_awvalid", 64'(m_awvalid), 1);
    check_known("o_m_wvalid", 64'(m_wvalid), 1);
    check_known("o_m_bready", 64'(m_bready), 1);
    check_known("o_m_arvalid", 64'(m_arvalid), 1);
    check_known("o_m_rready", 64'(m_rready), 1);
    check_known("o_tx_valid", 64'(tx_valid), 1);
    check_known("o_pcs_lane_mask", 64'(pcs_lane_mask), 4);
    check_known("o_pcs_req", 64'(pcs_req), 1);
    check_known("o_apb_pready", 64'(apb_pready), 1);
    check_known("o_irq", 64'(irq), 1);
  endtask

endmodule
