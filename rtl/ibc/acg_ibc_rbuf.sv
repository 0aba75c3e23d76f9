module acg_ibc_rbuf
  import acg_pkg::*;
  import acg_ibc_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_open,
    input  logic [     IRT_W-1:0] i_open_idx,
    input  logic                  i_open_len,
    output logic                  o_m_rready,
    input  logic                  i_r_valid,
    input  logic [     IRT_W-1:0] i_r_idx,
    input  logic [AXI_RESP_W-1:0] i_r_resp,
    input  logic                  i_r_last,
    output logic                  o_r_beat,
    output logic                  o_done_valid,
    output logic [     IRT_W-1:0] o_done_idx,
    output logic [AXI_RESP_W-1:0] o_done_resp,
    input  logic                  i_done_pop
);

  typedef enum logic [1:0] {
    RB_FREE   = 2'd0,
    RB_OPEN   = 2'd1,
    RB_QUEUED = 2'd2
  } rb_state_e;

  // entry state
  rb_state_e [          IBC_IRT_ENTRIES-1:0]                 state_r;
  logic      [          IBC_IRT_ENTRIES-1:0]                 beat_r;
  logic      [          IBC_IRT_ENTRIES-1:0]                 len_r;
  logic      [          IBC_IRT_ENTRIES-1:0][AXI_RESP_W-1:0] resp_r;

  // r beat register
  logic                                                      ready_r;
  logic                                                      in_valid_r;
  logic      [                    IRT_W-1:0]                 in_idx_r;
  logic      [               AXI_RESP_W-1:0]                 in_resp_r;
  logic                                                      in_last_r;
  logic                                                      in_beat;
  logic                                                      r_beat;
  logic      [               AXI_RESP_W-1:0]                 in_resp_sum;
  logic                                                      push;
  logic                                                      done_ready;
  logic      [$clog2(IBC_IRT_ENTRIES+1)-1:0]                 done_count;

  // completion order, head registered
  logic                                                      queue_valid;
  logic      [                    IRT_W-1:0]                 queue_idx;
  logic      [               AXI_RESP_W-1:0]                 queue_resp;
  logic                                                      head_open;
  logic                                                      head_bypass;
  logic                                                      head_fill;
  logic                                                      head_valid_r;
  logic      [                    IRT_W-1:0]                 head_idx_r;
  logic      [               AXI_RESP_W-1:0]                 head_resp_r;

  // rready rises in the first cycle after reset and then never falls
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ready_r <= 1'b0;
    else ready_r <= 1'b1;
  end

  assign o_m_rready = ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_idx_r   <= '0;
      in_resp_r  <= '0;
      in_last_r  <= 1'b0;
    end else begin
      in_valid_r <= i_r_valid;
      if (i_r_valid) begin
        in_idx_r  <= i_r_idx;
        in_resp_r <= i_r_resp;
        in_last_r <= i_r_last;
      end
    end
  end

  // beat store
  // R data goes into the banks as it arrives, and only the beat's control is registered. Beat 1
  // of an entry can arrive while its beat 0 is still in that register, so the beat is forwarded.
  assign r_beat      = beat_r[i_r_idx] || (in_valid_r && (in_idx_r == i_r_idx));
  assign o_r_beat    = r_beat;
  assign in_beat     = beat_r[in_idx_r];
  assign in_resp_sum = in_beat ? worst_resp(resp_r[in_idx_r], in_resp_r) : in_resp_r;
  assign push        = in_valid_r && in_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {IBC_IRT_ENTRIES{RB_FREE}};
      beat_r  <= '0;
      len_r   <= '0;
      resp_r  <= '0;
    end else begin
      if (i_open) begin
        state_r[i_open_idx] <= RB_OPEN;
        beat_r[i_open_idx]  <= 1'b0;
        len_r[i_open_idx]   <= i_open_len;
      end
      if (in_valid_r) begin
        beat_r[in_idx_r] <= 1'b1;
        resp_r[in_idx_r] <= in_resp_sum;
        if (in_last_r) state_r[in_idx_r] <= RB_QUEUED;
      end
      if (i_done_pop) state_r[o_done_idx] <= RB_FREE;
    end
  end

  // The head of the completion order is a register, because its index addresses the data
  // banks and the issued-request table and its status feeds the response build. A completion
  // goes straight to an empty head. The bypass does not wait for a pop in the same cycle,
  // because the pop arrives late and the queue write enables would all hang on it.
  assign head_open   = !head_valid_r || i_done_pop;
  assign head_bypass = push && !queue_valid && !head_valid_r;
  assign head_fill   = queue_valid && head_open;

  acg_fifo #(
      .WIDTH(IRT_W + AXI_RESP_W),
      .DEPTH(IBC_IRT_ENTRIES)
  ) u_done (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(push && !head_bypass),
      .o_ready(done_ready),
      .i_data ({in_idx_r, in_resp_sum}),
      .o_valid(queue_valid),
      .i_ready(head_fill),
      .o_data ({queue_idx, queue_resp}),
      .o_count(done_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      head_idx_r   <= '0;
      head_resp_r  <= '0;
    end else begin
      if (head_open) head_valid_r <= queue_valid || head_bypass;
      if (head_fill) begin
        head_idx_r  <= queue_idx;
        head_resp_r <= queue_resp;
      end else if (head_bypass) begin
        head_idx_r  <= in_idx_r;
        head_resp_r <= in_resp_sum;
      end
    end
  end

  assign o_done_valid = head_valid_r;
  assign o_done_idx   = head_idx_r;
  assign o_done_resp  = head_resp_r;

`ifndef SYNTHESIS
  logic mid_r;
  logic [IRT_W-1:0] mid_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mid_r <= 1'b0;
    else if (in_valid_r) mid_r <= !in_last_r;
    if (in_valid_r) mid_idx_r <= in_idx_r;
  end

  initial begin
    assert (IBC_IRT_ENTRIES <= 32'(MID_ATOMIC_BASE - MID_READ_BASE))
    else $fatal(1, "acg_ibc_rbuf: read ids run into the atomic ids");
  end
  a_rready_high :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> o_m_rready);
  a_beat_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_valid_r |-> state_r[in_idx_r] == RB_OPEN);
  a_beat_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_valid_r |-> in_beat == $past(r_beat));
  a_beat_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_valid_r |-> in_last_r == (beat_r[in_idx_r] == len_r[in_idx_r]));
  a_open_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_open |-> state_r[i_open_idx] == RB_FREE);
  a_queue_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> (done_ready || head_bypass) && state_r[in_idx_r] != RB_QUEUED);
  a_head_fills :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_valid |=> head_valid_r);
  a_head_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r |-> head_resp_r == resp_r[head_idx_r]);
  a_pop_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_pop |-> o_done_valid && state_r[o_done_idx] == RB_QUEUED);
  a_done_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(done_count) <= IBC_IRT_ENTRIES);
  c_interleaved :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      in_valid_r && mid_r && (in_idx_r != mid_idx_r));
  c_queue_deep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) done_count > 4);
`endif

endmodule
