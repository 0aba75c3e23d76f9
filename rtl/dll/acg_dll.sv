module acg_dll
  import acg_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // packer
    input  logic                      i_pay_valid,
    output logic                      o_pay_ready,
    input  pay_beat_t                 i_pay,
    // flit transmit
    output logic                      o_tx_valid,
    input  logic                      i_tx_ready,
    output logic        [ BEAT_W-1:0] o_tx_data,
    output logic                      o_tx_last,
    // flit receive
    input  logic                      i_rx_valid,
    input  logic        [ BEAT_W-1:0] i_rx_data,
    input  logic                      i_rx_last,
    input  logic                      i_rx_fec_err,
    // unpacker
    output logic                      o_rx_valid,
    output pay_beat_t                 o_rx,
    // credits
    input  credit_vec_t               i_credit_cum,
    output logic                      o_credit_init,
    output credit_vec_t               o_credit_grant,
    output logic                      o_credit_update,
    output credit_vec_t               o_credit_cum,
    // link state
    output logic                      o_link_up,
    output logic                      o_link_reset,
    output logic        [EPOCH_W-1:0] o_epoch,
    // power manager
    input  logic                      i_lanes_up,
    input  logic                      i_pay_hold,
    output logic                      o_pay_stopped,
    input  pm_fields_t                i_pm_tx,
    output logic                      o_pm_sent,
    output logic                      o_pm_rx_valid,
    output logic                      o_pm_rx_init,
    output pm_fields_t                o_pm_rx,
    output logic                      o_tx_quiet,
    input  logic                      i_store_busy,
    // unpacker
    input  err_report_t               i_rx_error,
    output err_report_t               o_error,
    // registers, some fields of which belong to other units
    // verilator lint_off UNUSEDSIGNAL
    input  csr_cfg_t                  i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    output csr_event_t                o_events
);

  // link state
  logic                      link_up;
  logic                      flush;
  logic        [EPOCH_W-1:0] epoch;
  logic        [EPOCH_W-1:0] rec_epoch;
  logic                      init_req;
  logic                      init_sent;
  logic                      answer;
  logic                      peer_reset;
  logic                      link_down;
  logic                      replay_down;
  logic                      protocol_down;
  logic                      accept;
  logic                      malformed;
  err_report_t               header_error_r;
  logic                      quiet_r;
  logic        [       15:0] quiet_timer_r;
  logic                      rx_open_r;
  logic                      rx_open;
  logic                      rx_valid;

  // receive side
  logic                      flit_valid;
  logic                      hdr_valid;
  logic                      hdr_accept;
  // only the ack, nak, credit, pm and kind fields of a received header are used here
  // verilator lint_off UNUSEDSIGNAL
  link_hdr_t                 hdr;
  link_hdr_t                 flit_hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic        [  SEQ_W-1:0] ack;
  logic        [  NAK_W-1:0] nak_count;
  logic                      nak_wait;
  logic                      ack_force;
  logic                      crc_error;
  logic                      nak_event;

  // replay store
  logic                      store_write;
  logic                      store_last;
  pay_beat_t                 store_data;
  logic        [  SEQ_W-1:0] next_seq;
  logic                      store_full;
  logic                      store_empty;
  logic                      boundary;
  logic                      replay_busy;
  logic                      replay_running;
  logic                      replay_valid;
  pay_beat_t                 replay_word;
  logic        [  SEQ_W-1:0] replay_seq;
  logic                      replay_pop;
  logic                      replay_event;

  logic                      ev_payload;
  logic                      ev_control;
  logic                      ev_init;

  assign flush    = !link_up;

  // Received beats are dropped for REPLAY_TIMEOUT cycles after reset. Flits sent before the
  // reset, and answers to them, could otherwise hand the restarted side its old epoch. The
  // quiet time ends between flits, so that no half flit reaches the receiver.
  assign rx_open  = i_rx_valid ? !i_rx_last : rx_open_r;
  assign rx_valid = i_rx_valid && !quiet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r       <= 1'b1;
      quiet_timer_r <= '0;
      rx_open_r     <= 1'b0;
    end else begin
      rx_open_r <= rx_open;
      if (quiet_r && (quiet_timer_r < i_cfg.replay_timeout)) quiet_timer_r <= quiet_timer_r + 1'b1;
      else if (quiet_r && !rx_open) quiet_r <= 1'b0;
    end
  end

  acg_dll_init u_init (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_enable  (i_cfg.link_enable),
      .i_ctrl_interval(i_cfg.ctrl_interval),
      .i_flit_valid   (flit_valid),
      .i_flit_kind    (flit_hdr.kind),
      .i_flit_epoch   (flit_hdr.epoch),
      .i_flit_peer    (flit_hdr.peer_epoch),
      .i_flit_credit  (flit_hdr.credit),
      .o_accept       (accept),
      .o_malformed    (malformed),
      .i_link_down    (link_down),
      .i_init_sent    (init_sent),
      .i_store_busy   (i_store_busy),
      .o_init_req     (init_req),
      .o_answer       (answer),
      .o_link_up      (link_up),
      .o_link_reset   (o_link_reset),
      .o_peer_reset   (peer_reset),
      .o_epoch        (epoch),
      .o_rec_epoch    (rec_epoch),
      .o_credit_init  (o_credit_init),
      .o_credit_grant (o_credit_grant)
  );

  acg_dll_rx u_rx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_replay_timeout(i_cfg.replay_timeout),
      .i_lane_mask     (i_pm_tx.mask),
      .i_lanes_up      (i_lanes_up),
      .i_rx_valid      (rx_valid),
      .i_rx_data       (i_rx_data),
      .i_rx_last       (i_rx_last),
      .i_rx_fec_err    (i_rx_fec_err),
      .o_rx_valid      (o_rx_valid),
      .o_rx            (o_rx),
      .i_link_up       (link_up),
      .o_flit_valid    (flit_valid),
      .o_flit_hdr      (flit_hdr),
      .i_accept        (accept),
      .o_hdr_valid     (hdr_valid),
      .o_hdr_accept    (hdr_accept),
      .o_hdr           (hdr),
      .o_ack           (ack),
      .o_nak_count     (nak_count),
      .o_nak_wait      (nak_wait),
      .o_ack_force     (ack_force),
      .o_crc_error     (crc_error),
      .o_nak_event     (nak_event)
  );

  acg_dll_replay u_replay (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (flush),
      .i_link_up       (link_up),
      .i_lanes_up      (i_lanes_up),
      .i_replay_timeout(i_cfg.replay_timeout),
      .i_lane_mask     (i_pm_tx.mask),
      .i_replay_limit  (i_cfg.replay_limit),
      .i_write         (store_write),
      .i_write_last    (store_last),
      .i_write_data    (store_data),
      .o_next_seq      (next_seq),
      .o_full          (store_full),
      .o_empty         (store_empty),
      .i_peer_valid    (hdr_valid && hdr_accept),
      .i_peer_ack      (hdr.ack),
      .i_peer_nak      (hdr.nak),
      .i_boundary      (boundary),
      .o_busy          (replay_busy),
      .o_running       (replay_running),
      .o_word_valid    (replay_valid),
      .o_word          (replay_word),
      .o_word_seq      (replay_seq),
      .i_word_pop      (replay_pop),
      .i_word_last     (boundary),
      .o_replay        (replay_event),
      .o_link_down     (replay_down)
  );

  // a malformed transaction stream takes the link down, like a run of failed replays
  assign protocol_down = i_rx_error.valid && link_up;
  assign link_down     = replay_down || protocol_down;

  acg_dll_tx u_tx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_node_id       (i_cfg.node_id),
      .i_grant         (i_cfg.grant),
      .i_ack_delay     (i_cfg.ack_delay),
      .i_ctrl_interval (i_cfg.ctrl_interval),
      .i_flush         (flush),
      .i_lanes_up      (i_lanes_up),
      .i_pay_valid     (i_pay_valid),
      .o_pay_ready     (o_pay_ready),
      .i_pay           (i_pay),
      .i_pay_hold      (i_pay_hold),
      .o_pay_stopped   (o_pay_stopped),
      .o_tx_valid      (o_tx_valid),
      .i_tx_ready      (i_tx_ready),
      .o_tx_data       (o_tx_data),
      .o_tx_last       (o_tx_last),
      .i_link_up       (link_up),
      .i_epoch         (epoch),
      .i_peer_epoch    (rec_epoch),
      .i_init_req      (init_req),
      .i_answer        (answer),
      .o_init_sent     (init_sent),
      .i_ack           (ack),
      .i_nak_count     (nak_count),
      .i_ack_force     (ack_force),
      .i_nak_wait      (nak_wait),
      .i_credit_cum    (i_credit_cum),
      .i_pm_tx         (i_pm_tx),
      .o_pm_sent       (o_pm_sent),
      .o_store_write   (store_write),
      .o_store_last    (store_last),
      .o_store_data    (store_data),
      .i_next_seq      (next_seq),
      .i_store_full    (store_full),
      .i_store_empty   (store_empty),
      .i_replay_busy   (replay_busy),
      .i_replay_running(replay_running),
      .i_replay_valid  (replay_valid),
      .i_replay_word   (replay_word),
      .i_replay_seq    (replay_seq),
      .o_replay_pop    (replay_pop),
      .o_boundary      (boundary),
      .o_tx_quiet      (o_tx_quiet),
      .o_ev_payload    (ev_payload),
      .o_ev_control    (ev_control),
      .o_ev_init       (ev_init)
  );

  // peer fields
  assign o_credit_update = hdr_valid && hdr_accept;
  assign o_credit_cum    = hdr.credit;
  // power fields of init flits, and of other flits only when they belong to the link
  assign o_pm_rx_valid   = hdr_valid && (hdr_accept || (hdr.kind == FLIT_INIT));
  assign o_pm_rx_init    = (hdr.kind == FLIT_INIT);
  assign o_pm_rx         = hdr.pm;
  assign o_link_up       = link_up;
  assign o_epoch         = epoch;

  // a good flit whose link header is not of this session is dropped and reported
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) header_error_r.valid <= 1'b0;
    else header_error_r.valid <= malformed;
  end

  always_ff @(posedge i_clk) begin
    if (malformed) begin
      header_error_r.cause <= CAUSE_LINK_HEADER;
      header_error_r.slot  <= '0;
      header_error_r.data  <= flit_hdr;
    end
  end

  assign o_error = i_rx_error.valid ? i_rx_error : header_error_r;

  // counter pulses
  always_comb begin
    o_events                 = '0;
    o_events.flit_tx_payload = ev_payload;
    o_events.flit_tx_control = ev_control;
    o_events.flit_tx_init    = ev_init;
    o_events.flit_rx_payload = hdr_valid && (hdr.kind == FLIT_PAYLOAD);
    o_events.flit_rx_control = hdr_valid && (hdr.kind == FLIT_CONTROL);
    o_events.flit_rx_init    = hdr_valid && (hdr.kind == FLIT_INIT);
    o_events.crc_error       = crc_error;
    o_events.nak_tx          = nak_event;
    o_events.replay          = replay_event;
    o_events.link_down       = link_down;
    o_events.peer_reset      = peer_reset;
    o_events.malformed       = o_error.valid;
  end

`ifndef SYNTHESIS
  a_quiet_not_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quiet_r |-> !link_up && !flit_valid);
`endif

endmodule
