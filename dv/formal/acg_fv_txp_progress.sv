module acg_fv_txp_progress
  import acg_pkg::*;
#(
    parameter int unsigned BOUND = 32
) (
    input logic              i_clk,
    input logic              rst_n,
    input logic              req_valid,
    input txn_t              req_txn,
    input logic              rsp_valid,
    input txn_t              rsp_txn,
    input credit_vec_t       credit_free,
    input logic              pay_ready,
    input logic        [7:0] rsp_grant_limit
);

  logic req_ready;
  logic rsp_ready;
  logic pay_valid;

  acg_txp u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_req_valid      (req_valid),
      .o_req_ready      (req_ready),
      .i_req_txn        (req_txn),
      .i_rsp_valid      (rsp_valid),
      .o_rsp_ready      (rsp_ready),
      .i_rsp_txn        (rsp_txn),
      .i_credit_init    (1'b0),
      .i_credit_grant   (credit_free),
      .i_credit_update  (1'b0),
      .i_credit_cum     ('0),
      .o_pay_valid      (pay_valid),
      .i_pay_ready      (pay_ready),
      .o_pay            (),
      .i_link_up        (1'b1),
      .i_link_reset     (1'b0),
      .i_rsp_grant_limit(rsp_grant_limit),
      .o_backlog        ()
  );

  // x1 pacing: the PCS takes a beat at least once in four cycles
  logic       first_r = 1'b1;
  logic [7:0] limit_r;
  logic [1:0] idle_r;
  logic [7:0] wait_r;
  logic       rsp_waiting;

  always_comb begin
    if (first_r) assume (!rst_n);
    if (idle_r == 2'd3) assume (pay_ready);
    // a limit of zero gives every turn to a waiting request, so it is left out
    assume (rsp_grant_limit != '0);
    if (!first_r) assume (rsp_grant_limit == limit_r);
    if (req_valid)
      assume (!req_txn.hdr.has_data || req_txn.hdr.last_chunk >= req_txn.hdr.first_chunk);
    if (rsp_valid)
      assume (!rsp_txn.hdr.has_data || rsp_txn.hdr.last_chunk >= rsp_txn.hdr.first_chunk);
  end

  // cycles the oldest queued response has waited
  assign rsp_waiting = u_dut.head_valid[VC_RSP] && !u_dut.pop[VC_RSP];

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    limit_r <= rsp_grant_limit;
    if (!rst_n) begin
      idle_r <= '0;
      wait_r <= '0;
    end else begin
      idle_r <= pay_ready ? 2'd0 : idle_r + 2'd1;
      if (!rsp_waiting) wait_r <= '0;
      else if (wait_r != '1) wait_r <= wait_r + 1'b1;
    end
  end

  always_comb begin
    if (!first_r && rst_n) assert (32'(wait_r) < BOUND);
  end

endmodule
