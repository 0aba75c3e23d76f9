`timescale 1ps / 1ps

module tb_gls_reset_lpm;

`include "acg_gls_reset.svh"

  logic [3:0] pcs_lane_mask;
  logic pcs_req;
  logic lanes_up;
  logic pay_hold;
  logic [9:0] pm_tx;
  logic [1:0] width;

  // inputs idle and at zero, outputs from X
  acg_lpm u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_link_enable  (1'b0),
      .i_link_up      (1'b0),
      .i_cfg          ('0),
      .o_pcs_lane_mask(pcs_lane_mask),
      .o_pcs_req      (pcs_req),
      .i_pcs_ack      (1'b0),
      .o_lanes_up     (lanes_up),
      .o_pay_hold     (pay_hold),
      .i_pay_stopped  (1'b0),
      .o_pm_tx        (pm_tx),
      .i_pm_sent      (1'b0),
      .i_pm_rx_valid  (1'b0),
      .i_pm_rx_init   (1'b0),
      .i_pm_rx        ('0),
      .i_tx_quiet     (1'b1),
      .i_tx_valid     (1'b0),
      .i_tx_ready     (1'b1),
      .i_rx_valid     (1'b0),
      .i_backlog      ('0),
      .o_width        (width)
  );

  task automatic check_control();
    check_known("o_pcs_lane_mask", 64'(pcs_lane_mask), 4);
    check_known("o_pcs_req", 64'(pcs_req), 1);
    check_known("o_lanes_up", 64'(lanes_up), 1);
    check_known("o_pay_hold", 64'(pay_hold), 1);
    check_known("o_pm_tx", 64'(pm_tx), 10);
    check_known("o_width", 64'(width), 2);
  endtask

endmodule
