`include "dv/common/acg_crc_dpi.svh"

module acg_tb_flit_mon
  import acg_pkg::*;
  import acg_tb_pkg::*;
#(
    parameter int MONITOR = 0
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_valid,
    input logic [BEAT_W-1:0] i_data,
    input logic              i_last,
    input logic              i_fec_err
);

  // set by the testbench
  bit transmit_side;
  int src_id;
  int dst_id;
  // a second source that a test lets into the flits it makes up
  int alt_src_id;

  logic [BEAT_W-1:0] first_beat;
  longint unsigned first_cycle;
  bit have_first;
  bit fec_seen;
  bit seq_known;
  logic [SEQ_W-1:0] seq_expected;
  int unsigned pending_slots;

  int unsigned flits_payload;
  int unsigned flits_control;
  int unsigned flits_init;
  int unsigned flits_replayed;
  int unsigned crc_good;
  int unsigned crc_bad;
  int unsigned fec_flits;
  int unsigned headers[2];
  int unsigned data_slots;
  int unsigned empty_slots;
  int unsigned rule_checks;
  int unsigned max_headers_per_beat;
  int unsigned used[NUM_CREDITS];
  logic [CREDIT_W-1:0] returned[NUM_CREDITS];
  logic [CREDIT_W-1:0] grant[NUM_CREDITS];
  bit grant_known;
  credit_vec_t payload_credit;
  int unsigned flits_blank;
  int unsigned flits_cut;
  // (own epoch, peer epoch) of the session that used and returned belong to, bit 16 valid
  logic [2*EPOCH_W:0] session;

  initial begin
    have_first = 0;
    seq_known = 0;
    pending_slots = 0;
    flits_payload = 0;
    flits_control = 0;
    flits_init = 0;
    flits_replayed = 0;
    crc_good = 0;
    crc_bad = 0;
    fec_flits = 0;
    headers[0] = 0;
    headers[1] = 0;
    data_slots = 0;
    empty_slots = 0;
    rule_checks = 0;
    max_headers_per_beat = 0;
    grant_known = 0;
    payload_credit = '0;
    flits_blank = 0;
    flits_cut = 0;
    session = '0;
    foreach (used[i]) used[i] = 0;
    foreach (returned[i]) returned[i] = '0;
    foreach (grant[i]) grant[i] = '0;
    transmit_side = 1;
    src_id = -1;
    dst_id = -1;
    alt_src_id = -1;
  end

  function automatic logic [SLOT_W-1:0] payload_slot(logic [BEAT_W-1:0] beat, int beat_index,
                                                     int slot);
    int position;
    position = (beat_index == 0) ? slot + 1 : slot;
    return beat[position*SLOT_W+:SLOT_W];
  endfunction

  // mask slots follow has_mask and chunks follow has_data, each flag on its own
  function automatic int unsigned data_slots_of(txn_hdr_t header);
    int unsigned count;
    count = header.has_mask ? MASK_SLOTS : 0;
    if (header.has_data) count += int'(header.last_chunk) - int'(header.first_chunk) + 1;
    return count;
  endfunction

  function automatic bit legal_opcode(logic [OPCODE_W-1:0] opcode, logic vc);
    if (opcode <= OP_ATOMIC_COMPARE) return vc == VC_REQ;
    if (opcode >= OP_READ_RESP && opcode <= OP_ATOMIC_RESP) return vc == VC_RSP;
    return 0;
  endfunction

  // slot map rules on a flit taken in sequence order
  function automatic void check_slots(logic [BEAT_W-1:0] beat0, logic [BEAT_W-1:0] beat1,
                                      longint unsigned at);
    link_hdr_t link;
    link_trl_t trailer;
    logic [SLOT_MAP_W-1:0] maps[2];
    int unsigned filled;
    link = link_hdr_t'(beat0[SLOT_W-1:0]);
    trailer = link_trl_t'(beat1[BEAT_W-1-:SLOT_W]);
    maps[0] = link.slot_map;
    maps[1] = trailer.slot_map;
    filled = 0;
    for (int beat_index = 0; beat_index < 2; beat_index++) begin
      int unsigned starts[2];
      starts[0] = 0;
      starts[1] = 0;
      for (int slot = 0; slot < PAY_SLOTS; slot++) begin
        logic [SLOT_KIND_W-1:0] kind;
        logic [SLOT_W-1:0] contents;
        kind = slot_kind(maps[beat_index], slot);
        contents = payload_slot(beat_index == 0 ? beat0 : beat1, beat_index, slot);
        rule_checks++;
        if (pending_slots != 0) begin
          if (kind != SLOT_DATA)
            tb_error($sformatf("monitor %0d seq %0d beat %0d slot %0d: kind %0d inside data",
                               MONITOR, link.seq, beat_index, slot, kind));
          pending_slots--;
          data_slots++;
          filled++;
          continue;
        end
        case (kind)
          SLOT_EMPTY: empty_slots++;
          SLOT_HEADER: begin
            txn_hdr_t header;
            header = txn_hdr_t'(contents);
            filled++;
            starts[header.vc]++;
            headers[header.vc]++;
            if (!legal_opcode(header.opcode, header.vc))
              tb_error($sformatf("monitor %0d seq %0d: opcode %h on channel %0d", MONITOR,
                                 link.seq, header.opcode, header.vc));
            if (header.has_data && header.first_chunk > header.last_chunk)
              tb_error($sformatf("monitor %0d seq %0d: chunks %0d to %0d", MONITOR, link.seq,
                                 header.first_chunk, header.last_chunk));
            if (src_id >= 0 && header.src != NODE_W'(src_id) &&
                !(alt_src_id >= 0 && header.src == NODE_W'(alt_src_id)))
              tb_error($sformatf("monitor %0d seq %0d: header source %0d, expected %0d", MONITOR,
                                 link.seq, header.src, src_id));
            if (dst_id >= 0 && header.dst != NODE_W'(dst_id))
              tb_error($sformatf("monitor %0d seq %0d: header destination %0d, expected %0d",
                                 MONITOR, link.seq, header.dst, dst_id));
            if (header.rsvd != '0)
              tb_error($sformatf("monitor %0d seq %0d: reserved header bits %h", MONITOR,
                                 link.seq, header.rsvd));
            used[header.vc == VC_REQ ? CR_REQ_HDR : CR_RSP_HDR]++;
            if (header.has_data) used[header.vc == VC_REQ ? CR_REQ_DATA : CR_RSP_DATA]++;
            pending_slots = data_slots_of(header);
            if (header.has_mask) cover_hit("write_with_mask_slots");
            if (record_headers) begin
              hdr_event_t event_record;
              event_record.cycle = at;
              event_record.monitor = MONITOR;
              event_record.opcode = header.opcode;
              event_record.tag = header.tag;
              event_record.addr = header.addr;
              event_record.header = contents;
              hdr_events.push_back(event_record);
            end
          end
          SLOT_DATA:
          tb_error($sformatf("monitor %0d seq %0d beat %0d slot %0d: data slot without header",
                             MONITOR, link.seq, beat_index, slot));
          default:
          tb_error($sformatf("monitor %0d seq %0d: reserved slot kind", MONITOR, link.seq));
        endcase
      end
      if (starts[0] != 0 && starts[1] != 0) cover_hit("beat_with_request_and_response_header");
      for (int vc = 0; vc < 2; vc++) begin
        if (starts[vc] > max_headers_per_beat) max_headers_per_beat = starts[vc];
        if (starts[vc] > 1)
          tb_error($sformatf("monitor %0d seq %0d beat %0d: %0d headers on channel %0d",
                             MONITOR, link.seq, beat_index, starts[vc], vc));
      end
    end
    if (pending_slots != 0) cover_hit("transaction_across_flits");
    // the link layer sends a blank payload flit only for a credit return that no payload flit
    // has carried yet
    if (filled == 0) begin
      flits_blank++;
      if (transmit_side && link.credit == payload_credit) begin
        tb_error($sformatf("monitor %0d seq %0d: blank payload flit without a new credit return",
                           MONITOR, link.seq));
        if ($test$plusargs("trace_link"))
          $display("  beat0 %h\n  beat1 %h", beat0, beat1);
      end
    end
  endfunction

  function automatic void take_flit(logic [BEAT_W-1:0] beat0, logic [BEAT_W-1:0] beat1,
                                    longint unsigned at, bit fec);
    link_hdr_t link;
    link_trl_t trailer;
    logic [2015:0] covered;
    logic [CRC_W-1:0] expected;
    if (!transmit_side) restore_malformed(beat0, beat1);
    covered = {beat1[BEAT_W-CRC_W-1:0], beat0};
    expected = acg_zlib_crc32(covered);
    trailer = link_trl_t'(beat1[BEAT_W-1-:SLOT_W]);
    link = link_hdr_t'(beat0[SLOT_W-1:0]);
    if (fec) fec_flits++;
    // a payload flit cut by a link down is completed with the inverted CRC
    if (transmit_side && link.kind == FLIT_PAYLOAD && trailer.crc == ~expected) begin
      flits_cut++;
      return;
    end
    if (trailer.crc != expected) begin
      crc_bad++;
      if (!transmit_side)
        $display("[%0d] monitor %0d: flit with a bad CRC received, first beat at %0d%s", cycle,
                 MONITOR, first_cycle, fec ? ", FEC flag set" : "");
      if (transmit_side)
        tb_error($sformatf("monitor %0d: flit CRC %h, zlib crc32 %h (kind %0d seq %0d)",
                           MONITOR, trailer.crc, expected, link.kind, link.seq));
      return;
    end
    crc_good++;
    if (fec) return;
    if (link.rsvd != '0 || trailer.rsvd != '0)
      tb_error($sformatf("monitor %0d: reserved link header or trailer bits set", MONITOR));
    // credits used and returned are counted per link session, named by the epochs of the
    // flits from the transmitting node's point of view
    if (link.kind == FLIT_INIT) begin
      payload_credit = '0;
      session = '0;
      foreach (used[i]) used[i] = 0;
      foreach (returned[i]) returned[i] = '0;
      foreach (grant[i]) grant[i] = link.credit[i];
      grant_known = 1;
    end else begin
      logic [2*EPOCH_W:0] current;
      current = transmit_side ? {1'b1, link.epoch, link.peer_epoch} :
          {1'b1, link.peer_epoch, link.epoch};
      if (transmit_side && current != session) foreach (used[i]) used[i] = 0;
      session = current;
      foreach (returned[i]) returned[i] = link.credit[i];
    end
    case (link.kind)
      FLIT_PAYLOAD: begin
        flits_payload++;
        if (!seq_known) begin
          seq_known = 1;
          seq_expected = link.seq;
          pending_slots = 0;
        end
        if (link.seq == seq_expected) begin
          seq_expected = link.seq + 1'b1;
          check_slots(beat0, beat1, at);
          payload_credit = link.credit;
        end else if (transmit_side) begin
          logic [SEQ_W-1:0] ahead;
          ahead = link.seq - seq_expected;
          // a replay goes back, but the transmitter never skips forward
          if (ahead < (1 << (SEQ_W - 1)))
            tb_error($sformatf("monitor %0d: sequence %0d sent while %0d is next", MONITOR,
                               link.seq, seq_expected));
          flits_replayed++;
          payload_credit = link.credit;
        end else begin
          flits_replayed++;
        end
      end
      FLIT_CONTROL: begin
        flits_control++;
        if (transmit_side) cover_hit("control_flit");
        if (link.slot_map != '0 || trailer.slot_map != '0)
          tb_error($sformatf("monitor %0d: control flit with slots in use", MONITOR));
      end
      FLIT_INIT: begin
        flits_init++;
        // the first payload flit of the next link is sequence 0, even if the channel loses it
        seq_known = 1;
        seq_expected = '0;
        pending_slots = 0;
      end
      default: tb_error($sformatf("monitor %0d: reserved flit kind %0d", MONITOR, link.kind));
    endcase
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n && transmit_side) begin
      have_first = 0;
      seq_known = 0;
      pending_slots = 0;
    end else if (i_valid) begin
      if (!i_last) begin
        if (have_first && transmit_side)
          tb_error($sformatf("monitor %0d: two first beats in a row", MONITOR));
        first_beat = i_data;
        first_cycle = cycle;
        fec_seen = i_fec_err;
        have_first = 1;
      end else if (!have_first) begin
        if (transmit_side) tb_error($sformatf("monitor %0d: last beat without a first", MONITOR));
      end else begin
        have_first = 0;
        take_flit(first_beat, i_data, first_cycle, fec_seen || i_fec_err);
      end
    end
  end

endmodule
