`timescale 1ps / 1ps

module tb_gls_reset_rxu;

  `include "acg_gls_reset.svh"

  localparam int REPORT_VALID = 136;

  logic req_hdr_valid;
  logic [127:0] req_hdr;
  logic [55:0] req_info;
  logic rsp_hdr_valid;
  logic [127:0] rsp_hdr;
  logic [55:0] rsp_info;
  logic [895:0] slots;
  logic [47:0] credit_cum;
  logic [136:0] error;
  logic credit_overflow;
  logic [136:0] credit_report;

  // no beats and no credits returned, link held down; header and slot data may stay unknown
  acg_rxu u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_rx_valid       (1'b0),
      .i_rx             ('0),
      .o_req_hdr_valid  (req_hdr_valid),
      .o_req_hdr        (req_hdr),
      .o_req_info       (req_info),
      .o_rsp_hdr_valid  (rsp_hdr_valid),
      .o_rsp_hdr        (rsp_hdr),
      .o_rsp_info       (rsp_info),
      .o_slots          (slots),
      .i_credit_req_hdr (1'b0),
      .i_credit_req_data(1'b0),
      .i_credit_rsp_hdr (1'b0),
      .i_credit_rsp_data(1'b0),
      .o_credit_cum     (credit_cum),
      .i_link_reset     (1'b0),
      .i_link_up        (1'b0),
      .i_grant          ('0),
      .o_error          (error),
      .o_credit_overflow(credit_overflow),
      .o_credit_report  (credit_report)
  );

  task automatic check_control();
    check_known("o_req_hdr_valid", 64'(req_hdr_valid), 1);
    check_known("o_req_info", 64'(req_info), 56);
    check_known("o_rsp_hdr_valid", 64'(rsp_hdr_valid), 1);
    check_known("o_rsp_info", 64'(rsp_info), 56);
    check_known("o_credit_cum", 64'(credit_cum), 48);
    check_known("o_error.valid", 64'(error[REPORT_VALID]), 1);
    check_known("o_credit_overflow", 64'(credit_overflow), 1);
    check_known("o_credit_report.valid", 64'(credit_report[REPORT_VALID]), 1);
  endtask

endmodule
