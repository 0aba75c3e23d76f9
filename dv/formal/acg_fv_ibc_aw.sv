module acg_fv_ibc_aw
  import acg_pkg::*;
  import acg_ibc_pkg::*;
(
    input logic                  i_clk,
    input logic                  rst_n,
    input logic                  job_ready,
    input logic                  sched_valid,
    input logic [     SRC_W-1:0] sched_src,
    input logic [    ADDR_W-1:0] sched_addr,
    input logic                  sched_len,
    input logic                  atomic_req,
    input logic [SLOT_IDX_W-1:0] atomic_slot,
    input logic [    ADDR_W-1:0] atomic_addr,
    input logic                  atomic_lock,
    input logic                  awready
);

  logic first_r = 1'b1;
  logic sched_ready;

  acg_ibc_aw u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_job_ready   (job_ready),
      .i_sched_valid (sched_valid),
      .o_sched_ready (sched_ready),
      .i_sched_src   (sched_src),
      .i_sched_addr  (sched_addr),
      .i_sched_len   (sched_len),
      .i_atomic_req  (atomic_req),
      .o_atomic_grant(),
      .i_atomic_slot (atomic_slot),
      .i_atomic_addr (atomic_addr),
      .i_atomic_lock (atomic_lock),
      .o_m_awvalid   (),
      .i_m_awready   (awready),
      .o_m_awid      (),
      .o_m_awaddr    (),
      .o_m_awlen     (),
      .o_m_awlock    ()
  );

  // environment
  // The scheduler issues a write only when the channel is ready for it.
  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!rst_n);
    if (sched_valid) assume (sched_ready);
  end

endmodule
