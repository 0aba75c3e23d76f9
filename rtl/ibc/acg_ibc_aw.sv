module acg_ibc_aw
  import acg_pkg::*;
  import acg_ibc_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_job_ready,
    input  logic                  i_sched_valid,
    output logic                  o_sched_ready,
    input  logic [     SRC_W-1:0] i_sched_src,
    input  logic [    ADDR_W-1:0] i_sched_addr,
    input  logic                  i_sched_len,
    input  logic                  i_atomic_req,
    output logic                  o_atomic_grant,
    input  logic [SLOT_IDX_W-1:0] i_atomic_slot,
    input  logic [    ADDR_W-1:0] i_atomic_addr,
    input  logic                  i_atomic_lock,
    output logic                  o_m_awvalid,
    input  logic                  i_m_awready,
    output logic [    M_ID_W-1:0] o_m_awid,
    output logic [    ADDR_W-1:0] o_m_awaddr,
    output logic [ AXI_LEN_W-1:0] o_m_awlen,
    output logic                  o_m_awlock
);

  localparam int unsigned AX_W = M_ID_W + ADDR_W + AXI_LEN_W + 1;

  logic            skid_ready;
  logic [AX_W-1:0] aw_in;
  logic [AX_W-1:0] aw_out;

  // atomics own the channel over new writes
  assign o_atomic_grant = i_atomic_req && skid_ready && i_job_ready;
  assign o_sched_ready = skid_ready && i_job_ready && !i_atomic_req;

  assign aw_in = i_atomic_req ?
      {MID_ATOMIC_BASE + M_ID_W'(i_atomic_slot), i_atomic_addr, AXI_LEN_W'(0), i_atomic_lock} :
      {MID_WRITE_BASE + M_ID_W'(i_sched_src), i_sched_addr, AXI_LEN_W'(i_sched_len), 1'b0};

  acg_skid #(
      .WIDTH(AX_W)
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_atomic_grant || i_sched_valid),
      .o_ready(skid_ready),
      .i_data (aw_in),
      .o_valid(o_m_awvalid),
      .i_ready(i_m_awready),
      .o_data (aw_out)
  );

  assign {o_m_awid, o_m_awaddr, o_m_awlen, o_m_awlock} = aw_out;

`ifndef SYNTHESIS
  `define ACG_SHADOW
`elsif FORMAL
  `define ACG_SHADOW
`endif

`ifdef ACG_SHADOW
  // words taken, oldest first
  logic                      take;
  logic                      send;
  logic [AX_W-1:0]           take_word;
  logic [     1:0][AX_W-1:0] taken_r;
  logic                      take_ptr_r;
  logic                      send_ptr_r;
  logic [     1:0]           queued_r;

  assign take = i_sched_valid || o_atomic_grant;
  assign send = o_m_awvalid && i_m_awready;

  // a write carries the ID of its source, an atomic the ID of its slot
  always_comb begin
    if (o_atomic_grant) begin
      take_word = {
        MID_ATOMIC_BASE + M_ID_W'(i_atomic_slot), i_atomic_addr, AXI_LEN_W'(0), i_atomic_lock
      };
    end else begin
      take_word = {
        MID_WRITE_BASE + M_ID_W'(i_sched_src), i_sched_addr, AXI_LEN_W'(i_sched_len), 1'b0
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_ptr_r <= 1'b0;
      send_ptr_r <= 1'b0;
      queued_r   <= '0;
    end else begin
      if (take) begin
        taken_r[take_ptr_r] <= take_word;
        take_ptr_r          <= !take_ptr_r;
      end
      if (send) send_ptr_r <= !send_ptr_r;
      queued_r <= queued_r + 2'(take) - 2'(send);
    end
  end

`ifndef SYNTHESIS
  a_sched_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sched_valid |-> o_sched_ready);
  a_take_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> queued_r != 2'd2);
  a_send_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send |-> queued_r != '0);
  a_send_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send |-> aw_out == taken_r[send_ptr_r]);
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_awvalid && !i_m_awready |=> o_m_awvalid && $stable(
      aw_out
  ));
`endif

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      f_take_room : assert (!take || (queued_r != 2'd2));
      f_send_taken : assert (!send || (queued_r != '0));
      f_send_in_order : assert (!send || (aw_out == taken_r[send_ptr_r]));
    end
  end

  // skid contents, for induction
  always_comb begin
    if (i_rst_n) begin
      assert (queued_r <= 2'd2);
      assert (take_ptr_r == (send_ptr_r ^ queued_r[0]));
      assert (u_skid.out_valid_r == (queued_r != '0));
      assert (u_skid.skid_valid_r == (queued_r == 2'd2));
      assert (!u_skid.out_valid_r || (u_skid.out_data_r == taken_r[send_ptr_r]));
      assert (!u_skid.skid_valid_r || (u_skid.skid_data_r == taken_r[!send_ptr_r]));
    end
  end
`endif

  `undef ACG_SHADOW
`endif

endmodule
