module acg_ibc_route
  import acg_pkg::*;
  import acg_ibc_pkg::*;
#(
    parameter int unsigned WORDS = 2
) (
    input  logic                                                         i_clk,
    input  logic                                                         i_rst_n,
    input  slot_info_vec_t                                               i_req_info,
    input  logic           [PAY_W-1:0]                                   i_slots,
    output logic           [      1:0][      WORDS-1:0][WORD_GROUPS-1:0] o_lanes,
    output logic           [      1:0][WORD_GROUPS-1:0][     SLOT_W-1:0] o_data,
    output logic           [      1:0][      WORDS-1:0]                  o_mask_hit,
    output logic           [      1:0][      WORDS-1:0][     SLOT_W-1:0] o_mask,
    output logic           [      1:0]                                   o_last
);

  localparam int unsigned LANE_W = $clog2(WORD_GROUPS);

  slot_info_vec_t req_info_r;
  logic [PAY_SLOTS-1:0][SLOT_W-1:0] slots_r;
  logic [1:0][LANE_W-1:0] lane_offset;

  // The unpacker's slot routing reaches every assembly lane and both staging banks, so it is
  // registered here first.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) req_info_r <= '0;
    else req_info_r <= i_req_info;
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned slot = 0; slot < PAY_SLOTS; slot++) begin
      if (i_req_info[slot].valid) slots_r[slot] <= i_slots[slot*SLOT_W+:SLOT_W];
    end
  end

  // slot routing
  // The data slots of one txn carry consecutive chunks, so a single rotation by the txn's chunk
  // to slot offset puts each of them on its lane, and every word shares the rotated beat.
  always_comb begin
    o_lanes     = '0;
    o_data      = '0;
    o_mask_hit  = '0;
    o_mask      = '0;
    o_last      = '0;
    lane_offset = '0;
    for (int unsigned txn = 0; txn < 2; txn++) begin
      logic [WORD_GROUPS-1:0][SLOT_W-1:0] lanes;
      logic [WORD_GROUPS-1:0][SLOT_W-1:0] turned;
      for (int unsigned slot = 0; slot < PAY_SLOTS; slot++) begin
        slot_info_t info;
        logic [SLOT_W-1:0] payload;
        logic mine;
        info    = req_info_r[slot];
        payload = slots_r[slot];
        mine    = info.valid && (info.is_new == 1'(txn));
        o_last[txn] |= mine && info.last;
        if (mine && !info.is_mask) lane_offset[txn] |= LANE_W'(info.chunk) - LANE_W'(slot);
        for (int unsigned word = 0; word < WORDS; word++) begin
          logic hit;
          hit = mine && info.is_mask && (info.chunk[0] == 1'(word));
          o_mask_hit[txn][word] |= hit;
          o_mask[txn][word] |= payload & {SLOT_W{hit}};
          for (int unsigned lane = 0; lane < WORD_GROUPS; lane++) begin
            hit = mine && !info.is_mask && (info.chunk == CHUNK_W'(word * WORD_GROUPS + lane));
            o_lanes[txn][word][lane] |= hit;
          end
        end
      end

      lanes = '0;
      for (int unsigned slot = 0; slot < PAY_SLOTS; slot++) lanes[slot] = slots_r[slot];
      for (int unsigned step = 0; step < LANE_W; step++) begin
        for (int unsigned lane = 0; lane < WORD_GROUPS; lane++) begin
          turned[(lane+(1<<step))%WORD_GROUPS] = lanes[lane];
        end
        if (lane_offset[txn][step]) lanes = turned;
      end
      o_data[txn] = lanes;
    end
  end

`ifndef SYNTHESIS
  for (genvar txn = 0; txn < 2; txn++) begin : g_route_check
    for (genvar slot = 0; slot < PAY_SLOTS; slot++) begin : g_slot
      a_lane_of_slot :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          req_info_r[slot].valid && (req_info_r[slot].is_new == 1'(txn)) &&
          !req_info_r[slot].is_mask |->
          LANE_W'(slot) + lane_offset[txn] == LANE_W'(req_info_r[slot].chunk));
    end
  end
`endif

endmodule
