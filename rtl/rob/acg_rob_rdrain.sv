module acg_rob_rdrain
  import acg_pkg::*;
  import acg_rob_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 3,
    localparam int unsigned ID_W = AXI_ID_MAX_W,
    localparam int unsigned WORDS = WORDS_PER_GRANULE,
    localparam int unsigned WORD_LANES = LANES_PER_WORD,
    localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1),
    localparam int unsigned OUT_PTR_W = $clog2(OUT_DEPTH)
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_alloc_valid,
    input  logic   [        TAG_W-1:0]             i_alloc_tag,
    input  piece_t                                 i_alloc_piece,
    input  logic                                   i_ready_valid,
    input  logic   [        TAG_W-1:0]             i_ready_tag,
    output logic                                   o_pick,
    output logic                                   o_retire_valid,
    output logic   [         ID_W-1:0]             o_retire_id,
    output logic   [        TAG_W-1:0]             o_retire_tag,
    input  logic   [   AXI_RESP_W-1:0]             i_lookup_resp,
    input  logic                                   i_lookup_done,
    input  logic                                   i_banks_idle,
    output logic   [ROB_GRANULE_W-1:0]             o_word_granule,
    input  logic   [        WORDS-1:0]             i_word_valid,
    input  logic   [        WORDS-1:0]             i_bank_busy,
    output logic   [        WORDS-1:0]             o_read_valid,
    output logic   [ROB_GRANULE_W-1:0]             o_read_granule,
    input  logic   [        WORDS-1:0][BEAT_W-1:0] i_rdata,
    output logic                                   o_release_valid,
    output logic   [        TAG_W-1:0]             o_release_tag,
    output logic   [        GEN_W-1:0]             o_release_gen,
    output logic                                   o_release_granule,
    output logic   [ROB_GRANULE_W-1:0]             o_release_granule_idx,
    input  logic                                   i_release_ready,
    output logic                                   o_s_rvalid,
    output logic   [         ID_W-1:0]             o_s_rid,
    output logic   [   AXI_DATA_W-1:0]             o_s_rdata,
    output logic   [   AXI_RESP_W-1:0]             o_s_rresp,
    output logic                                   o_s_rlast,
    input  logic                                   i_s_rready
);

  typedef struct packed {
    logic [ID_W-1:0]       id;
    logic [AXI_RESP_W-1:0] resp;
    logic                  last;
    logic [BEAT_W-1:0]     data;
  } r_beat_t;

  piece_t piece_rdata;
  logic fetch_valid_r;
  logic fetch_first_r;
  logic [TAG_W-1:0] fetch_tag_r;
  piece_t fetch_piece_r;
  piece_t fetch_piece;

  logic beat_valid_r;
  logic [TAG_W-1:0] beat_tag_r;
  logic [ID_W-1:0] beat_id_r;
  logic beat_has_granule_r;
  logic [ROB_GRANULE_W-1:0] beat_granule_r;
  logic [BLOCK_OFS_W-1:0] beat_addr_r;
  logic [AXI_SIZE_W-1:0] beat_size_r;
  logic [BEATS_W-1:0] beat_left_r;
  logic beat_last_piece_r;
  logic [GEN_W-1:0] beat_gen_r;
  logic beat_local_err_r;
  logic [AXI_RESP_W-1:0] beat_local_resp_r;

  logic cur_valid;
  logic [TAG_W-1:0] cur_tag;
  logic [ID_W-1:0] cur_id;
  logic cur_has_granule;
  logic [ROB_GRANULE_W-1:0] cur_granule;
  logic [BLOCK_OFS_W-1:0] cur_addr;
  logic [AXI_SIZE_W-1:0] cur_size;
  logic [BEATS_W-1:0] cur_left;
  logic cur_last_piece;
  logic [GEN_W-1:0] cur_gen;
  logic cur_local_err;
  logic [AXI_RESP_W-1:0] cur_local_resp;
  logic [AXI_RESP_W-1:0] cur_resp;
  logic cur_word;
  logic cur_final;
  logic cur_zero;
  logic cur_missing;
  logic [BLOCK_OFS_W-1:0] cur_step;
  logic [WORD_LANES-1:0] cur_lanes;
  logic [2:0] span;
  logic out_room;
  logic issue;
  logic fetch_leave;

  logic out_valid_r;
  logic out_word_r;
  logic out_zero_r;
  logic [WORD_LANES-1:0] out_lanes_r;
  logic [ID_W-1:0] out_id_r;
  logic [AXI_RESP_W-1:0] out_resp_r;
  logic out_last_r;
  r_beat_t out_beat;
  r_beat_t out_queue_r[OUT_DEPTH];
  logic [OUT_PTR_W-1:0] out_rd_ptr_r;
  logic [OUT_PTR_W-1:0] out_wr_ptr_r;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_pop;
  r_beat_t r_head;

  // piece fields
  acg_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(PIECE_W)
  ) u_piece (
      .i_clk  (i_clk),
      .i_ren  (o_pick),
      .i_raddr(i_ready_tag),
      .o_rdata(piece_rdata),
      .i_wen  (i_alloc_valid),
      .i_waddr(i_alloc_tag),
      .i_wdata(i_alloc_piece)
  );

  assign fetch_piece    = fetch_first_r ? piece_rdata : fetch_piece_r;
  assign o_pick         = i_ready_valid && (!fetch_valid_r || fetch_leave);
  assign o_retire_valid = fetch_valid_r && fetch_first_r;
  assign o_retire_id    = piece_rdata.id;
  assign o_retire_tag   = fetch_tag_r;

  // beat in progress, or beat 0 of the fetched piece
  always_comb begin
    cur_valid = beat_valid_r || fetch_valid_r;
    if (beat_valid_r) begin
      cur_tag         = beat_tag_r;
      cur_id          = beat_id_r;
      cur_has_granule = beat_has_granule_r;
      cur_granule     = beat_granule_r;
      cur_addr        = beat_addr_r;
      cur_size        = beat_size_r;
      cur_left        = beat_left_r;
      cur_last_piece  = beat_last_piece_r;
      cur_gen         = beat_gen_r;
      cur_local_err   = beat_local_err_r;
      cur_local_resp  = beat_local_resp_r;
    end else begin
      cur_tag         = fetch_tag_r;
      cur_id          = fetch_piece.id;
      cur_has_granule = fetch_piece.has_granule;
      cur_granule     = fetch_piece.granule;
      cur_addr        = fetch_piece.start;
      cur_size        = fetch_piece.size;
      cur_left        = fetch_piece.beats;
      cur_last_piece  = fetch_piece.last_piece;
      cur_gen         = fetch_piece.gen;
      cur_local_err   = fetch_piece.local_err;
      cur_local_resp  = fetch_piece.local_resp;
    end
  end

  assign o_word_granule = cur_granule;
  assign cur_word       = cur_addr[BLOCK_OFS_W-1];
  assign cur_final      = (cur_left == BEATS_W'(1));
  assign cur_resp       = cur_local_err ? cur_local_resp : i_lookup_resp;
  assign cur_zero       = cur_resp[1] || !cur_has_granule;

  // a finished response that never wrote this word will not write it later
  assign cur_missing    = !cur_zero && i_lookup_done && !i_word_valid[cur_word] && i_banks_idle;
  assign cur_step       = BLOCK_OFS_W'(1) << cur_size;

  // active lanes of a narrow beat
  always_comb begin
    case (cur_size)
      3'd7: span = 3'b111;
      3'd6: span = 3'b011;
      3'd5: span = 3'b001;
      default: span = 3'b000;
    endcase
    for (int unsigned lane = 0; lane < WORD_LANES; lane++) begin
      cur_lanes[lane] = ((3'(lane) ^ cur_addr[6:4]) & ~span) == 3'b000;
    end
  end

  assign out_room = (32'(out_count) + 32'(out_valid_r)) < OUT_DEPTH;
  assign issue = cur_valid && out_room && (!cur_final || i_release_ready) &&
      (cur_zero || cur_missing || (i_word_valid[cur_word] && !i_bank_busy[cur_word]));
  assign fetch_leave = fetch_valid_r && !beat_valid_r && issue;

  always_comb begin
    o_read_valid           = '0;
    o_read_valid[cur_word] = issue && !cur_zero && !cur_missing;
  end
  assign o_read_granule        = cur_granule;

  assign o_release_valid       = issue && cur_final;
  assign o_release_tag         = cur_tag;
  assign o_release_gen         = cur_gen;
  assign o_release_granule     = cur_has_granule;
  assign o_release_granule_idx = cur_granule;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
      fetch_first_r <= 1'b0;
      beat_valid_r  <= 1'b0;
      out_valid_r   <= 1'b0;
    end else begin
      if (o_pick) begin
        fetch_valid_r <= 1'b1;
        fetch_first_r <= 1'b1;
      end else begin
        fetch_first_r <= 1'b0;
        if (fetch_leave) fetch_valid_r <= 1'b0;
      end
      if (issue) beat_valid_r <= !cur_final;
      out_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_pick) fetch_tag_r <= i_ready_tag;
    if (fetch_first_r) fetch_piece_r <= piece_rdata;
    if (issue && !cur_final) begin
      beat_tag_r         <= cur_tag;
      beat_id_r          <= cur_id;
      beat_has_granule_r <= cur_has_granule;
      beat_granule_r     <= cur_granule;
      beat_addr_r        <= cur_addr + cur_step;
      beat_size_r        <= cur_size;
      beat_left_r        <= cur_left - 1'b1;
      beat_last_piece_r  <= cur_last_piece;
      beat_gen_r         <= cur_gen;
      beat_local_err_r   <= cur_local_err;
      beat_local_resp_r  <= cur_local_resp;
    end
    if (issue) begin
      out_word_r  <= cur_word;
      out_zero_r  <= cur_zero || cur_missing;
      out_lanes_r <= cur_lanes;
      out_id_r    <= cur_id;
      out_resp_r  <= cur_missing ? RESP_SLVERR : cur_resp;
      out_last_r  <= cur_final && cur_last_piece;
    end
  end

  // read data to the R queue
  always_comb begin
    out_beat.id   = out_id_r;
    out_beat.resp = out_resp_r;
    out_beat.last = out_last_r;
    out_beat.data = '0;
    if (!out_zero_r) begin
      for (int unsigned lane = 0; lane < WORD_LANES; lane++) begin
        if (out_lanes_r[lane]) begin
          out_beat.data[SLOT_W*lane+:SLOT_W] = i_rdata[out_word_r][SLOT_W*lane+:SLOT_W];
        end
      end
    end
  end

  // r queue
  function automatic logic [OUT_PTR_W-1:0] out_next(input logic [OUT_PTR_W-1:0] ptr);
    return (ptr == OUT_PTR_W'(OUT_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign out_pop    = o_s_rvalid && i_s_rready;
  assign o_s_rvalid = (out_count != '0);
  assign r_head     = out_queue_r[out_rd_ptr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_rd_ptr_r <= '0;
      out_wr_ptr_r <= '0;
      out_count    <= '0;
    end else begin
      if (out_pop) out_rd_ptr_r <= out_next(out_rd_ptr_r);
      if (out_valid_r) out_wr_ptr_r <= out_next(out_wr_ptr_r);
      out_count <= out_count + OUT_COUNT_W'(out_valid_r) - OUT_COUNT_W'(out_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_valid_r) out_queue_r[out_wr_ptr_r] <= out_beat;
  end

  assign o_s_rid   = r_head.id;
  assign o_s_rdata = r_head.data;
  assign o_s_rresp = r_head.resp;
  assign o_s_rlast = r_head.last;

`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r |-> (32'(out_count) - 32'(out_pop)) < OUT_DEPTH);
  a_piece_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_valid_r && !beat_valid_r |-> fetch_piece.beats != '0);
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_rvalid && !i_s_rready |=> o_s_rvalid && $stable(
      {o_s_rid, o_s_rdata, o_s_rresp, o_s_rlast}
  ));
`endif

endmodule
