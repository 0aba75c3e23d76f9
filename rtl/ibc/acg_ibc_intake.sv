module acg_ibc_intake
  import acg_pkg::*;
  import acg_ibc_pkg::*;
#(
    parameter int unsigned WORDS = 2
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_req_hdr_valid,
    input  txn_hdr_t                             i_req_hdr,
    input  slot_info_vec_t                       i_req_info,
    input  logic           [          PAY_W-1:0] i_slots,
    input  logic           [         NODE_W-1:0] i_node_id,
    input  logic           [        EPOCH_W-1:0] i_epoch,
    input  logic                                 i_link_reset,
    output logic                                 o_enq_valid,
    output logic           [          SRC_W-1:0] o_enq_src,
    output logic           [      IBC_HDR_W-1:0] o_enq_entry,
    output logic           [  IBC_GRANULE_W-1:0] o_enq_granule,
    output logic                                 o_open_valid_nxt,
    output logic           [      IBC_HDR_W-1:0] o_open_entry_nxt,
    output logic           [IBC_HDR_ENTRIES-1:0] o_aborted,
    input  logic                                 i_hdr_ren,
    input  logic           [      IBC_HDR_W-1:0] i_hdr_raddr,
    output entry_t                               o_hdr_rdata,
    input  logic                                 i_hdr_release,
    input  logic           [      IBC_HDR_W-1:0] i_hdr_release_idx,
    input  logic                                 i_gran_release,
    input  logic           [  IBC_GRANULE_W-1:0] i_gran_release_idx,
    output logic           [          WORDS-1:0] o_push_first,
    output stage_t         [          WORDS-1:0] o_first,
    output logic           [          WORDS-1:0] o_push_second,
    output stage_t         [          WORDS-1:0] o_second,
    output logic           [        IBC_HDR_W:0] o_hdr_used,
    output logic           [    IBC_GRANULE_W:0] o_gran_used,
    output logic                                 o_enq_has_data,
    output logic                                 o_staged
);

  // per txn (0 = open one, 1 = new one), per word
  logic [1:0][WORDS-1:0][WORD_GROUPS-1:0] beat_lanes;
  logic [1:0][WORD_GROUPS-1:0][SLOT_W-1:0] beat_data;
  logic [1:0][WORDS-1:0] beat_mask_hit;
  logic [1:0][WORDS-1:0][SLOT_W-1:0] beat_mask;
  logic [1:0] beat_last;

  // The slot routing and the header side are laid out apart, because together they pass the
  // size of one layout run.
  acg_ibc_route #(
      .WORDS(WORDS)
  ) u_route (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_req_info(i_req_info),
      .i_slots   (i_slots),
      .o_lanes   (beat_lanes),
      .o_data    (beat_data),
      .o_mask_hit(beat_mask_hit),
      .o_mask    (beat_mask),
      .o_last    (beat_last)
  );

  acg_ibc_accept #(
      .WORDS(WORDS)
  ) u_accept (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_req_hdr_valid   (i_req_hdr_valid),
      .i_req_hdr         (i_req_hdr),
      .i_node_id         (i_node_id),
      .i_epoch           (i_epoch),
      .i_link_reset      (i_link_reset),
      .i_lanes           (beat_lanes),
      .i_data            (beat_data),
      .i_mask_hit        (beat_mask_hit),
      .i_mask            (beat_mask),
      .i_last            (beat_last),
      .o_enq_valid       (o_enq_valid),
      .o_enq_src         (o_enq_src),
      .o_enq_entry       (o_enq_entry),
      .o_enq_granule     (o_enq_granule),
      .o_open_valid_nxt  (o_open_valid_nxt),
      .o_open_entry_nxt  (o_open_entry_nxt),
      .o_aborted         (o_aborted),
      .i_hdr_ren         (i_hdr_ren),
      .i_hdr_raddr       (i_hdr_raddr),
      .o_hdr_rdata       (o_hdr_rdata),
      .i_hdr_release     (i_hdr_release),
      .i_hdr_release_idx (i_hdr_release_idx),
      .i_gran_release    (i_gran_release),
      .i_gran_release_idx(i_gran_release_idx),
      .o_push_first      (o_push_first),
      .o_first           (o_first),
      .o_push_second     (o_push_second),
      .o_hdr_used        (o_hdr_used),
      .o_gran_used       (o_gran_used),
      .o_enq_has_data    (o_enq_has_data),
      .o_staged          (o_staged)
  );

  // A txn that opens and ends in one beat goes to the staging bank straight from the route
  // stage. Its words are wired here to keep that bus off the ports of the header side.
  always_comb begin
    for (int unsigned word = 0; word < WORDS; word++) begin
      o_second[word].granule = o_enq_granule;
      o_second[word].groups  = {beat_mask_hit[1][word], beat_lanes[1][word]};
      o_second[word].data    = {beat_mask[1][word], beat_data[1]};
    end
  end

endmodule
