module acg_rxu
  import acg_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_rx_valid,
    input  pay_beat_t                  i_rx,
    output logic                       o_req_hdr_valid,
    output txn_hdr_t                   o_req_hdr,
    output slot_info_vec_t             o_req_info,
    output logic                       o_rsp_hdr_valid,
    output txn_hdr_t                   o_rsp_hdr,
    output slot_info_vec_t             o_rsp_info,
    output logic           [PAY_W-1:0] o_slots,
    input  logic                       i_credit_req_hdr,
    input  logic                       i_credit_req_data,
    input  logic                       i_credit_rsp_hdr,
    input  logic                       i_credit_rsp_data,
    output credit_vec_t                o_credit_cum,
    input  logic                       i_link_reset,
    input  logic                       i_link_up,
    input  credit_vec_t                i_grant,
    output err_report_t                o_error,
    output logic                       o_credit_overflow,
    output err_report_t                o_credit_report
);

  localparam int unsigned NUM_VC = 2;
  localparam int unsigned TXN_SLOTS = 1 + MASK_SLOTS + BLOCK_CHUNKS;
  localparam int unsigned LEN_W = $clog2(TXN_SLOTS + 1);
  localparam int unsigned INDEX_W = LEN_W + 1;
  localparam int unsigned NMASK_W = $clog2(MASK_SLOTS + 1);
  localparam int unsigned SLOT_INDEX_W = $clog2(PAY_SLOTS);

  typedef logic [LEN_W-1:0] len_t;
  typedef logic [INDEX_W-1:0] index_t;

  // transaction that owns the following data slots
  typedef struct packed {
    logic               vc;
    logic [NMASK_W-1:0] nmask;
    logic [CHUNK_W-1:0] first;
    len_t               len;
    index_t             base;
  } owner_t;

  function automatic len_t txn_len(input logic has_mask, input logic has_data,
                                   input logic [CHUNK_W-1:0] first_chunk,
                                   input logic [CHUNK_W-1:0] last_chunk);
    len_t len;
    len = LEN_W'(1);
    if (has_mask) len = len + LEN_W'(MASK_SLOTS);
    if (has_data) len = len + LEN_W'(last_chunk - first_chunk) + LEN_W'(1);
    return len;
  endfunction

  // A request is framed by its flags alone, and the completer answers one it cannot serve.
  // A response must carry a response opcode, because nothing could answer it.
  function automatic logic header_parses(
      input logic vc, input logic [OPCODE_W-1:0] opcode, input logic has_data,
      input logic [CHUNK_W-1:0] first_chunk, input logic [CHUNK_W-1:0] last_chunk);
    logic opcode_ok;
    opcode_ok = (vc == VC_REQ) || (opcode == OP_READ_RESP) || (opcode == OP_WRITE_RESP) ||
        (opcode == OP_ATOMIC_RESP);
    return opcode_ok && (!has_data || (last_chunk >= first_chunk));
  endfunction

  owner_t                            carry_r;
  owner_t                            carry_nxt;
  txn_hdr_t       [   PAY_SLOTS-1:0] slot_hdr;
  slot_kind_e     [   PAY_SLOTS-1:0] slot_kind_in;
  logic           [   PAY_SLOTS-1:0] slot_hdr_ok;
  len_t           [   PAY_SLOTS-1:0] slot_len;
  logic           [   PAY_SLOTS-1:0] hdr_take;
  logic           [      NUM_VC-1:0] hdr_any;
  txn_hdr_t       [      NUM_VC-1:0] hdr_sel;
  slot_info_vec_t [      NUM_VC-1:0] info_nxt;
  err_cause_e     [   PAY_SLOTS-1:0] slot_error;
  logic                              beat_bad;
  err_cause_e                        first_cause;
  logic           [SLOT_INDEX_W-1:0] first_slot;

  // header decode, every slot in parallel
  for (genvar slot = 0; slot < PAY_SLOTS; slot++) begin : g_decode
    assign slot_kind_in[slot] = slot_kind_e'(slot_kind(i_rx.map, slot));
    assign slot_hdr[slot] = txn_hdr_t'(pay_slot(i_rx.slots, slot));
    assign slot_hdr_ok[slot] = header_parses(
        slot_hdr[slot].vc,
        slot_hdr[slot].opcode,
        slot_hdr[slot].has_data,
        slot_hdr[slot].first_chunk,
        slot_hdr[slot].last_chunk
    );
    assign slot_len[slot] = txn_len(
        slot_hdr[slot].has_mask,
        slot_hdr[slot].has_data,
        slot_hdr[slot].first_chunk,
        slot_hdr[slot].last_chunk
    );
  end

  // slot indices come from a base, so no count ripples along the beat
  always_comb begin
    owner_t              owner;
    logic   [NUM_VC-1:0] seen;
    logic                is_new;
    index_t              index;
    logic                open;

    owner      = carry_r;
    seen       = '0;
    is_new     = 1'b0;
    hdr_take   = '0;
    info_nxt   = '0;
    slot_error = {PAY_SLOTS{CAUSE_NONE}};

    for (int unsigned slot = 0; slot < PAY_SLOTS; slot++) begin
      index = owner.base + INDEX_W'(slot);
      open  = (index < INDEX_W'(owner.len));
      unique case (slot_kind_in[slot])
        SLOT_HEADER: begin
          if (open) slot_error[slot] = CAUSE_HEADER_IN_TXN;
          else if (!slot_hdr_ok[slot]) slot_error[slot] = CAUSE_BAD_HEADER;
          else if (seen[slot_hdr[slot].vc]) slot_error[slot] = CAUSE_SECOND_HEADER;
          hdr_take[slot]          = !open && slot_hdr_ok[slot] && !seen[slot_hdr[slot].vc];
          seen[slot_hdr[slot].vc] = 1'b1;
          owner.vc                = slot_hdr[slot].vc;
          owner.nmask             = slot_hdr[slot].has_mask ? NMASK_W'(MASK_SLOTS) : '0;
          owner.first             = slot_hdr[slot].first_chunk;
          owner.len               = slot_len[slot];
          owner.base              = INDEX_W'(0) - INDEX_W'(slot);
          is_new                  = 1'b1;
        end
        SLOT_DATA: begin
          if (open) begin
            info_nxt[owner.vc][slot].valid = 1'b1;
            info_nxt[owner.vc][slot].is_new = is_new;
            info_nxt[owner.vc][slot].is_mask = (index <= INDEX_W'(owner.nmask));
            info_nxt[owner.vc][slot].chunk   = (index <= INDEX_W'(owner.nmask)) ?
                CHUNK_W'(index - INDEX_W'(1)) :
                owner.first + CHUNK_W'(index - INDEX_W'(1) - INDEX_W'(owner.nmask));
            info_nxt[owner.vc][slot].last = (index == INDEX_W'(owner.len) - INDEX_W'(1));
          end else begin
            slot_error[slot] = CAUSE_ORPHAN_DATA;
          end
        end
        SLOT_EMPTY: begin
          if (open) slot_error[slot] = CAUSE_EMPTY_IN_TXN;
        end
        default: slot_error[slot] = CAUSE_SLOT_KIND;
      endcase
    end

    // state for the next beat
    index          = owner.base + INDEX_W'(PAY_SLOTS);
    carry_nxt      = owner;
    carry_nxt.base = index;
    if (!(index < INDEX_W'(owner.len))) begin
      carry_nxt.len  = '0;
      carry_nxt.base = '0;
    end
  end

  // first broken slot
  always_comb begin
    beat_bad    = 1'b0;
    first_cause = CAUSE_NONE;
    first_slot  = '0;
    for (int slot = PAY_SLOTS - 1; slot >= 0; slot--) begin
      if (slot_error[slot] != CAUSE_NONE) begin
        beat_bad    = 1'b1;
        first_cause = slot_error[slot];
        first_slot  = SLOT_INDEX_W'(slot);
      end
    end
  end

  // at most one header per channel survives
  always_comb begin
    hdr_any = '0;
    hdr_sel = '0;
    for (int unsigned slot = 0; slot < PAY_SLOTS; slot++) begin
      if (hdr_take[slot]) begin
        hdr_any[slot_hdr[slot].vc] = 1'b1;
        hdr_sel[slot_hdr[slot].vc] = hdr_sel[slot_hdr[slot].vc] | slot_hdr[slot];
      end
    end
  end

  // credit check: what the peer holds of each pool must stay within this side's grant
  credit_vec_t                    grant_r;
  credit_vec_t                    held_r;
  logic        [ NUM_CREDITS-1:0] taken_r;
  logic        [ NUM_CREDITS-1:0] at_grant_r;
  logic        [ NUM_CREDITS-1:0] near_grant_r;
  logic        [ NUM_CREDITS-1:0] full;
  logic        [ NUM_CREDITS-1:0] credit_take;
  logic        [ NUM_CREDITS-1:0] credit_over;
  logic                           over_any;
  credit_e                        over_pool;
  logic        [SLOT_INDEX_W-1:0] over_slot;
  err_report_t                    credit_report_r;

  assign credit_take[CR_REQ_HDR]  = hdr_any[VC_REQ];
  assign credit_take[CR_REQ_DATA] = hdr_any[VC_REQ] && hdr_sel[VC_REQ].has_data;
  assign credit_take[CR_RSP_HDR]  = hdr_any[VC_RSP];
  assign credit_take[CR_RSP_DATA] = hdr_any[VC_RSP] && hdr_sel[VC_RSP].has_data;
  assign credit_over              = i_link_up ? (credit_take & full) : '0;
  assign over_any                 = |credit_over;

  always_comb begin
    over_pool = CR_RSP_DATA;
    for (int pool = NUM_CREDITS - 1; pool >= 0; pool--) begin
      if (credit_over[pool]) over_pool = credit_e'(pool);
    end
  end

  always_comb begin
    over_slot = '0;
    for (int slot = PAY_SLOTS - 1; slot >= 0; slot--) begin
      if (hdr_take[slot] && (slot_hdr[slot].vc == over_pool[1])) over_slot = SLOT_INDEX_W'(slot);
    end
  end

  // registered outputs
  logic                             beat_in;
  logic                             beat_ok;
  logic                             halt_r;
  logic                             second_r;
  logic           [     NUM_VC-1:0] hdr_valid_r;
  txn_hdr_t       [     NUM_VC-1:0] hdr_r;
  slot_info_vec_t [     NUM_VC-1:0] info_r;
  logic           [      PAY_W-1:0] slots_r;
  err_report_t                      error_r;
  credit_vec_t                      credit_cum_r;
  logic           [NUM_CREDITS-1:0] credit_pulse;

  // A broken beat delivers nothing, and nothing more is delivered until the link layer has
  // taken the link down, because the framing of every later slot is in doubt.
  assign beat_in = i_rx_valid && !i_link_reset && !halt_r;
  assign beat_ok = beat_in && !beat_bad && !over_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      carry_r       <= '0;
      halt_r        <= 1'b0;
      second_r      <= 1'b0;
      hdr_valid_r   <= '0;
      info_r        <= '0;
      error_r.valid <= 1'b0;
    end else begin
      if (beat_ok) carry_r <= carry_nxt;
      if (beat_in && (beat_bad || over_any)) halt_r <= 1'b1;
      if (i_rx_valid) second_r <= !second_r;
      hdr_valid_r   <= beat_ok ? hdr_any : '0;
      info_r        <= beat_ok ? info_nxt : '0;
      error_r.valid <= beat_in && beat_bad;
    end
  end

  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_hdr
    always_ff @(posedge i_clk) begin
      if (beat_ok && hdr_any[vc]) hdr_r[vc] <= hdr_sel[vc];
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_ok) slots_r <= i_rx.slots;
  end

  // report of the first broken slot, numbered within the flit
  always_ff @(posedge i_clk) begin
    if (beat_in && beat_bad) begin
      error_r.cause <= first_cause;
      error_r.slot  <= FLIT_SLOT_W'(first_slot) + (second_r ? FLIT_SLOT_W'(PAY_SLOTS + 1) :
          FLIT_SLOT_W'(1));
      error_r.data <= pay_slot(i_rx.slots, 32'(first_slot));
    end
  end

  // an excess header is a link protocol error, so its beat delivers nothing, like a broken one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) credit_report_r.valid <= 1'b0;
    else credit_report_r.valid <= beat_in && !beat_bad && over_any;
  end

  always_ff @(posedge i_clk) begin
    if (beat_in && !beat_bad && over_any) begin
      credit_report_r.cause <= ERR_CAUSE_W'(over_pool) + 1'b1;
      credit_report_r.slot  <= FLIT_SLOT_W'(over_slot) + (second_r ? FLIT_SLOT_W'(PAY_SLOTS + 1) :
          FLIT_SLOT_W'(1));
      credit_report_r.data <= hdr_sel[over_pool[1]];
    end
  end

  // grant of the link session, taken while the link is down
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) grant_r <= '0;
    else if (!i_link_up) grant_r <= i_grant;
  end

  // The count of the last beat's headers joins the held count a cycle late, so both
  // outcomes of that beat are compared in advance to keep the decode off the adder. Nothing
  // is held while the link is down.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      held_r       <= '0;
      taken_r      <= '0;
      at_grant_r   <= '0;
      near_grant_r <= '0;
    end else begin
      for (int unsigned pool = 0; pool < NUM_CREDITS; pool++) begin
        logic [CREDIT_W-1:0] held_nxt;
        held_nxt = held_r[pool] + CREDIT_W'(taken_r[pool]) - CREDIT_W'(credit_pulse[pool]);
        if (!i_link_up) held_nxt = '0;
        held_r[pool]       <= held_nxt;
        at_grant_r[pool]   <= (held_nxt >= grant_r[pool]);
        near_grant_r[pool] <= ({1'b0, held_nxt} + 1'b1 >= {1'b0, grant_r[pool]});
      end
      taken_r <= beat_ok ? credit_take : '0;
    end
  end

  assign full                      = (taken_r & near_grant_r) | (~taken_r & at_grant_r);

  assign o_credit_overflow         = credit_report_r.valid;
  assign o_credit_report           = credit_report_r;

  // credit returns
  assign credit_pulse[CR_REQ_HDR]  = i_credit_req_hdr;
  assign credit_pulse[CR_REQ_DATA] = i_credit_req_data;
  assign credit_pulse[CR_RSP_HDR]  = i_credit_rsp_hdr;
  assign credit_pulse[CR_RSP_DATA] = i_credit_rsp_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      credit_cum_r <= '0;
    end else begin
      for (int unsigned pool = 0; pool < NUM_CREDITS; pool++) begin
        credit_cum_r[pool] <= credit_cum_r[pool] + CREDIT_W'(credit_pulse[pool]);
      end
    end
  end

  assign o_req_hdr_valid = hdr_valid_r[VC_REQ];
  assign o_req_hdr       = hdr_r[VC_REQ];
  assign o_req_info      = info_r[VC_REQ];
  assign o_rsp_hdr_valid = hdr_valid_r[VC_RSP];
  assign o_rsp_hdr       = hdr_r[VC_RSP];
  assign o_rsp_info      = info_r[VC_RSP];
  assign o_slots         = slots_r;
  assign o_credit_cum    = credit_cum_r;
  assign o_error         = error_r;

`ifndef SYNTHESIS
  logic [PAY_SLOTS-1:0] both_channels;
  for (genvar slot = 0; slot < PAY_SLOTS; slot++) begin : g_check
    assign both_channels[slot] = info_r[VC_REQ][slot].valid && info_r[VC_RSP][slot].valid;
  end

  a_one_channel_per_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) both_channels == '0);
  a_carry_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      carry_r.base < INDEX_W'(carry_r.len) || (carry_r.len == '0 && carry_r.base == '0));
  a_info_needs_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      beat_ok
  ) |-> info_r == '0 && hdr_valid_r == '0);
  a_error_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) error_r.valid |-> halt_r);
  for (genvar pool = 0; pool < NUM_CREDITS; pool++) begin : g_credit
    a_held_within_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_link_up |-> held_r[pool] + CREDIT_W'(taken_r[pool]) <= grant_r[pool]);
    a_release_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        credit_pulse[pool] && i_link_up && !i_link_reset |->
        held_r[pool] + CREDIT_W'(taken_r[pool]) != '0);
  end
  a_error_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      error_r.valid |-> error_r.cause != CAUSE_NONE && error_r.cause != CAUSE_LINK_HEADER);
`endif

endmodule
