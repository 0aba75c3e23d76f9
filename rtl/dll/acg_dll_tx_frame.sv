module acg_dll_tx_frame
  import acg_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic        [       NODE_W-1:0] i_node_id,
    input  credit_vec_t                     i_grant,
    input  logic        [              7:0] i_ack_delay,
    input  logic        [              7:0] i_ctrl_interval,
    input  logic                            i_flush,
    input  logic                            i_lanes_up,
    // packer
    input  logic                            i_pay_valid,
    output logic                            o_pay_ready,
    input  pay_beat_t                       i_pay,
    input  logic                            i_pay_hold,
    output logic                            o_pay_stopped,
    // framed beat
    output logic                            o_beat_valid,
    input  logic                            i_beat_ready,
    output logic                            o_beat_last,
    output logic                            o_beat_cut,
    output logic                            o_beat_full,
    output logic        [LINK_HDR_USED-1:0] o_beat_link,
    output logic        [        PAY_W-1:0] o_beat_slots,
    input  logic                            i_out_empty,
    // header sources
    input  logic                            i_link_up,
    input  logic        [      EPOCH_W-1:0] i_epoch,
    input  logic        [      EPOCH_W-1:0] i_peer_epoch,
    input  logic                            i_init_req,
    input  logic                            i_answer,
    output logic                            o_init_sent,
    input  logic        [        SEQ_W-1:0] i_ack,
    input  logic        [        NAK_W-1:0] i_nak_count,
    input  logic                            i_ack_force,
    input  logic                            i_nak_wait,
    input  credit_vec_t                     i_credit_cum,
    input  pm_fields_t                      i_pm_tx,
    output logic                            o_pm_sent,
    // replay store
    output logic                            o_store_write,
    output logic                            o_store_last,
    output pay_beat_t                       o_store_data,
    input  logic        [        SEQ_W-1:0] i_next_seq,
    input  logic                            i_store_full,
    input  logic                            i_store_empty,
    input  logic                            i_replay_busy,
    input  logic                            i_replay_running,
    input  logic                            i_replay_valid,
    input  pay_beat_t                       i_replay_word,
    input  logic        [        SEQ_W-1:0] i_replay_seq,
    output logic                            o_replay_pop,
    output logic                            o_boundary,
    // status
    output logic                            o_tx_quiet,
    output logic                            o_ev_payload,
    output logic                            o_ev_control,
    output logic                            o_ev_init
);

  // live bits of the link header, or the slot map of the trailer
  typedef logic [LINK_HDR_USED-1:0] link_bits_t;

  typedef enum logic [1:0] {
    SRC_FRESH  = 2'd0,
    SRC_REPLAY = 2'd1,
    SRC_EMPTY  = 2'd2,
    SRC_BLANK  = 2'd3
  } source_e;

  // packer beats
  logic                    pay_room;
  logic                    queued_valid;
  logic                    queued_pop;
  pay_beat_t               queued;
  logic                    queued_full;
  logic        [      1:0] queued_count;

  // flit framing
  logic                    in_flit_r;
  source_e                 source_r;
  logic                    a_free;
  logic                    start_ok;
  logic                    fresh_ok;
  logic                    payload_ok;
  logic                    blank_go;
  logic                    init_go;
  logic                    replay_go;
  logic                    fresh_go;
  logic                    control_go;
  logic                    first_load;
  logic                    second_load;
  logic                    a_load;
  logic                    stamp;
  flit_kind_e              stamp_kind;
  pay_beat_t               load_word;
  // the reserved header bits are zero on the wire and are not staged
  // verilator lint_off UNUSEDSIGNAL
  link_hdr_t               header;
  // verilator lint_on UNUSEDSIGNAL
  link_bits_t              load_link;
  logic                    load_full;

  // stage a: link fields every beat, payload slots only when the beat carries any
  logic                    a_valid_r;
  logic                    a_last_r;
  logic                    a_cut_r;
  logic                    a_full_r;
  link_bits_t              a_link_r;
  logic        [PAY_W-1:0] a_slots_r;
  logic                    payload_open_r;
  logic                    cut_r;
  logic                    cut;

  // ack, credit and repeat scheduling
  logic        [SEQ_W-1:0] ack_sent_r;
  logic        [NAK_W-1:0] nak_sent_r;
  pm_fields_t              pm_sent_r;
  logic                    force_r;
  logic                    answer_r;
  logic        [      7:0] owe_timer_r;
  logic        [      7:0] idle_timer_r;
  credit_vec_t             credit_carried_r;
  logic        [      7:0] credit_timer_r;
  logic                    credit_owed;
  logic                    credit_due;
  logic                    payload_stamp;
  logic                    owe_late;
  logic                    owe_now;
  logic                    owed;
  logic                    quiet;
  logic                    quiet_r;
  logic                    control_due;
  logic                    repeat_due;
  logic                    drained;
  logic                    handshake;
  logic        [LANES-1:0] target_mask;
  logic                    pay_stopped_r;
  logic                    in_flit_nxt;
  source_e                 source_nxt;

  // packer beats are queued so that ready does not wait on the pcs
  assign o_pay_ready = pay_room && i_link_up && !i_pay_hold;

  // each queued beat carries a flag for slots that are not all zero
  acg_fifo #(
      .WIDTH($bits(pay_beat_t) + 1),
      .DEPTH(2)
  ) u_pay_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(i_pay_valid && o_pay_ready),
      .o_ready(pay_room),
      .i_data ({i_pay.slots != '0, i_pay}),
      .o_valid(queued_valid),
      .i_ready(queued_pop),
      .o_data ({queued_full, queued}),
      .o_count(queued_count)
  );

  assign a_free = !a_valid_r || i_beat_ready;

  // flit start choice
  // init and control flits do not wait for trained lanes, so that a side just out of reset can
  // be heard, and the pcs paces them with ready
  assign start_ok = a_free && !in_flit_r;
  assign init_go = start_ok && i_init_req;
  assign payload_ok = start_ok && i_lanes_up && !i_init_req && i_link_up && !i_flush && !i_pay_hold;
  assign fresh_ok = payload_ok && !i_replay_busy && !i_store_full;
  assign replay_go = payload_ok && i_replay_running && i_replay_valid;
  assign fresh_go = fresh_ok && queued_valid;
  // a blank flit yields to a beat that the packer offers, so that it never delays a fresh flit
  assign blank_go = fresh_ok && !queued_valid && !i_pay_valid && credit_due;
  assign control_go = start_ok && !i_init_req && i_link_up && !i_flush && control_due &&
      !fresh_go && !replay_go && !blank_go;
  assign first_load = init_go || replay_go || fresh_go || blank_go || control_go;
  assign second_load = in_flit_r && a_free && ((source_r != SRC_REPLAY) || i_replay_valid);
  assign a_load = first_load || second_load;
  assign stamp = first_load;

  assign queued_pop = fresh_go || (second_load && (source_r == SRC_FRESH) && queued_valid &&
      !i_flush);
  assign o_replay_pop = (replay_go || (second_load && (source_r == SRC_REPLAY)));
  assign o_boundary = !in_flit_r;

  always_comb begin
    stamp_kind = FLIT_PAYLOAD;
    if (init_go) stamp_kind = FLIT_INIT;
    else if (control_go) stamp_kind = FLIT_CONTROL;
  end

  always_comb begin
    load_word = '0;
    load_full = 1'b0;
    // replayed slots are always loaded, which keeps the ram read out of the enable
    if (replay_go || (in_flit_r && (source_r == SRC_REPLAY))) begin
      load_word = i_replay_word;
      load_full = 1'b1;
    end else if (fresh_go || (in_flit_r && (source_r == SRC_FRESH) && queued_valid && !i_flush)) begin
      load_word = queued;
      load_full = queued_full;
    end
  end

  // header and trailer
  always_comb begin
    header            = '0;
    header.kind       = stamp_kind;
    header.seq        = replay_go ? i_replay_seq : i_next_seq;
    header.ack        = i_ack;
    header.nak        = i_nak_count;
    header.credit     = i_credit_cum;
    header.epoch      = i_epoch;
    header.peer_epoch = i_peer_epoch;
    header.pm         = i_pm_tx;
    header.node       = i_node_id;
    header.slot_map   = load_word.map;
    if (init_go) begin
      header.seq    = '0;
      header.ack    = '0;
      header.nak    = '0;
      header.credit = i_grant;
    end
  end

  assign load_link = in_flit_r ? LINK_HDR_USED'(load_word.map) : header[LINK_HDR_USED-1:0];

  always_comb begin
    in_flit_nxt = in_flit_r;
    source_nxt  = source_r;
    if (first_load) begin
      in_flit_nxt = 1'b1;
      source_nxt  = SRC_EMPTY;
      if (fresh_go) source_nxt = SRC_FRESH;
      else if (replay_go) source_nxt = SRC_REPLAY;
      else if (blank_go) source_nxt = SRC_BLANK;
    end else if (second_load) begin
      in_flit_nxt = 1'b0;
    end
    if (i_flush && (source_nxt != SRC_EMPTY)) source_nxt = SRC_EMPTY;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flit_r      <= 1'b0;
      source_r       <= SRC_EMPTY;
      pay_stopped_r  <= 1'b0;
      payload_open_r <= 1'b0;
      cut_r          <= 1'b0;
    end else begin
      in_flit_r     <= in_flit_nxt;
      source_r      <= source_nxt;
      pay_stopped_r <= i_pay_hold && !(in_flit_nxt && (source_nxt != SRC_EMPTY));
      if (first_load) begin
        payload_open_r <= (stamp_kind == FLIT_PAYLOAD);
        cut_r          <= 1'b0;
      end else if (in_flit_r && i_flush) begin
        cut_r <= 1'b1;
      end
    end
  end

  // A payload flit whose second beat is framed after the link went down has lost its packer
  // beat. It leaves with an inverted crc, so that a peer still up discards it as damaged and
  // never parses a transaction that stops short.
  assign cut = payload_open_r && (cut_r || i_flush);

  assign o_pay_stopped = pay_stopped_r;

  // replay store write, fresh and blank flits
  assign o_store_write = fresh_go || blank_go ||
      (second_load && ((source_r == SRC_FRESH) || (source_r == SRC_BLANK)) && !i_flush);
  assign o_store_last = in_flit_r;
  assign o_store_data = load_word;

  // stage a: framed beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) a_valid_r <= 1'b0;
    else if (a_free) a_valid_r <= a_load;
  end

  always_ff @(posedge i_clk) begin
    if (a_load) begin
      a_link_r <= load_link;
      a_full_r <= load_full;
      a_last_r <= in_flit_r;
      a_cut_r  <= in_flit_r && cut;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_load && load_full) a_slots_r <= load_word.slots;
  end

  assign o_beat_valid = a_valid_r;
  assign o_beat_last  = a_last_r;
  assign o_beat_cut   = a_cut_r;
  assign o_beat_full  = a_full_r;
  assign o_beat_link  = a_link_r;
  assign o_beat_slots = a_slots_r;

  // a width change is open while the target differs from the lanes in use or is being trained
  always_comb begin
    case (width_e'(i_pm_tx.target))
      WIDTH_X4: target_mask = 4'b1111;
      WIDTH_X2: target_mask = 4'b0011;
      WIDTH_X1: target_mask = 4'b0001;
      WIDTH_IDLE: target_mask = 4'b0000;
      default: target_mask = 4'b0000;
    endcase
  end

  assign handshake     = i_pm_tx.quiesced || (target_mask != i_pm_tx.mask);

  // owed fields
  // Credit returns are owed until a payload flit carries them, with a blank payload flit if
  // nothing else goes. A lost control flit is never repeated, so it cannot be relied on.
  assign payload_stamp = replay_go || fresh_go || blank_go;
  assign credit_owed   = (i_credit_cum != credit_carried_r);
  assign credit_due    = credit_owed && (credit_timer_r >= i_ack_delay);
  assign owe_late      = (i_ack != ack_sent_r) || force_r;
  assign owe_now       = (i_nak_count != nak_sent_r) || (i_pm_tx != pm_sent_r) || answer_r;
  assign owed          = owe_late || owe_now || credit_owed;
  assign control_due   = (owe_late && (owe_timer_r >= i_ack_delay)) || owe_now || repeat_due;

  // A repeat waits until the flit before it has been taken whole by the pcs. At short intervals
  // repeats would otherwise run back to back, and the power fields would never be seen as sent.
  assign drained       = !in_flit_r && !a_valid_r && i_out_empty;
  assign repeat_due    = (i_nak_wait || handshake) && drained && (idle_timer_r >= i_ctrl_interval);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ack_sent_r       <= '1;
      nak_sent_r       <= '0;
      credit_carried_r <= '0;
      credit_timer_r   <= '0;
      pm_sent_r        <= '0;
      force_r          <= 1'b0;
      answer_r         <= 1'b0;
      owe_timer_r      <= '0;
      idle_timer_r     <= '0;
    end else begin
      if (stamp && !init_go) begin
        ack_sent_r <= header.ack;
        nak_sent_r <= header.nak;
        pm_sent_r  <= header.pm;
      end
      if (payload_stamp) credit_carried_r <= header.credit;
      if (payload_stamp || !credit_owed) credit_timer_r <= '0;
      else if (credit_timer_r != '1) credit_timer_r <= credit_timer_r + 1'b1;
      if (stamp && !init_go) force_r <= 1'b0;
      else if (i_ack_force) force_r <= 1'b1;
      if (stamp && !init_go) answer_r <= 1'b0;
      else if (i_answer) answer_r <= 1'b1;
      if ((stamp && !init_go) || !(owe_late || owe_now)) owe_timer_r <= '0;
      else if (owe_timer_r != '1) owe_timer_r <= owe_timer_r + 1'b1;
      if (stamp) idle_timer_r <= '0;
      else if (idle_timer_r != '1) idle_timer_r <= idle_timer_r + 1'b1;
    end
  end

  // the power fields have left on a flit that the pcs has taken whole
  assign o_pm_sent = (pm_sent_r == i_pm_tx) && drained;

  assign o_init_sent = init_go;
  assign quiet = i_store_empty && !owed && !force_r && !i_replay_busy && !i_nak_wait &&
      (queued_count == '0) && !a_valid_r && i_out_empty && !in_flit_r;

  // Quiet is registered for the power manager, so it trails the pipeline by a cycle. A side
  // that enters idle in that cycle wakes again at once, which costs time but loses nothing.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) quiet_r <= 1'b0;
    else quiet_r <= quiet;
  end

  assign o_tx_quiet   = quiet_r;
  assign o_ev_payload = payload_stamp;
  assign o_ev_control = control_go;
  assign o_ev_init    = init_go;

`ifndef SYNTHESIS
  logic [PAY_W+LINK_HDR_USED+2:0] beat_word;
  assign beat_word = {o_beat_last, o_beat_cut, o_beat_full, o_beat_link, o_beat_slots};
  a_beat_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_beat_valid && !i_beat_ready |=> o_beat_valid && (beat_word == $past(
      beat_word
  )));
  logic [4:0] starts;
  assign starts = {init_go, replay_go, fresh_go, blank_go, control_go};
  a_single_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(starts));
  a_store_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fresh_go || blank_go |-> !i_store_full);
  a_unloaded_slots_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_load && !load_full |-> load_word.slots == '0);
  a_blank_is_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_store_write && (blank_go || (in_flit_r && (source_r == SRC_BLANK))) |-> o_store_data == '0);
`endif

endmodule
