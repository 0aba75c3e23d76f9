module acg_ibc_atomic
  import acg_pkg::*;
  import acg_ibc_pkg::*;
#(
    parameter int unsigned POOL = ATOMIC_POOL
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic        [           3:0] i_retry_limit,
    output logic                         o_ready,
    output logic        [SLOT_IDX_W-1:0] o_free_slot,
    input  logic                         i_alloc,
    input  atomic_req_t                  i_req,
    input  logic                         i_opnd_valid,
    input  logic        [SLOT_IDX_W-1:0] i_opnd_slot,
    input  logic        [     WIN_W-1:0] i_opnd_data,
    output logic                         o_ar_req,
    output logic        [SLOT_IDX_W-1:0] o_ar_slot,
    output logic        [    ADDR_W-1:0] o_ar_addr,
    input  logic                         i_ar_grant,
    input  logic                         i_r_valid,
    input  logic        [SLOT_IDX_W-1:0] i_r_slot,
    input  logic        [AXI_DATA_W-1:0] i_r_data,
    input  logic        [AXI_RESP_W-1:0] i_r_resp,
    output logic                         o_aw_req,
    output logic        [SLOT_IDX_W-1:0] o_aw_slot,
    output logic        [    ADDR_W-1:0] o_aw_addr,
    output logic                         o_aw_lock,
    input  logic                         i_aw_grant,
    input  logic        [SLOT_IDX_W-1:0] i_wslot,
    output logic        [     WIN_W-1:0] o_slot_window,
    output logic        [ WIN_BYTES-1:0] o_slot_strb,
    output logic        [           1:0] o_slot_pos,
    input  logic                         i_b_valid,
    input  logic        [SLOT_IDX_W-1:0] i_b_slot,
    input  logic        [AXI_RESP_W-1:0] i_b_resp,
    output logic                         o_done_valid,
    output logic        [     IRT_W-1:0] o_done_irt,
    output logic        [AXI_RESP_W-1:0] o_done_resp,
    output logic        [    SLOT_W-1:0] o_done_data,
    input  logic                         i_done_ready
);

  // slot numbers keep the width of the full pool
  if (POOL < 1 || POOL > ATOMIC_POOL) begin : g_pool_check
    $error("acg_ibc_atomic needs a POOL of 1 to ATOMIC_POOL");
  end

  typedef enum logic [2:0] {
    A_FREE  = 3'd0,
    A_READ  = 3'd1,
    A_RWAIT = 3'd2,
    A_ALU   = 3'd3,
    A_CALC  = 3'd4,
    A_WRITE = 3'd5,
    A_BWAIT = 3'd6,
    A_DONE  = 3'd7
  } slot_state_e;

  slot_state_e [      POOL-1:0]                 state_r;
  slot_state_e [      POOL-1:0]                 state_nxt;
  logic        [      POOL-1:0][     IRT_W-1:0] irt_r;
  logic        [      POOL-1:0][    ADDR_W-1:0] addr_r;
  logic        [      POOL-1:0][AXI_SIZE_W-1:0] size_r;
  logic        [      POOL-1:0][AXI_ATOP_W-1:0] atop_r;
  logic        [      POOL-1:0]                 excl_r;
  logic        [      POOL-1:0]                 opnd_ready_r;
  logic        [      POOL-1:0][           3:0] retries_r;
  logic        [      POOL-1:0][AXI_RESP_W-1:0] resp_r;
  logic        [      POOL-1:0][     WIN_W-1:0] orig_r;
  logic        [      POOL-1:0][     WIN_W-1:0] opnd_r;
  logic        [      POOL-1:0][     WIN_W-1:0] result_r;
  logic        [      POOL-1:0][ WIN_BYTES-1:0] strb_r;

  logic        [      POOL-1:0]                 free_vec;
  logic        [      POOL-1:0]                 read_vec;
  logic        [      POOL-1:0]                 alu_vec;
  logic        [      POOL-1:0]                 write_vec;
  logic        [      POOL-1:0]                 done_vec;
  logic        [SLOT_IDX_W-1:0]                 alu_slot;
  logic        [SLOT_IDX_W-1:0]                 done_slot;
  logic                                         alu_start;
  logic                                         alu_valid;
  logic        [SLOT_IDX_W-1:0]                 alu_out_slot;
  logic        [     WIN_W-1:0]                 alu_result;
  logic        [ WIN_BYTES-1:0]                 alu_strb;
  logic                                         alu_write;
  logic        [     WIN_W-1:0]                 r_window;
  logic        [SLOT_IDX_W-1:0]                 orig_slot;
  logic        [     WIN_W-1:0]                 orig_read;

  function automatic logic [SLOT_IDX_W-1:0] first_set(input logic [POOL-1:0] vec);
    logic [SLOT_IDX_W-1:0] idx;
    idx = '0;
    for (int i = POOL - 1; i >= 0; i--) begin
      if (vec[i]) idx = SLOT_IDX_W'(i);
    end
    return idx;
  endfunction

  always_comb begin
    for (int unsigned slot = 0; slot < POOL; slot++) begin
      free_vec[slot]  = (state_r[slot] == A_FREE);
      read_vec[slot]  = (state_r[slot] == A_READ);
      alu_vec[slot]   = (state_r[slot] == A_ALU) && opnd_ready_r[slot];
      write_vec[slot] = (state_r[slot] == A_WRITE);
      done_vec[slot]  = (state_r[slot] == A_DONE);
    end
  end

  assign o_ready       = |free_vec;
  assign o_free_slot   = first_set(free_vec);

  // exclusive read
  assign o_ar_req      = |read_vec;
  assign o_ar_slot     = first_set(read_vec);
  assign o_ar_addr     = {addr_r[o_ar_slot][ADDR_W-1:7], 7'd0};

  // exclusive write, or a plain write when the read showed no exclusive support
  assign o_aw_req      = |write_vec;
  assign o_aw_slot     = first_set(write_vec);
  assign o_aw_addr     = {addr_r[o_aw_slot][ADDR_W-1:7], 7'd0};
  assign o_aw_lock     = excl_r[o_aw_slot];

  assign o_slot_window = result_r[i_wslot];
  assign o_slot_strb   = strb_r[i_wslot];
  assign o_slot_pos    = addr_r[i_wslot][6:5];

  // alu
  assign alu_start     = |alu_vec;
  assign alu_slot      = first_set(alu_vec);

  acg_ibc_alu u_alu (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (alu_start),
      .i_slot  (alu_slot),
      .i_orig  (orig_read),
      .i_opnd  (opnd_r[alu_slot]),
      .i_atop  (atop_r[alu_slot]),
      .i_size  (size_r[alu_slot]),
      .i_offset(addr_r[alu_slot][4:0]),
      .o_valid (alu_valid),
      .o_slot  (alu_out_slot),
      .o_result(alu_result),
      .o_strb  (alu_strb),
      .o_write (alu_write)
  );

  // completion, original value at its own position inside the chunk
  // The alu and the completion share one read of the original values, and a completion waits
  // in a cycle that starts the alu.
  assign done_slot    = first_set(done_vec);
  assign orig_slot    = alu_start ? alu_slot : done_slot;
  assign orig_read    = orig_r[orig_slot];
  assign o_done_valid = |done_vec && !alu_start;
  assign o_done_irt   = irt_r[done_slot];
  assign o_done_resp  = resp_r[done_slot];

  always_comb begin
    logic [WIN_W-1:0] window;
    logic [SLOT_W-1:0] chunk;
    logic [4:0] offset;
    logic [5:0] bytes;
    logic [WIN_BYTES-1:0] keep;
    window = orig_read;
    offset = addr_r[done_slot][4:0];
    bytes  = 6'd1 << size_r[done_slot];
    if (atop_r[done_slot] == ATOP_COMPARE) bytes = bytes >> 1;
    keep  = ((WIN_BYTES'(1) << bytes) - 1'b1) << offset;
    chunk = window[offset[4]*SLOT_W+:SLOT_W];
    for (int unsigned i = 0; i < SLOT_W / 8; i++) begin
      if (!keep[16*offset[4]+i]) chunk[8*i+:8] = 8'd0;
    end
    o_done_data = chunk;
  end

  assign r_window = i_r_data[addr_r[i_r_slot][6:5]*WIN_W+:WIN_W];

  always_comb begin
    state_nxt = state_r;
    if (i_alloc) state_nxt[o_free_slot] = A_READ;
    if (i_ar_grant) state_nxt[o_ar_slot] = A_RWAIT;
    if (i_r_valid) begin
      if (i_r_resp == RESP_SLVERR || i_r_resp == RESP_DECERR) state_nxt[i_r_slot] = A_DONE;
      else state_nxt[i_r_slot] = A_ALU;
    end
    if (alu_start) state_nxt[alu_slot] = A_CALC;
    if (alu_valid) state_nxt[alu_out_slot] = alu_write ? A_WRITE : A_DONE;
    if (i_aw_grant) state_nxt[o_aw_slot] = A_BWAIT;
    if (i_b_valid) begin
      if (i_b_resp == RESP_OKAY && excl_r[i_b_slot] && (retries_r[i_b_slot] < i_retry_limit))
        state_nxt[i_b_slot] = A_READ;
      else state_nxt[i_b_slot] = A_DONE;
    end
    if (o_done_valid && i_done_ready) state_nxt[done_slot] = A_FREE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= '{default: A_FREE};
      opnd_ready_r <= '0;
      excl_r       <= '0;
      retries_r    <= '0;
      resp_r       <= '0;
    end else begin
      state_r <= state_nxt;
      if (i_alloc) begin
        opnd_ready_r[o_free_slot] <= 1'b0;
        retries_r[o_free_slot]    <= '0;
        resp_r[o_free_slot]       <= RESP_OKAY;
      end
      if (i_opnd_valid) opnd_ready_r[i_opnd_slot] <= 1'b1;
      if (i_r_valid) begin
        excl_r[i_r_slot] <= (i_r_resp == RESP_EXOKAY);
        if (i_r_resp == RESP_SLVERR || i_r_resp == RESP_DECERR) resp_r[i_r_slot] <= i_r_resp;
      end
      if (i_b_valid) begin
        if (i_b_resp == RESP_SLVERR || i_b_resp == RESP_DECERR) resp_r[i_b_slot] <= i_b_resp;
        else if (i_b_resp == RESP_OKAY && excl_r[i_b_slot]) begin
          if (retries_r[i_b_slot] < i_retry_limit)
            retries_r[i_b_slot] <= retries_r[i_b_slot] + 1'b1;
          else resp_r[i_b_slot] <= RESP_SLVERR;
        end
      end
    end
  end

  // slot payload loads only when data moves
  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      irt_r[o_free_slot]  <= i_req.irt;
      addr_r[o_free_slot] <= i_req.addr;
      size_r[o_free_slot] <= i_req.size;
      atop_r[o_free_slot] <= i_req.atop;
    end
    if (i_opnd_valid) opnd_r[i_opnd_slot] <= i_opnd_data;
    if (i_r_valid) orig_r[i_r_slot] <= r_window;
    if (alu_valid) begin
      result_r[alu_out_slot] <= alu_result;
      strb_r[alu_out_slot]   <= alu_strb;
    end
  end

`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_ready);
  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> state_r[i_r_slot] == A_RWAIT);
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_valid |-> state_r[i_b_slot] == A_BWAIT);
  a_opnd_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_opnd_valid |-> state_r[i_opnd_slot] != A_FREE && !opnd_ready_r[i_opnd_slot]);
  a_alu_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alu_valid |-> state_r[alu_out_slot] == A_CALC);
  a_done_read_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |-> orig_slot == done_slot);
  c_done_waits_for_alu :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (done_vec != '0) && alu_start);
  c_retry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_valid && i_b_resp == RESP_OKAY && excl_r[i_b_slot] &&
      (retries_r[i_b_slot] < i_retry_limit));
  c_retry_exhausted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_valid && i_b_resp == RESP_OKAY && excl_r[i_b_slot] &&
      (retries_r[i_b_slot] >= i_retry_limit));
  c_plain_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_aw_grant && !o_aw_lock);
  c_compare_miss :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) alu_valid && !alu_write);
  c_pool_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !o_ready);
`endif

endmodule
