module acg_dll_tx
  import acg_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic        [ NODE_W-1:0] i_node_id,
    input  credit_vec_t               i_grant,
    input  logic        [        7:0] i_ack_delay,
    input  logic        [        7:0] i_ctrl_interval,
    input  logic                      i_flush,
    input  logic                      i_lanes_up,
    // packer
    input  logic                      i_pay_valid,
    output logic                      o_pay_ready,
    input  pay_beat_t                 i_pay,
    input  logic                      i_pay_hold,
    output logic                      o_pay_stopped,
    // pcs
    output logic                      o_tx_valid,
    input  logic                      i_tx_ready,
    output logic        [ BEAT_W-1:0] o_tx_data,
    output logic                      o_tx_last,
    // header sources
    input  logic                      i_link_up,
    input  logic        [EPOCH_W-1:0] i_epoch,
    input  logic        [EPOCH_W-1:0] i_peer_epoch,
    input  logic                      i_init_req,
    input  logic                      i_answer,
    output logic                      o_init_sent,
    input  logic        [  SEQ_W-1:0] i_ack,
    input  logic        [  NAK_W-1:0] i_nak_count,
    input  logic                      i_ack_force,
    input  logic                      i_nak_wait,
    input  credit_vec_t               i_credit_cum,
    input  pm_fields_t                i_pm_tx,
    output logic                      o_pm_sent,
    // replay store
    output logic                      o_store_write,
    output logic                      o_store_last,
    output pay_beat_t                 o_store_data,
    input  logic        [  SEQ_W-1:0] i_next_seq,
    input  logic                      i_store_full,
    input  logic                      i_store_empty,
    input  logic                      i_replay_busy,
    input  logic                      i_replay_running,
    input  logic                      i_replay_valid,
    input  pay_beat_t                 i_replay_word,
    input  logic        [  SEQ_W-1:0] i_replay_seq,
    output logic                      o_replay_pop,
    output logic                      o_boundary,
    // status
    output logic                      o_tx_quiet,
    output logic                      o_ev_payload,
    output logic                      o_ev_control,
    output logic                      o_ev_init
);

  // framed beat
  logic                     beat_valid;
  logic                     beat_ready;
  logic                     beat_last;
  logic                     beat_cut;
  logic                     beat_full;
  logic [LINK_HDR_USED-1:0] beat_link;
  logic [        PAY_W-1:0] beat_slots;
  logic                     crc_empty;

  // beat with its partial remainder
  logic                     b_valid;
  logic                     b_ready;
  logic                     b_last;
  logic                     b_cut;
  logic                     b_full;
  logic [LINK_HDR_USED-1:0] b_link;
  logic [        PAY_W-1:0] b_slots;
  logic [        CRC_W-1:0] b_rem;
  logic                     out_empty;

  // The three stages are laid out apart, so every signal between them leaves a register,
  // except the ready and empty chains.
  acg_dll_tx_frame u_frame (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_node_id       (i_node_id),
      .i_grant         (i_grant),
      .i_ack_delay     (i_ack_delay),
      .i_ctrl_interval (i_ctrl_interval),
      .i_flush         (i_flush),
      .i_lanes_up      (i_lanes_up),
      .i_pay_valid     (i_pay_valid),
      .o_pay_ready     (o_pay_ready),
      .i_pay           (i_pay),
      .i_pay_hold      (i_pay_hold),
      .o_pay_stopped   (o_pay_stopped),
      .o_beat_valid    (beat_valid),
      .i_beat_ready    (beat_ready),
      .o_beat_last     (beat_last),
      .o_beat_cut      (beat_cut),
      .o_beat_full     (beat_full),
      .o_beat_link     (beat_link),
      .o_beat_slots    (beat_slots),
      .i_out_empty     (crc_empty),
      .i_link_up       (i_link_up),
      .i_epoch         (i_epoch),
      .i_peer_epoch    (i_peer_epoch),
      .i_init_req      (i_init_req),
      .i_answer        (i_answer),
      .o_init_sent     (o_init_sent),
      .i_ack           (i_ack),
      .i_nak_count     (i_nak_count),
      .i_ack_force     (i_ack_force),
      .i_nak_wait      (i_nak_wait),
      .i_credit_cum    (i_credit_cum),
      .i_pm_tx         (i_pm_tx),
      .o_pm_sent       (o_pm_sent),
      .o_store_write   (o_store_write),
      .o_store_last    (o_store_last),
      .o_store_data    (o_store_data),
      .i_next_seq      (i_next_seq),
      .i_store_full    (i_store_full),
      .i_store_empty   (i_store_empty),
      .i_replay_busy   (i_replay_busy),
      .i_replay_running(i_replay_running),
      .i_replay_valid  (i_replay_valid),
      .i_replay_word   (i_replay_word),
      .i_replay_seq    (i_replay_seq),
      .o_replay_pop    (o_replay_pop),
      .o_boundary      (o_boundary),
      .o_tx_quiet      (o_tx_quiet),
      .o_ev_payload    (o_ev_payload),
      .o_ev_control    (o_ev_control),
      .o_ev_init       (o_ev_init)
  );

  acg_dll_tx_crc u_crc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(beat_valid),
      .o_beat_ready(beat_ready),
      .i_beat_last (beat_last),
      .i_beat_cut  (beat_cut),
      .i_beat_full (beat_full),
      .i_beat_link (beat_link),
      .i_beat_slots(beat_slots),
      .o_empty     (crc_empty),
      .o_b_valid   (b_valid),
      .i_b_ready   (b_ready),
      .o_b_last    (b_last),
      .o_b_cut     (b_cut),
      .o_b_full    (b_full),
      .o_b_link    (b_link),
      .o_b_slots   (b_slots),
      .o_b_rem     (b_rem),
      .i_out_empty (out_empty)
  );

  acg_dll_tx_out u_out (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_b_valid (b_valid),
      .o_b_ready (b_ready),
      .i_b_last  (b_last),
      .i_b_cut   (b_cut),
      .i_b_full  (b_full),
      .i_b_link  (b_link),
      .i_b_slots (b_slots),
      .i_b_rem   (b_rem),
      .o_empty   (out_empty),
      .o_tx_valid(o_tx_valid),
      .i_tx_ready(i_tx_ready),
      .o_tx_data (o_tx_data),
      .o_tx_last (o_tx_last)
  );

endmodule
