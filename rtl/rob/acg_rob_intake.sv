module acg_rob_intake
  import acg_pkg::*;
  import acg_rob_pkg::*;
#(
    localparam int unsigned WORD_LANES = LANES_PER_WORD,
    localparam int unsigned WORDS = WORDS_PER_GRANULE,
    localparam int unsigned SOURCES = 2
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_link_reset,
    input  logic                                            i_alloc_valid,
    input  logic           [        TAG_W-1:0]              i_alloc_tag,
    input  logic           [ AXI_ID_MAX_W-1:0]              i_alloc_id,
    input  logic                                            i_alloc_has_granule,
    input  logic           [ROB_GRANULE_W-1:0]              i_alloc_granule,
    input  logic           [       NODE_W-1:0]              i_alloc_dst,
    input  logic                                            i_alloc_write,
    input  logic                                            i_alloc_on_r,
    input  logic           [        GEN_W-1:0]              i_alloc_gen,
    input  logic                                            i_rsp_hdr_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  txn_hdr_t                                        i_rsp_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  slot_info_vec_t                                  i_rsp_info,
    input  logic           [        PAY_W-1:0]              i_slots,
    output logic                                            o_claim_valid,
    output logic           [        TAG_W-1:0]              o_claim_tag,
    output logic           [ AXI_ID_MAX_W-1:0]              o_claim_id,
    output logic           [       NODE_W-1:0]              o_claim_dst,
    output logic                                            o_claim_write,
    output logic                                            o_claim_on_r,
    output logic           [        GEN_W-1:0]              o_claim_gen,
    output logic           [        GEN_W-1:0]              o_claim_tag_gen,
    output logic                                            o_claim_complete,
    output logic           [   AXI_RESP_W-1:0]              o_claim_resp,
    input  logic                                            i_claim_accept,
    output logic                                            o_data_end_valid,
    output logic           [        TAG_W-1:0]              o_data_end_tag,
    output logic           [        WORDS-1:0][SOURCES-1:0] o_write_valid,
    output word_write_t    [        WORDS-1:0][SOURCES-1:0] o_write,
    output logic           [        WORDS-1:0]              o_write_intent,
    output logic                                            o_hdr_credit,
    output logic                                            o_data_credit,
    output logic                                            o_late
);

  localparam int unsigned SRC_OPEN = 0;
  localparam int unsigned SRC_NEW = 1;

  // one beat split into the open response and the one whose header is in it
  typedef struct packed {
    logic [WORD_LANES-1:0] hit;
    logic [WORD_LANES-1:0] word;
    logic [WORDS-1:0]      present;
    logic [WORDS-1:0]      ends;
    logic                  last;
  } beat_part_t;

  beat_part_t [SOURCES-1:0] part_in;
  logic [SOURCES-1:0] any_in;
  logic [SOURCES-1:0][2:0] rotate;

  logic hdr_valid_r;
  logic [TAG_W-1:0] hdr_tag_r;
  logic [GEN_W-1:0] hdr_gen_r;
  logic [AXI_RESP_W-1:0] hdr_resp_r;
  logic hdr_has_data_r;
  beat_part_t [SOURCES-1:0] part_r;
  logic [PAY_W-1:0] slots_r;
  logic [SOURCES-1:0][2:0] rotate_r;
  logic [SOURCES-1:0][BEAT_W-1:0] lanes;

  logic open_valid_r;
  logic open_accepted_r;
  logic open_keep_r;
  logic [TAG_W-1:0] open_tag_r;
  logic [ROB_GRANULE_W-1:0] open_granule_r;
  logic merge_word_r;
  logic [WORD_LANES-1:0] merge_mask_r;
  logic [BEAT_W-1:0] merge_data_r;

  // claim lookup
  typedef struct packed {
    logic [GEN_W-1:0]         gen;
    logic [NODE_W-1:0]        dst;
    logic                     write;
    logic                     on_r;
    logic [AXI_ID_MAX_W-1:0]  id;
    logic                     has_granule;
    logic [ROB_GRANULE_W-1:0] granule;
  } lookup_t;

  lookup_t lookup_rdata;
  lookup_t lookup_wdata;
  lookup_t lookup;
  logic lookup_fresh_r;
  lookup_t lookup_fresh_data_r;
  logic new_has_granule;
  logic [ROB_GRANULE_W-1:0] new_granule;
  logic new_keep;
  logic [BEAT_W-1:0] open_merged;
  logic [WORD_LANES-1:0] open_merged_mask;
  logic open_continues;
  logic new_continues;
  logic merge_load;
  logic merge_word_nxt;
  logic [WORD_LANES-1:0] merge_mask_nxt;
  logic [BEAT_W-1:0] merge_data_nxt;
  logic beat_valid;

  // lane of a data slot is its position plus a rotation shared by the whole response
  always_comb begin
    part_in = '0;
    any_in  = '0;
    rotate  = '0;
    for (int unsigned slot = 0; slot < PAY_SLOTS; slot++) begin
      for (int unsigned source = 0; source < SOURCES; source++) begin
        if (i_rsp_info[slot].valid && !i_rsp_info[slot].is_mask &&
            (i_rsp_info[slot].is_new == (source == SRC_NEW))) begin
          any_in[source] = 1'b1;
          rotate[source] = rotate[source] | (i_rsp_info[slot].chunk[2:0] - 3'(slot));
          part_in[source].hit[i_rsp_info[slot].chunk[2:0]] = 1'b1;
          part_in[source].word[i_rsp_info[slot].chunk[2:0]] = i_rsp_info[slot].chunk[3];
          part_in[source].present[i_rsp_info[slot].chunk[3]] = 1'b1;
          if (i_rsp_info[slot].chunk[2:0] == 3'd7 || i_rsp_info[slot].last) begin
            part_in[source].ends[i_rsp_info[slot].chunk[3]] = 1'b1;
          end
          if (i_rsp_info[slot].last) part_in[source].last = 1'b1;
        end
      end
    end
  end

  // chunk rotator, after the slot register so that the beat is held once
  always_comb begin
    for (int unsigned source = 0; source < SOURCES; source++) begin
      lanes[source] = {{SLOT_W{1'b0}}, slots_r};
      for (int unsigned step = 0; step < 3; step++) begin
        if (rotate_r[source][step]) begin
          lanes[source] = (lanes[source] << (SLOT_W << step)) |
              (lanes[source] >> (BEAT_W - (SLOT_W << step)));
        end
      end
    end
  end

  assign beat_valid = !i_link_reset && (i_rsp_hdr_valid || (any_in != '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_valid_r <= 1'b0;
    end else begin
      hdr_valid_r <= i_rsp_hdr_valid && !i_link_reset;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rsp_hdr_valid) begin
      hdr_tag_r      <= i_rsp_hdr.tag;
      hdr_gen_r      <= i_rsp_hdr.gen;
      hdr_resp_r     <= i_rsp_hdr.resp;
      hdr_has_data_r <= i_rsp_hdr.has_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_r <= '0;
    end else begin
      part_r <= beat_valid ? part_in : '0;
    end
  end

  // data slots load only when they arrive
  always_ff @(posedge i_clk) begin
    if (any_in != '0) slots_r <= i_slots;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      if (any_in[source]) rotate_r[source] <= rotate[source];
    end
  end

  assign lookup_wdata = '{
          gen: i_alloc_gen,
          dst: i_alloc_dst,
          write: i_alloc_write,
          on_r: i_alloc_on_r,
          id: i_alloc_id,
          has_granule: i_alloc_has_granule,
          granule: i_alloc_granule
      };

  acg_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH($bits(lookup_t))
  ) u_lookup (
      .i_clk  (i_clk),
      .i_ren  (i_rsp_hdr_valid),
      .i_raddr(i_rsp_hdr.tag),
      .o_rdata(lookup_rdata),
      .i_wen  (i_alloc_valid),
      .i_waddr(i_alloc_tag),
      .i_wdata(lookup_wdata)
  );

  // a header that meets the allocation of its tag reads the new fields
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lookup_fresh_r <= 1'b0;
    else if (i_rsp_hdr_valid) lookup_fresh_r <= i_alloc_valid && (i_alloc_tag == i_rsp_hdr.tag);
  end

  always_ff @(posedge i_clk) begin
    if (i_rsp_hdr_valid && i_alloc_valid) lookup_fresh_data_r <= lookup_wdata;
  end

  assign lookup = lookup_fresh_r ? lookup_fresh_data_r : lookup_rdata;
  assign o_claim_id = lookup.id;
  assign o_claim_dst = lookup.dst;
  assign o_claim_write = lookup.write;
  assign o_claim_on_r = lookup.on_r;
  assign o_claim_tag_gen = lookup.gen;
  assign new_has_granule = lookup.has_granule;
  assign new_granule = lookup.granule;

  // claim
  assign o_claim_valid = hdr_valid_r && !i_link_reset;
  assign o_claim_tag = hdr_tag_r;
  assign o_claim_gen = hdr_gen_r;
  assign o_claim_resp = hdr_resp_r;
  assign o_claim_complete = !hdr_has_data_r || part_r[SRC_NEW].last;
  assign new_keep = i_claim_accept && new_has_granule;

  assign o_data_end_valid = open_valid_r && open_accepted_r && part_r[SRC_OPEN].last &&
      !i_link_reset;
  assign o_data_end_tag = open_tag_r;

  // credits return with the header. the granule was reserved at allocation, and a return at
  // the r drain would wait on axi order behind responses that need the credit
  assign o_hdr_credit = o_claim_valid;
  assign o_data_credit = o_claim_valid && hdr_has_data_r;
  assign o_late = o_claim_valid && !i_claim_accept;

  // merge held partial word
  always_comb begin
    open_merged      = lanes[SRC_OPEN];
    open_merged_mask = '0;
    for (int unsigned lane = 0; lane < WORD_LANES; lane++) begin
      if (part_r[SRC_OPEN].hit[lane] && (part_r[SRC_OPEN].word[lane] == merge_word_r)) begin
        open_merged_mask[lane] = 1'b1;
      end else if (merge_mask_r[lane]) begin
        open_merged[SLOT_W*lane+:SLOT_W] = merge_data_r[SLOT_W*lane+:SLOT_W];
        open_merged_mask[lane]           = 1'b1;
      end
    end
  end

  // word writes
  always_comb begin
    o_write_valid  = '0;
    o_write_intent = '0;
    for (int unsigned word = 0; word < WORDS; word++) begin
      o_write[word][SRC_OPEN].granule = open_granule_r;
      o_write[word][SRC_NEW].granule  = new_granule;
      o_write[word][SRC_NEW].data     = lanes[SRC_NEW];
      for (int unsigned lane = 0; lane < WORD_LANES; lane++) begin
        o_write[word][SRC_NEW].mask[lane] = part_r[SRC_NEW].hit[lane] &&
            (part_r[SRC_NEW].word[lane] == 1'(word));
      end
      if (merge_word_r == 1'(word)) begin
        o_write[word][SRC_OPEN].data = open_merged;
        o_write[word][SRC_OPEN].mask = open_merged_mask;
      end else begin
        o_write[word][SRC_OPEN].data = lanes[SRC_OPEN];
        for (int unsigned lane = 0; lane < WORD_LANES; lane++) begin
          o_write[word][SRC_OPEN].mask[lane] = part_r[SRC_OPEN].hit[lane] &&
              (part_r[SRC_OPEN].word[lane] == 1'(word));
        end
      end
      o_write_intent[word] = !i_link_reset &&
          ((open_valid_r && open_keep_r && part_r[SRC_OPEN].ends[word]) ||
           (hdr_valid_r && hdr_has_data_r && part_r[SRC_NEW].ends[word]));
      o_write_valid[word][SRC_OPEN] = !i_link_reset && open_valid_r && open_keep_r &&
          part_r[SRC_OPEN].ends[word];
      o_write_valid[word][SRC_NEW] = o_claim_valid && new_keep && part_r[SRC_NEW].ends[word];
    end
  end

  // open response state
  assign open_continues = open_valid_r && !part_r[SRC_OPEN].last;
  assign new_continues  = o_claim_valid && hdr_has_data_r && !part_r[SRC_NEW].last;

  always_comb begin
    merge_load     = 1'b0;
    merge_word_nxt = merge_word_r;
    merge_mask_nxt = merge_mask_r;
    merge_data_nxt = open_merged;
    if (new_continues) begin
      merge_load     = 1'b1;
      merge_data_nxt = lanes[SRC_NEW];
      merge_mask_nxt = '0;
      merge_word_nxt = 1'b0;
      for (int unsigned word = 0; word < WORDS; word++) begin
        if (part_r[SRC_NEW].present[word] && !part_r[SRC_NEW].ends[word]) begin
          merge_word_nxt = 1'(word);
          for (int unsigned lane = 0; lane < WORD_LANES; lane++) begin
            merge_mask_nxt[lane] = part_r[SRC_NEW].hit[lane] &&
                (part_r[SRC_NEW].word[lane] == 1'(word));
          end
        end
      end
    end else if (open_continues && (part_r[SRC_OPEN].present != '0)) begin
      merge_load     = 1'b1;
      merge_mask_nxt = '0;
      for (int unsigned word = 0; word < WORDS; word++) begin
        if (part_r[SRC_OPEN].present[word] && !part_r[SRC_OPEN].ends[word]) begin
          merge_word_nxt = 1'(word);
          if (merge_word_r == 1'(word)) begin
            merge_mask_nxt = open_merged_mask;
          end else begin
            merge_data_nxt = lanes[SRC_OPEN];
            for (int unsigned lane = 0; lane < WORD_LANES; lane++) begin
              merge_mask_nxt[lane] = part_r[SRC_OPEN].hit[lane] &&
                  (part_r[SRC_OPEN].word[lane] == 1'(word));
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_valid_r <= 1'b0;
      merge_mask_r <= '0;
      merge_word_r <= 1'b0;
    end else if (i_link_reset) begin
      open_valid_r <= 1'b0;
      merge_mask_r <= '0;
    end else begin
      if (new_continues) open_valid_r <= 1'b1;
      else if (open_valid_r && part_r[SRC_OPEN].last) open_valid_r <= 1'b0;
      if (merge_load) begin
        merge_mask_r <= merge_mask_nxt;
        merge_word_r <= merge_word_nxt;
      end else if (open_valid_r && part_r[SRC_OPEN].last) begin
        merge_mask_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_continues) begin
      open_accepted_r <= i_claim_accept;
      open_keep_r     <= new_keep;
      open_tag_r      <= hdr_tag_r;
      open_granule_r  <= new_granule;
    end
    if (merge_load && (merge_mask_nxt != '0)) merge_data_r <= merge_data_nxt;
  end

`ifndef SYNTHESIS
  logic rotate_mismatch;

  always_comb begin
    rotate_mismatch = 1'b0;
    for (int unsigned slot = 0; slot < PAY_SLOTS; slot++) begin
      for (int unsigned source = 0; source < SOURCES; source++) begin
        if (i_rsp_info[slot].valid && !i_rsp_info[slot].is_mask &&
            (i_rsp_info[slot].is_new == (source == SRC_NEW)) &&
            ((i_rsp_info[slot].chunk[2:0] - 3'(slot)) != rotate[source])) begin
          rotate_mismatch = 1'b1;
        end
      end
    end
  end

  a_contiguous_chunks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rotate_mismatch);
  a_header_after_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hdr_valid_r && open_valid_r && !i_link_reset |-> part_r[SRC_OPEN].last);
  a_open_data_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (part_r[SRC_OPEN].present != '0) && !i_link_reset |-> open_valid_r);
  a_new_data_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (part_r[SRC_NEW].present != '0) |-> hdr_valid_r && hdr_has_data_r);
`endif

endmodule
