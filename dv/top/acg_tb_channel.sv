module acg_tb_channel
  import acg_pkg::*;
  import acg_tb_pkg::*;
#(
    parameter int DIRECTION = 0
) (
    input  logic              i_clk,
    input  logic              i_src_rst_n,
    input  logic              i_dst_rst_n,
    input  logic              i_valid,
    input  logic [BEAT_W-1:0] i_data,
    input  logic              i_last,
    output logic              o_valid,
    output logic [BEAT_W-1:0] o_data,
    output logic              o_last,
    output logic              o_fec_err
);

  `include "dv/common/acg_crc_dpi.svh"

  localparam int SENDER = 1 - DIRECTION;
  localparam int RECEIVER = DIRECTION;
  localparam int unsigned SEQ_SPACE = 1 << SEQ_W;
  localparam int unsigned CRC_LSB = BEAT_W - CRC_W;
  localparam int unsigned TRAILER_LSB = BEAT_W - SLOT_W;
  localparam int unsigned MAP0_LSB = 108;
  localparam int unsigned DIRECTIVES = 8;

  typedef enum int {
    FIELD_LINK_HEADER,
    FIELD_SLOT_MAP,
    FIELD_TXN_HEADER,
    FIELD_CRC,
    FIELD_COUNT
  } field_e;

  typedef enum int {
    MALFORM_OFF,
    MALFORM_KIND3,
    MALFORM_GAP,
    MALFORM_HEADER,
    MALFORM_LINK_KIND,
    MALFORM_OPCODE,
    MALFORM_EXTRA_HEADER
  } malform_e;

  typedef enum int {
    ACT_DROP,
    ACT_CORRUPT,
    ACT_FEC
  } action_e;

  typedef struct {
    longint unsigned due;
    logic [BEAT_W-1:0] data;
    logic last;
    logic fec;
  } beat_entry_t;

  // payload flits with one sequence number, skipped then hit a number of times
  typedef struct {
    action_e action;
    logic [SEQ_W-1:0] seq;
    bit replay_only;
    int unsigned skip;
    int unsigned times;
  } directive_t;

  // random impairments, all off by default
  int unsigned delay;
  int unsigned extra_delay;
  int unsigned drop_pct;
  int unsigned flip_pct;
  int unsigned fec_pct;
  int unsigned dup_pct;
  int unsigned init_drop_pct;
  int unsigned init_dup_pct;
  int unsigned init_drop_next;
  int unsigned init_dup_next;
  int unsigned field_pct;
  int unsigned field_enable;
  int unsigned credit_loss_pct;
  bit credit_loss_payload;

  // aimed impairments
  directive_t directives[$];
  int unsigned straddle_drops;
  bit straddle_blackout;
  bit blackout;
  int unsigned malform_mode;
  int unsigned malform_after;
  int unsigned malform_vc;
  int unsigned malform_opcode;

  // what the aimed impairments hit
  int unsigned straddle_seen;
  logic [SEQ_W-1:0] straddle_seq;
  txn_hdr_t straddle_header;
  longint unsigned straddle_cycle;
  int unsigned malformed_count;
  longint unsigned malformed_cycle;
  logic [SEQ_W-1:0] malformed_seq;
  int unsigned malformed_slot;
  txn_hdr_t malformed_owner;

  // what the receiver's first-error log must hold for the malformed flit
  int unsigned expect_cause;
  int unsigned expect_slot;
  logic [SLOT_W-1:0] expect_data;
  int unsigned directive_hits;
  int unsigned blackout_drops;

  // link headers of the last aimed flit and of the next payload flit after it
  logic [SLOT_W-1:0] hit_header;
  logic [SLOT_W-1:0] after_hit_header;
  bit after_hit_wanted;

  // counters of impairments
  int unsigned flits_in;
  int unsigned flits_dropped;
  int unsigned flits_flipped;
  int unsigned flits_fec;
  int unsigned flits_duplicated;
  int unsigned beats_out;
  int unsigned flits_truncated;
  int unsigned init_in;
  int unsigned init_dropped;
  int unsigned init_duplicated;
  int unsigned field_flips[FIELD_COUNT];
  int unsigned field_random_flips;
  int unsigned credit_flits_lost[2];
  int unsigned credit_blank_lost;

  // the sender's stream as it leaves its port
  int unsigned fresh_flits;
  int unsigned replayed_flits;
  int unsigned replay_runs;
  int unsigned replay_wraps;
  int unsigned nak_changes;
  int unsigned request_headers;
  int unsigned response_headers;
  int unsigned credit_changes;
  logic [EPOCH_W-1:0] init_epochs[$];

  // transactions put into the sender's fresh payload flits: responses, which a sender that
  // never receives requests does not send by itself, and requests of a source that the
  // channel stands in for
  injection_t inject_queue[$];
  int unsigned injected_count;
  int unsigned injected_data;
  int unsigned injected_beside_request;
  logic [SEQ_W-1:0] injected_seq[$];

  // a payload flit made up by the test, sent directly ahead of the sender's next init flit
  // as if the sender had sent it just before a reset; its payload slots are given by the test
  bit craft_armed;
  logic [SLOT_W-1:0] craft_slots[FLIT_BEATS*PAY_SLOTS];
  logic [SLOT_KIND_W-1:0] craft_kinds[FLIT_BEATS*PAY_SLOTS];
  int unsigned crafted_count;
  logic [SEQ_W-1:0] crafted_seq;
  logic [SLOT_W-1:0] last_link;

  // a read request of the sender, found by its address, is given has_mask and two mask slots
  bit mask_read_armed;
  logic [ADDR_W-1:0] mask_read_addr;
  int unsigned mask_reads_done;

  // responses of the sender to the node ID remove_dst (-1 for none) are taken out of its
  // payload flits, for the source that the channel stands in for; each must carry no data
  int remove_dst;
  int unsigned removed_count;
  int unsigned removed_with_data;
  txn_hdr_t removed_headers[$];
  int unsigned carried_at[SEQ_SPACE];

  // a share of each grant in the sender's init flits is kept back for that source, leaving at
  // least grant_floor to the receiver
  int unsigned grant_share[NUM_CREDITS];
  int unsigned grant_floor;
  int unsigned grant_kept[NUM_CREDITS];

  // credit returns of the sender as it sent them, before any are taken out
  localparam int unsigned CREDIT_LSB = 28;
  localparam int unsigned SESSION_LSB = 76;
  logic [CREDIT_W-1:0] raw_credit[NUM_CREDITS];
  logic [CREDIT_W-1:0] raw_payload_credit[NUM_CREDITS];
  int unsigned credit_taken[NUM_CREDITS];
  longint unsigned raw_total[NUM_CREDITS];
  logic [2*EPOCH_W-1:0] raw_session;

  beat_entry_t line[$];
  beat_entry_t held;
  longint unsigned held_cycle;
  bit holding;
  bit first_in_reset;
  bit seq_known;
  logic [SEQ_W-1:0] seq_newest;
  logic [SEQ_W-1:0] seq_previous;
  bit previous_replayed;
  logic [NAK_W-1:0] nak_last;
  credit_vec_t credit_last;
  credit_vec_t credit_last_payload;
  int unsigned open_slots;
  logic open_vc;
  txn_hdr_t open_header;

  initial begin
    delay               = 100;
    extra_delay         = 0;
    drop_pct            = 0;
    flip_pct            = 0;
    fec_pct             = 0;
    dup_pct             = 0;
    init_drop_pct       = 0;
    init_dup_pct        = 0;
    init_drop_next      = 0;
    init_dup_next       = 0;
    field_pct           = 0;
    field_enable        = (1 << FIELD_COUNT) - 1;
    credit_loss_pct     = 0;
    credit_loss_payload = 0;
    straddle_drops      = 0;
    straddle_blackout   = 0;
    blackout            = 0;
    malform_mode        = MALFORM_OFF;
    malform_after       = 0;
    malform_vc          = 2;
    malform_opcode      = 16;
    straddle_seen       = 0;
    malformed_count     = 0;
    malformed_cycle     = NEVER;
    directive_hits      = 0;
    blackout_drops      = 0;
    hit_header          = '0;
    after_hit_header    = '0;
    after_hit_wanted    = 0;
    flits_in            = 0;
    flits_dropped       = 0;
    flits_flipped       = 0;
    flits_fec           = 0;
    flits_duplicated    = 0;
    beats_out           = 0;
    flits_truncated     = 0;
    init_in             = 0;
    init_dropped        = 0;
    init_duplicated     = 0;
    foreach (field_flips[i]) field_flips[i] = 0;
    field_random_flips   = 0;
    credit_flits_lost[0] = 0;
    credit_flits_lost[1] = 0;
    credit_blank_lost    = 0;
    fresh_flits          = 0;
    replayed_flits       = 0;
    replay_runs          = 0;
    replay_wraps         = 0;
    nak_changes          = 0;
    request_headers      = 0;
    response_headers     = 0;
    credit_changes       = 0;
    holding              = 0;
    first_in_reset       = 0;
    injected_count       = 0;
    injected_data        = 0;
    injected_beside_request = 0;
    craft_armed          = 0;
    crafted_count        = 0;
    crafted_seq          = '0;
    last_link            = '0;
    mask_read_armed      = 0;
    mask_read_addr       = '0;
    mask_reads_done      = 0;
    foreach (craft_slots[i]) begin
      craft_slots[i] = '0;
      craft_kinds[i] = SLOT_EMPTY;
    end
    raw_session          = '0;
    remove_dst           = -1;
    removed_count        = 0;
    removed_with_data    = 0;
    grant_floor          = 64;
    foreach (carried_at[i]) carried_at[i] = 0;
    foreach (grant_share[c]) begin
      grant_share[c] = 0;
      grant_kept[c]  = 0;
    end
    foreach (raw_credit[c]) begin
      raw_credit[c]         = '0;
      raw_payload_credit[c] = '0;
      credit_taken[c]       = 0;
      raw_total[c]          = 0;
    end
    forget_stream();
  end

  function automatic void forget_stream();
    seq_known           = 0;
    previous_replayed   = 0;
    nak_last            = '0;
    credit_last         = '0;
    credit_last_payload = '0;
    open_slots          = 0;
    open_vc             = VC_REQ;
  endfunction

  function automatic void add_directive(action_e action, logic [SEQ_W-1:0] seq, bit replay_only,
                                        int unsigned skip, int unsigned times);
    directive_t directive;
    directive.action      = action;
    directive.seq         = seq;
    directive.replay_only = replay_only;
    directive.skip        = skip;
    directive.times       = times;
    directives.push_back(directive);
  endfunction

  function automatic void add_drop(logic [SEQ_W-1:0] seq, int unsigned skip, int unsigned times);
    add_directive(ACT_DROP, seq, 0, skip, times);
  endfunction

  function automatic void add_corrupt(logic [SEQ_W-1:0] seq, int unsigned skip, int unsigned times);
    add_directive(ACT_CORRUPT, seq, 0, skip, times);
  endfunction

  // the flit arrives intact with the uncorrectable-FEC flag on its last beat
  function automatic void add_fec(logic [SEQ_W-1:0] seq, int unsigned skip, int unsigned times);
    add_directive(ACT_FEC, seq, 0, skip, times);
  endfunction

  // hits only transmissions that the sender replays
  function automatic void add_replay_drop(logic [SEQ_W-1:0] seq, int unsigned times);
    add_directive(ACT_DROP, seq, 1, 0, times);
  endfunction

  function automatic int unsigned directives_left();
    int unsigned left;
    left = 0;
    foreach (directives[i]) left += directives[i].times;
    return left;
  endfunction

  // The helpers below that read only their arguments are kept as calls, because Verilator
  // would otherwise copy them into every call site of the clocked block, making one C++
  // function of several megabytes per channel.
  function automatic int unsigned slot_offset(int unsigned beat_index, int unsigned slot);
    /*verilator no_inline_task*/
    return (beat_index == 0 ? slot + 1 : slot) * SLOT_W;
  endfunction

  function automatic logic [SLOT_MAP_W-1:0] slot_map_of(
      logic [BEAT_W-1:0] beat0, logic [BEAT_W-1:0] beat1, int unsigned beat_index);
    /*verilator no_inline_task*/
    if (beat_index == 0) return beat0[MAP0_LSB+:SLOT_MAP_W];
    return beat1[TRAILER_LSB+:SLOT_MAP_W];
  endfunction

  function automatic logic [SLOT_W-1:0] payload_at(logic [BEAT_W-1:0] beat0,
                                                   logic [BEAT_W-1:0] beat1, int unsigned index);
    /*verilator no_inline_task*/
    logic [BEAT_W-1:0] beat;
    beat = (index < PAY_SLOTS ? beat0 : beat1) >> slot_offset(index / PAY_SLOTS, index % PAY_SLOTS);
    return beat[SLOT_W-1:0];
  endfunction

  function automatic txn_hdr_t header_at(logic [BEAT_W-1:0] beat0, logic [BEAT_W-1:0] beat1,
                                         int unsigned beat_index, int unsigned slot);
    /*verilator no_inline_task*/
    logic [BEAT_W-1:0] beat;
    beat = (beat_index == 0 ? beat0 : beat1) >> slot_offset(beat_index, slot);
    return txn_hdr_t'(beat[SLOT_W-1:0]);
  endfunction

  // mask slots follow has_mask and chunks follow has_data, each flag on its own
  function automatic int unsigned slots_after_header(txn_hdr_t header);
    /*verilator no_inline_task*/
    int unsigned count;
    count = header.has_mask ? MASK_SLOTS : 0;
    if (header.has_data) count += int'(header.last_chunk) - int'(header.first_chunk) + 1;
    return count;
  endfunction

  // slots of a fresh payload flit: headers, tags and a response left open at its end
  function automatic void follow_slots(logic [BEAT_W-1:0] beat0, logic [BEAT_W-1:0] beat1,
                                       logic [SEQ_W-1:0] seq);
    for (int unsigned beat_index = 0; beat_index < FLIT_BEATS; beat_index++) begin
      logic [SLOT_MAP_W-1:0] map;
      map = slot_map_of(beat0, beat1, beat_index);
      for (int unsigned slot = 0; slot < PAY_SLOTS; slot++) begin
        txn_hdr_t header;
        if (open_slots != 0) begin
          open_slots--;
          continue;
        end
        if (slot_kind(map, slot) != SLOT_HEADER) continue;
        header      = header_at(beat0, beat1, beat_index, slot);
        open_slots  = slots_after_header(header);
        open_vc     = header.vc;
        open_header = header;
        if ($test$plusargs("trace_tags"))
          $display(
              "[%0d] chan %0d seq %0d beat %0d slot %0d vc %0d op %h tag %0d addr %h",
              cycle,
              DIRECTION,
              seq,
              beat_index,
              slot,
              header.vc,
              header.opcode,
              header.tag,
              header.addr
          );
        credits_sent[SENDER][header.vc == VC_REQ ? CR_REQ_HDR : CR_RSP_HDR]++;
        if (header.has_data)
          credits_sent[SENDER][header.vc == VC_REQ ? CR_REQ_DATA : CR_RSP_DATA]++;
        if (header.vc == VC_REQ) begin
          request_headers++;
          if (tag_busy[SENDER][header.tag]) begin
            tag_reuse_errors++;
            tb_error($sformatf(
                     "node %0d sent tag %0d again before its response came back", SENDER, header.tag
                     ));
          end
          tag_busy[SENDER][header.tag] = 1;
        end else begin
          response_headers++;
          tag_busy[RECEIVER][header.tag] = 0;
        end
      end
    end
    if (open_slots != 0 && open_vc == VC_RSP) begin
      straddle_seen++;
      // the response that an aimed drop or cut hits
      if (straddle_drops != 0 || straddle_blackout) begin
        straddle_seq    = seq;
        straddle_header = open_header;
        straddle_cycle  = cycle;
      end
      if (straddle_drops != 0) begin
        add_drop(seq + 1'b1, 0, straddle_drops);
        straddle_drops = 0;
      end
      if (straddle_blackout) begin
        straddle_blackout = 0;
        blackout          = 1;
      end
    end
  endfunction

  // sequence, replay, nak and credit bookkeeping of the sender's stream
  function automatic bit follow_stream(logic [BEAT_W-1:0] beat0, logic [BEAT_W-1:0] beat1);
    link_hdr_t link;
    bit fresh;
    link  = link_hdr_t'(beat0[SLOT_W-1:0]);
    fresh = 0;
    if (link.kind == FLIT_INIT) begin
      init_in++;
      forget_stream();
      ack_known[RECEIVER]    = 0;
      ack_arrivals[RECEIVER] = {};
      foreach (tag_busy[SENDER][tag]) tag_busy[SENDER][tag] = 0;
      foreach (credits_sent[SENDER][c]) credits_sent[SENDER][c] = 0;
      if (link.epoch != '0) begin
        bit known;
        known = 0;
        foreach (init_epochs[i]) if (init_epochs[i] == link.epoch) known = 1;
        if (!known) init_epochs.push_back(link.epoch);
      end
      return 0;
    end
    if (link.nak != nak_last) nak_changes++;
    nak_last = link.nak;
    if (link.credit != credit_last) credit_changes++;
    if (link.kind != FLIT_PAYLOAD) return 0;
    fresh = !seq_known || link.seq == seq_newest + 1'b1;
    if (fresh) begin
      fresh_flits++;
      seq_known                     = 1;
      seq_newest                    = link.seq;
      seq_sent_at[SENDER][link.seq] = cycle;
      unacked_count(link.seq);
    end else begin
      replayed_flits++;
      if (!previous_replayed || link.seq != seq_previous + 1'b1) replay_runs++;
      if (previous_replayed && seq_previous == '1 && link.seq == '0) replay_wraps++;
    end
    seq_previous      = link.seq;
    previous_replayed = !fresh;
    return fresh;
  endfunction

  // flits of the sender not yet acknowledged at its receive port
  function automatic void unacked_count(logic [SEQ_W-1:0] seq);
    logic [SEQ_W-1:0] unacked;
    while (ack_arrivals[SENDER].size() != 0 && ack_arrivals[SENDER][0].due <= cycle) begin
      ack_at_rx[SENDER] = ack_arrivals[SENDER][0].ack;
      void'(ack_arrivals[SENDER].pop_front());
    end
    unacked = seq - ack_at_rx[SENDER];
    if (unacked < SEQ_SPACE / 2 && unacked > unacked_max[SENDER]) unacked_max[SENDER] = unacked;
  endfunction

  // acks in this flit reach the receiver's flits at their due cycle
  function automatic void follow_acks(logic [BEAT_W-1:0] beat0, longint unsigned due);
    link_hdr_t link;
    logic [SEQ_W-1:0] seq;
    link = link_hdr_t'(beat0[SLOT_W-1:0]);
    if (link.kind == FLIT_INIT) return;
    if (!ack_known[RECEIVER]) begin
      ack_known[RECEIVER] = 1;
      ack_at_rx[RECEIVER] = link.ack;
    end
    ack_arrivals[RECEIVER].push_back('{due: due, ack: link.ack});
    seq = ack_at_rx[RECEIVER];
    // round trip of the newest flit this ack frees
    if (link.ack != seq && SEQ_W'(link.ack - seq) < SEQ_SPACE / 2) begin
      longint unsigned sent;
      sent = seq_sent_at[RECEIVER][link.ack];
      if (sent != 0 && sent < due && due - sent > ack_round_trip_max[RECEIVER])
        ack_round_trip_max[RECEIVER] = due - sent;
    end
  endfunction

  function automatic void flip_bit(inout logic [BEAT_W-1:0] beat0, inout logic [BEAT_W-1:0] beat1,
                                   input int unsigned beat_index, input int unsigned position);
    if (beat_index == 0) beat0[position] = ~beat0[position];
    else beat1[position] = ~beat1[position];
  endfunction

  // one bit of the chosen field, so the CRC catches it
  function automatic void flip_field(inout logic [BEAT_W-1:0] beat0, inout logic [BEAT_W-1:0] beat1,
                                     input field_e field);
    int unsigned pick;
    int unsigned headers[$];
    if (field == FIELD_TXN_HEADER) begin
      for (int unsigned beat_index = 0; beat_index < FLIT_BEATS; beat_index++) begin
        logic [SLOT_MAP_W-1:0] map;
        map = slot_map_of(beat0, beat1, beat_index);
        for (int unsigned slot = 0; slot < PAY_SLOTS; slot++)
        if (slot_kind(map, slot) == SLOT_HEADER)
          headers.push_back(beat_index * BEAT_W + slot_offset(beat_index, slot));
      end
      if (headers.size() == 0) field = FIELD_LINK_HEADER;
    end
    field_flips[field]++;
    flits_flipped++;
    case (field)
      FIELD_LINK_HEADER: flip_bit(beat0, beat1, 0, $urandom % (MAP0_LSB + SLOT_MAP_W));
      FIELD_SLOT_MAP: begin
        pick = $urandom % (2 * SLOT_MAP_W);
        if (pick < SLOT_MAP_W) flip_bit(beat0, beat1, 0, MAP0_LSB + pick);
        else flip_bit(beat0, beat1, 1, TRAILER_LSB + pick - SLOT_MAP_W);
      end
      FIELD_TXN_HEADER: begin
        pick = headers[$urandom%headers.size()] + $urandom % SLOT_W;
        flip_bit(beat0, beat1, pick / BEAT_W, pick % BEAT_W);
      end
      default: flip_bit(beat0, beat1, 1, CRC_LSB + $urandom % CRC_W);
    endcase
  endfunction

  function automatic field_e random_field();
    for (int tries = 0; tries < 32; tries++) begin
      int unsigned field;
      field = $urandom % FIELD_COUNT;
      if (field_enable[field]) return field_e'(field);
    end
    return FIELD_CRC;
  endfunction

  // break the slot rules of a fresh payload flit and give it a good CRC again
  function automatic bit malform(inout logic [BEAT_W-1:0] beat0, inout logic [BEAT_W-1:0] beat1);
    int unsigned candidates[$];
    int unsigned pick;
    int unsigned beat_index;
    int unsigned slot;
    int unsigned pending;
    int unsigned report;
    txn_hdr_t owners[FLIT_BEATS*PAY_SLOTS];
    txn_hdr_t owner;
    malformed_flit_t record;
    record.good0 = beat0;
    record.good1 = beat1;
    // a link header of unknown kind is cause 7 at slot 0
    if (malform_mode == MALFORM_LINK_KIND) begin
      beat0[1:0]            = 2'd3;
      beat1[CRC_LSB+:CRC_W] = acg_zlib_crc32({beat1[CRC_LSB-1:0], beat0});
      expect_cause          = 7;
      expect_slot           = 0;
      expect_data           = beat0[SLOT_W-1:0];
      malformed_slot        = 0;
      malformed_owner       = '0;
      record.bad0           = beat0;
      record.bad1           = beat1;
      malformed_flits.push_back(record);
      return 1;
    end
    // a read request given an opcode outside the request set still parses, so the completer
    // answers it with SLVERR and the flit is not malformed
    if (malform_mode == MALFORM_OPCODE) return unknown_opcode(beat0, beat1, record);
    // a copy of a read request in an empty slot of beat 1 breaks no slot rule, so only the
    // receiver's credit count can catch it
    if (malform_mode == MALFORM_EXTRA_HEADER) return extra_header(beat0, beat1, record);
    pending = open_slots;
    owner   = open_header;
    for (int unsigned index = 0; index < FLIT_BEATS * PAY_SLOTS; index++) begin
      logic [SLOT_KIND_W-1:0] kind;
      bit starts;
      bit wanted;
      beat_index = index / PAY_SLOTS;
      slot       = index % PAY_SLOTS;
      kind       = slot_kind(slot_map_of(beat0, beat1, beat_index), slot);
      starts     = pending == 0 && kind == SLOT_HEADER;
      if (starts) owner = header_at(beat0, beat1, beat_index, slot);
      wanted = (malform_vc > 1 || owner.vc == malform_vc[0]) &&
          (malform_opcode > 15 || owner.opcode == OPCODE_W'(malform_opcode));
      case (malform_mode)
        MALFORM_KIND3: if (kind != SLOT_EMPTY && wanted) candidates.push_back(index);
        MALFORM_GAP:   if (kind == SLOT_DATA && wanted) candidates.push_back(index);
        // a header whose transaction ends inside this flit, with a slot after its own
        default: begin
          if (starts && wanted && index + slots_after_header(owner) < FLIT_BEATS * PAY_SLOTS - 1)
            candidates.push_back(index);
        end
      endcase
      if (pending != 0) pending--;
      else if (starts) pending = slots_after_header(owner);
      owners[index] = owner;
    end
    if (candidates.size() == 0) return 0;
    pick            = candidates[$urandom%candidates.size()];
    beat_index      = pick / PAY_SLOTS;
    slot            = pick % PAY_SLOTS;
    malformed_slot  = pick;
    malformed_owner = owners[pick];
    case (malform_mode)
      MALFORM_KIND3, MALFORM_GAP: begin
        logic [SLOT_KIND_W-1:0] kind;
        kind = (malform_mode == MALFORM_KIND3) ? 2'd3 : SLOT_EMPTY;
        if (beat_index == 0) beat0[MAP0_LSB+slot*SLOT_KIND_W+:SLOT_KIND_W] = kind;
        else beat1[TRAILER_LSB+slot*SLOT_KIND_W+:SLOT_KIND_W] = kind;
        expect_cause = (malform_mode == MALFORM_KIND3) ? 1 : 3;
        report       = pick;
      end
      default: begin
        txn_hdr_t header;
        int unsigned offset;
        offset = slot_offset(beat_index, slot);
        header = header_at(beat0, beat1, beat_index, slot);
        // one data slot fewer or one more than the slot map carries
        if (header.has_data && header.last_chunk > header.first_chunk) begin
          report            = pick + slots_after_header(header);
          expect_cause      = 2;
          header.last_chunk = header.last_chunk - 1'b1;
        end else if (header.has_data) begin
          report          = pick + 1;
          expect_cause    = 2;
          header.has_data = 1'b0;
          header.has_mask = 1'b0;
        end else begin
          report = pick + 1;
          expect_cause = (slot_kind(slot_map_of(beat0, beat1, report / PAY_SLOTS),
                                    report % PAY_SLOTS) == SLOT_HEADER) ? 4 : 3;
          header.has_data = 1'b1;
          header.first_chunk = '0;
          header.last_chunk = '0;
        end
        if (beat_index == 0) beat0[offset+:SLOT_W] = header;
        else beat1[offset+:SLOT_W] = header;
      end
    endcase
    expect_slot           = report + 1;
    expect_data           = payload_at(beat0, beat1, report);
    beat1[CRC_LSB+:CRC_W] = acg_zlib_crc32({beat1[CRC_LSB-1:0], beat0});
    record.bad0           = beat0;
    record.bad1           = beat1;
    malformed_flits.push_back(record);
    return 1;
  endfunction

  // first run of need empty slots outside every transaction, starting in a beat that is not
  // barred; the carried slots belong to a transaction open from the previous flit
  function automatic int unsigned empty_run(logic [BEAT_W-1:0] beat0, logic [BEAT_W-1:0] beat1,
                                            int unsigned carried, int unsigned need,
                                            bit [FLIT_BEATS-1:0] barred);
    /*verilator no_inline_task*/
    int unsigned pending;
    pending = carried;
    for (int unsigned index = 0; index < FLIT_BEATS * PAY_SLOTS; index++) begin
      int unsigned beat_index;
      int unsigned slot;
      logic [SLOT_KIND_W-1:0] kind;
      bit room;
      beat_index = index / PAY_SLOTS;
      slot = index % PAY_SLOTS;
      kind = slot_kind(slot_map_of(beat0, beat1, beat_index), slot);
      if (pending != 0) begin
        pending--;
        continue;
      end
      if (kind == SLOT_HEADER)
        pending = slots_after_header(header_at(beat0, beat1, beat_index, slot));
      if (kind != SLOT_EMPTY || barred[beat_index]) continue;
      if (index + need > FLIT_BEATS * PAY_SLOTS) break;
      room = 1;
      for (int unsigned k = 0; k < need; k++)
        if (slot_kind(slot_map_of(beat0, beat1, (index + k) / PAY_SLOTS), (index + k) % PAY_SLOTS)
            != SLOT_EMPTY)
          room = 0;
      if (room) return index;
    end
    return FLIT_BEATS * PAY_SLOTS;
  endfunction

  // the first run of empty slots that takes the next queued transaction whole, outside any
  // transaction of the sender and in a beat where no header of its channel starts
  function automatic bit inject(inout logic [BEAT_W-1:0] beat0, inout logic [BEAT_W-1:0] beat1,
                                input int unsigned carried);
    injection_t item;
    int unsigned need;
    int unsigned pending;
    int unsigned start;
    bit [FLIT_BEATS-1:0] rsp_start;
    bit [FLIT_BEATS-1:0] req_start;
    item = inject_queue[0];
    need = 1 + item.chunks;
    pending = carried;
    rsp_start = '0;
    req_start = '0;
    for (int unsigned index = 0; index < FLIT_BEATS * PAY_SLOTS; index++) begin
      int unsigned beat_index;
      int unsigned slot;
      beat_index = index / PAY_SLOTS;
      slot = index % PAY_SLOTS;
      if (pending != 0) begin
        pending--;
      end else if (slot_kind(slot_map_of(beat0, beat1, beat_index), slot) == SLOT_HEADER) begin
        txn_hdr_t header;
        header = header_at(beat0, beat1, beat_index, slot);
        if (header.vc == VC_RSP) rsp_start[beat_index] = 1;
        else req_start[beat_index] = 1;
        pending = slots_after_header(header);
      end
    end
    start = empty_run(beat0, beat1, carried, need,
                      item.header[0] == VC_RSP ? rsp_start : req_start);
    if (start == FLIT_BEATS * PAY_SLOTS) return 0;
    for (int unsigned k = 0; k < need; k++) begin
      int unsigned beat_index;
      int unsigned slot;
      logic [SLOT_W-1:0] contents;
      logic [SLOT_KIND_W-1:0] kind;
      beat_index = (start + k) / PAY_SLOTS;
      slot = (start + k) % PAY_SLOTS;
      contents = (k == 0) ? item.header : item.data[k-1];
      kind = (k == 0) ? SLOT_HEADER : SLOT_DATA;
      if (beat_index == 0) begin
        beat0[slot_offset(0, slot)+:SLOT_W] = contents;
        beat0[MAP0_LSB+slot*SLOT_KIND_W+:SLOT_KIND_W] = kind;
      end else begin
        beat1[slot_offset(1, slot)+:SLOT_W] = contents;
        beat1[TRAILER_LSB+slot*SLOT_KIND_W+:SLOT_KIND_W] = kind;
      end
    end
    beat1[CRC_LSB+:CRC_W] = acg_zlib_crc32({beat1[CRC_LSB-1:0], beat0});
    if (item.header[0] == VC_RSP && req_start[start/PAY_SLOTS]) injected_beside_request++;
    void'(inject_queue.pop_front());
    return 1;
  endfunction

  // returns of the credits that injected transactions used are taken out of the sender's
  // cumulative counters, and the CRC is computed again, inverted if it was bad before. A
  // return is taken out only past the credits that the receiver itself has used, so that the
  // receiver never sees more returned than it used, whichever transactions the sender frees
  // first
  function automatic void strip_returns(inout logic [BEAT_W-1:0] beat0,
                                        inout logic [BEAT_W-1:0] beat1);
    logic [1:0] kind;
    bit good;
    bit changed;
    logic [2*EPOCH_W-1:0] session;
    kind = beat0[1:0];
    good = beat1[CRC_LSB+:CRC_W] == acg_zlib_crc32({beat1[CRC_LSB-1:0], beat0});
    if (!good || kind == FLIT_INIT) return;
    session = beat0[SESSION_LSB+:2*EPOCH_W];
    // counters start again with every link session
    if (session != raw_session) begin
      raw_session = session;
      foreach (raw_credit[c]) begin
        raw_credit[c] = '0;
        raw_payload_credit[c] = '0;
        credit_taken[c] = 0;
        raw_total[c] = 0;
        credit_strip[SENDER][c] = 0;
        credit_give[SENDER][c] = 0;
      end
    end
    changed = 0;
    for (int c = 0; c < NUM_CREDITS; c++) begin
      logic [CREDIT_W-1:0] raw;
      logic [CREDIT_W-1:0] delta;
      longint unsigned excess;
      raw = beat0[CREDIT_LSB+c*CREDIT_W+:CREDIT_W];
      delta = raw - raw_credit[c];
      raw_credit[c] = raw;
      raw_total[c] += delta;
      if (kind == FLIT_PAYLOAD) raw_payload_credit[c] = raw;
      excess = raw_total[c] > credits_sent[RECEIVER][c] ?
          raw_total[c] - credits_sent[RECEIVER][c] : 0;
      if (excess > credit_strip[SENDER][c]) excess = credit_strip[SENDER][c];
      if (excess > credit_taken[c]) credit_taken[c] = int'(excess);
      if (credit_taken[c] != 0 || credit_give[SENDER][c] != 0) begin
        beat0[CREDIT_LSB+c*CREDIT_W+:CREDIT_W] = raw - CREDIT_W'(credit_taken[c]) +
            CREDIT_W'(credit_give[SENDER][c]);
        changed = 1;
      end
    end
    if (changed) beat1[CRC_LSB+:CRC_W] = acg_zlib_crc32({beat1[CRC_LSB-1:0], beat0});
  endfunction

  // grants of an init flit less the shares kept back
  function automatic void share_grants(inout logic [BEAT_W-1:0] beat0,
                                       inout logic [BEAT_W-1:0] beat1);
    bit changed;
    if (beat0[1:0] != FLIT_INIT) return;
    if (beat1[CRC_LSB+:CRC_W] != acg_zlib_crc32({beat1[CRC_LSB-1:0], beat0})) return;
    changed = 0;
    for (int c = 0; c < NUM_CREDITS; c++) begin
      int unsigned grant;
      int unsigned keep;
      if (grant_share[c] == 0) continue;
      grant = beat0[CREDIT_LSB+c*CREDIT_W+:CREDIT_W];
      keep = grant > grant_floor ? grant - grant_floor : 0;
      if (keep > grant_share[c]) keep = grant_share[c];
      grant_kept[c] = keep;
      beat0[CREDIT_LSB+c*CREDIT_W+:CREDIT_W] = CREDIT_W'(grant - keep);
      changed = 1;
    end
    if (changed) beat1[CRC_LSB+:CRC_W] = acg_zlib_crc32({beat1[CRC_LSB-1:0], beat0});
  endfunction

  // response headers to remove_dst become empty slots; a flit is counted once, when it is fresh
  function automatic void remove_responses(inout logic [BEAT_W-1:0] beat0,
                                           inout logic [BEAT_W-1:0] beat1,
                                           input int unsigned carried, input bit fresh);
    int unsigned pending;
    bit changed;
    if (beat0[1:0] != FLIT_PAYLOAD) return;
    if (beat1[CRC_LSB+:CRC_W] != acg_zlib_crc32({beat1[CRC_LSB-1:0], beat0})) return;
    pending = carried;
    changed = 0;
    for (int unsigned index = 0; index < FLIT_BEATS * PAY_SLOTS; index++) begin
      int unsigned beat_index;
      int unsigned slot;
      txn_hdr_t header;
      beat_index = index / PAY_SLOTS;
      slot = index % PAY_SLOTS;
      if (pending != 0) begin
        pending--;
        continue;
      end
      if (slot_kind(slot_map_of(beat0, beat1, beat_index), slot) != SLOT_HEADER) continue;
      header = header_at(beat0, beat1, beat_index, slot);
      pending = slots_after_header(header);
      if (header.vc != VC_RSP || header.dst != NODE_W'(remove_dst)) continue;
      if (pending != 0) begin
        if (fresh) removed_with_data++;
        continue;
      end
      if (beat_index == 0) beat0[MAP0_LSB+slot*SLOT_KIND_W+:SLOT_KIND_W] = SLOT_EMPTY;
      else beat1[TRAILER_LSB+slot*SLOT_KIND_W+:SLOT_KIND_W] = SLOT_EMPTY;
      changed = 1;
      if (fresh) begin
        removed_count++;
        removed_headers.push_back(header);
        credit_give[RECEIVER][CR_RSP_HDR]++;
      end
    end
    if (changed) beat1[CRC_LSB+:CRC_W] = acg_zlib_crc32({beat1[CRC_LSB-1:0], beat0});
  endfunction

  function automatic bit extra_header(inout logic [BEAT_W-1:0] beat0,
                                      inout logic [BEAT_W-1:0] beat1,
                                      inout malformed_flit_t record);
    int unsigned pending;
    int unsigned starts;
    int unsigned free_slot;
    bit have_read;
    txn_hdr_t copy;
    pending   = open_slots;
    have_read = 0;
    starts    = 0;
    for (int unsigned index = 0; index < FLIT_BEATS * PAY_SLOTS; index++) begin
      int unsigned beat_index;
      int unsigned slot;
      beat_index = index / PAY_SLOTS;
      slot       = index % PAY_SLOTS;
      if (pending != 0) begin
        pending--;
        continue;
      end
      if (slot_kind(slot_map_of(beat0, beat1, beat_index), slot) == SLOT_HEADER) begin
        txn_hdr_t header;
        header  = header_at(beat0, beat1, beat_index, slot);
        pending = slots_after_header(header);
        if (beat_index == 0 && header.vc == VC_REQ && header.opcode == OP_READ) begin
          have_read = 1;
          copy      = header;
        end
        if (beat_index == 1 && header.vc == VC_REQ) starts++;
      end
    end
    free_slot = empty_run(beat0, beat1, open_slots, 1, 2'b01);
    if (!have_read || starts != 0 || free_slot == FLIT_BEATS * PAY_SLOTS || pending != 0) return 0;
    free_slot -= PAY_SLOTS;
    // every slot after the copy is empty, as the slot rules want
    for (int unsigned slot = free_slot + 1; slot < PAY_SLOTS; slot++)
      if (slot_kind(slot_map_of(beat0, beat1, 1), slot) != SLOT_EMPTY) return 0;
    copy.tag = copy.tag ^ 9'h100;
    beat1[slot_offset(1, free_slot)+:SLOT_W]              = copy;
    beat1[TRAILER_LSB+free_slot*SLOT_KIND_W+:SLOT_KIND_W] = SLOT_HEADER;
    malformed_slot        = PAY_SLOTS + free_slot;
    malformed_owner       = copy;
    expect_cause          = 1;
    expect_slot           = PAY_SLOTS + free_slot + 1;
    expect_data           = copy;
    beat1[CRC_LSB+:CRC_W] = acg_zlib_crc32({beat1[CRC_LSB-1:0], beat0});
    record.bad0           = beat0;
    record.bad1           = beat1;
    malformed_flits.push_back(record);
    return 1;
  endfunction

  function automatic bit unknown_opcode(inout logic [BEAT_W-1:0] beat0,
                                        inout logic [BEAT_W-1:0] beat1,
                                        inout malformed_flit_t record);
    int unsigned pending;
    pending = open_slots;
    for (int unsigned index = 0; index < FLIT_BEATS * PAY_SLOTS; index++) begin
      int unsigned beat_index;
      int unsigned slot;
      int unsigned offset;
      txn_hdr_t header;
      beat_index = index / PAY_SLOTS;
      slot       = index % PAY_SLOTS;
      if (pending != 0) begin
        pending--;
        continue;
      end
      if (slot_kind(slot_map_of(beat0, beat1, beat_index), slot) != SLOT_HEADER) continue;
      header  = header_at(beat0, beat1, beat_index, slot);
      pending = slots_after_header(header);
      if (header.vc != VC_REQ || header.opcode != OP_READ) continue;
      header.opcode         = OPCODE_W'(malform_opcode);
      offset                = slot_offset(beat_index, slot);
      if (beat_index == 0) beat0[offset+:SLOT_W] = header;
      else beat1[offset+:SLOT_W] = header;
      malformed_slot        = index;
      malformed_owner       = header;
      expect_cause          = 1;
      expect_slot           = 0;
      expect_data           = header;
      beat1[CRC_LSB+:CRC_W] = acg_zlib_crc32({beat1[CRC_LSB-1:0], beat0});
      record.bad0           = beat0;
      record.bad1           = beat1;
      malformed_flits.push_back(record);
      return 1;
    end
    return 0;
  endfunction

  // link header fields from the interface specification
  localparam int unsigned LINK_KIND_LSB = 0;
  localparam int unsigned LINK_SEQ_LSB = 2;
  localparam int unsigned TXN_HAS_MASK = 94;

  // the made-up flit carries the sender's last link header fields, the next sequence number
  // and the slots that the test gave
  function automatic void craft_beats(output logic [BEAT_W-1:0] beat0,
                                      output logic [BEAT_W-1:0] beat1);
    beat0 = '0;
    beat1 = '0;
    beat0[SLOT_W-1:0] = last_link;
    beat0[LINK_KIND_LSB+:2] = FLIT_PAYLOAD;
    crafted_seq = seq_known ? seq_newest + 1'b1 : '0;
    beat0[LINK_SEQ_LSB+:SEQ_W] = crafted_seq;
    for (int unsigned index = 0; index < FLIT_BEATS * PAY_SLOTS; index++) begin
      int unsigned beat_index;
      int unsigned slot;
      beat_index = index / PAY_SLOTS;
      slot = index % PAY_SLOTS;
      if (beat_index == 0) begin
        beat0[slot_offset(0, slot)+:SLOT_W] = craft_slots[index];
        beat0[MAP0_LSB+slot*SLOT_KIND_W+:SLOT_KIND_W] = craft_kinds[index];
      end else begin
        beat1[slot_offset(1, slot)+:SLOT_W] = craft_slots[index];
        beat1[TRAILER_LSB+slot*SLOT_KIND_W+:SLOT_KIND_W] = craft_kinds[index];
      end
    end
    beat1[CRC_LSB+:CRC_W] = acg_zlib_crc32({beat1[CRC_LSB-1:0], beat0});
  endfunction

  // a read request header followed by two empty slots of the same flit takes them as its mask
  function automatic bit mask_read(inout logic [BEAT_W-1:0] beat0,
                                   inout logic [BEAT_W-1:0] beat1, input int unsigned carried);
    int unsigned pending;
    pending = carried;
    for (int unsigned index = 0; index + MASK_SLOTS < FLIT_BEATS * PAY_SLOTS; index++) begin
      int unsigned beat_index;
      int unsigned slot;
      txn_hdr_t header;
      logic [SLOT_W-1:0] raw;
      bit room;
      beat_index = index / PAY_SLOTS;
      slot = index % PAY_SLOTS;
      if (pending != 0) begin
        pending--;
        continue;
      end
      if (slot_kind(slot_map_of(beat0, beat1, beat_index), slot) != SLOT_HEADER) continue;
      header = header_at(beat0, beat1, beat_index, slot);
      pending = slots_after_header(header);
      if (header.vc != VC_REQ || header.opcode != OP_READ || header.addr != mask_read_addr ||
          header.has_mask || header.has_data)
        continue;
      room = 1;
      for (int unsigned k = 1; k <= MASK_SLOTS; k++)
        if (slot_kind(slot_map_of(beat0, beat1, (index + k) / PAY_SLOTS), (index + k) % PAY_SLOTS)
            != SLOT_EMPTY)
          room = 0;
      if (!room) continue;
      raw = header;
      raw[TXN_HAS_MASK] = 1'b1;
      if (beat_index == 0) beat0[slot_offset(0, slot)+:SLOT_W] = raw;
      else beat1[slot_offset(1, slot)+:SLOT_W] = raw;
      for (int unsigned k = 1; k <= MASK_SLOTS; k++) begin
        int unsigned at;
        logic [SLOT_W-1:0] mask;
        at = index + k;
        mask = {$urandom, $urandom, $urandom, $urandom};
        if (at / PAY_SLOTS == 0) begin
          beat0[slot_offset(0, at % PAY_SLOTS)+:SLOT_W] = mask;
          beat0[MAP0_LSB+(at%PAY_SLOTS)*SLOT_KIND_W+:SLOT_KIND_W] = SLOT_DATA;
        end else begin
          beat1[slot_offset(1, at % PAY_SLOTS)+:SLOT_W] = mask;
          beat1[TRAILER_LSB+(at%PAY_SLOTS)*SLOT_KIND_W+:SLOT_KIND_W] = SLOT_DATA;
        end
      end
      beat1[CRC_LSB+:CRC_W] = acg_zlib_crc32({beat1[CRC_LSB-1:0], beat0});
      return 1;
    end
    return 0;
  endfunction

  function automatic void push(beat_entry_t entry, longint unsigned arrival);
    longint unsigned due;
    due = arrival + delay + extra_delay;
    if (line.size() != 0 && line[line.size()-1].due >= due) due = line[line.size()-1].due + 1;
    entry.due = due;
    line.push_back(entry);
  endfunction

  // a whole flit, as sent, is impaired and queued
  function automatic void take_flit(beat_entry_t first, longint unsigned first_cycle,
                                    beat_entry_t second);
    link_hdr_t link;
    logic [BEAT_W-1:0] beat0;
    logic [BEAT_W-1:0] beat1;
    bit fresh;
    bit drop;
    bit dup;
    bit fec;
    bit corrupt;
    bit damaged;
    bit credit_new;
    bit blank;
    int unsigned flip_beat;
    int unsigned carried;
    beat0 = first.data;
    beat1 = second.data;
    link  = link_hdr_t'(beat0[SLOT_W-1:0]);
    flits_in++;

    // random impairments, drawn in a fixed order per flit
    drop      = chance(drop_pct);
    dup       = chance(dup_pct);
    flip_beat = chance(flip_pct) ? 1 + ($urandom % 2) : 0;
    fec       = chance(fec_pct);
    corrupt   = 0;
    damaged   = 0;
    if (link.kind == FLIT_INIT) begin
      if (chance(init_drop_pct)) drop = 1;
      if (chance(init_dup_pct)) dup = 1;
      // the next init flits are dropped, then the ones after them duplicated
      if (init_drop_next != 0) begin
        init_drop_next--;
        drop = 1;
        dup  = 0;
      end else if (init_dup_next != 0) begin
        init_dup_next--;
        drop = 0;
        dup  = 1;
      end
    end

    // credit returns in a flit that the receiver then loses
    credit_new = link.credit != (credit_loss_payload ? credit_last_payload : credit_last);
    blank      = slot_map_of(beat0, beat1, 0) == '0 && slot_map_of(beat0, beat1, 1) == '0;
    if (link.kind != FLIT_INIT && credit_loss_pct != 0 && credit_new &&
        (!credit_loss_payload || link.kind == FLIT_PAYLOAD) && chance(
            credit_loss_pct
        )) begin
      corrupt = 1;
      credit_flits_lost[link.kind==FLIT_PAYLOAD]++;
      if (link.kind == FLIT_PAYLOAD && blank) credit_blank_lost++;
    end

    // the made-up flit goes directly ahead of the init flit, with the sequence number that
    // the sender would have used next
    if (link.kind == FLIT_INIT && craft_armed) begin
      beat_entry_t made0;
      beat_entry_t made1;
      craft_beats(made0.data, made1.data);
      made0.last = 1'b0;
      made0.fec  = 1'b0;
      made1.last = 1'b1;
      made1.fec  = 1'b0;
      push(made0, first_cycle - 2);
      push(made1, first_cycle - 1);
      craft_armed = 0;
      crafted_count++;
      $display("[%0d] channel into node %0d: made-up flit seq %0d put ahead of an init flit",
               cycle, RECEIVER, crafted_seq);
    end

    carried = open_slots;
    fresh = follow_stream(beat0, beat1);
    if (link.kind != FLIT_INIT) credit_last = link.credit;
    if (link.kind == FLIT_PAYLOAD) credit_last_payload = link.credit;
    strip_returns(beat0, beat1);
    share_grants(beat0, beat1);
    if (remove_dst >= 0 && link.kind == FLIT_PAYLOAD) begin
      // a replay starts with the slots its flit carried when it was fresh
      if (fresh) carried_at[link.seq] = carried;
      remove_responses(beat0, beat1, carried_at[link.seq], fresh);
    end

    // aimed at one sequence number
    if (link.kind == FLIT_PAYLOAD) begin
      bit hit;
      hit = 0;
      foreach (directives[i]) begin
        if (directives[i].times == 0 || directives[i].seq != link.seq) continue;
        if (directives[i].replay_only && fresh) continue;
        if (directives[i].skip != 0) begin
          directives[i].skip--;
          continue;
        end
        directives[i].times--;
        directive_hits++;
        hit = 1;
        if (directives[i].action == ACT_DROP) drop = 1;
        else if (directives[i].action == ACT_FEC) fec = 1;
        else corrupt = 1;
      end
      if (hit) begin
        hit_header       = beat0[SLOT_W-1:0];
        after_hit_wanted = 1;
      end else if (after_hit_wanted) begin
        after_hit_header = beat0[SLOT_W-1:0];
        after_hit_wanted = 0;
      end
    end

    // a malformed flit must arrive, so it is not dropped or damaged otherwise
    if (fresh && malform_mode != MALFORM_OFF) begin
      logic [BEAT_W-1:0] bad0;
      logic [BEAT_W-1:0] bad1;
      bad0 = beat0;
      bad1 = beat1;
      if (malform_after != 0) begin
        malform_after--;
      end else if (malform(bad0, bad1)) begin
        malformed_count++;
        malformed_cycle = cycle;
        malformed_seq   = link.seq;
        malform_mode    = MALFORM_OFF;
        $display("[%0d] channel into node %0d: flit seq %0d malformed at payload slot %0d", cycle,
                 RECEIVER, link.seq, malformed_slot);
        $display("  in a transaction on channel %0d, opcode %h, tag %0d, address %h",
                 malformed_owner.vc, malformed_owner.opcode, malformed_owner.tag,
                 malformed_owner.addr);
        follow_slots(beat0, beat1, link.seq);
        beat0     = bad0;
        beat1     = bad1;
        drop      = 0;
        dup       = 0;
        fec       = 0;
        corrupt   = 0;
        flip_beat = 0;
        fresh     = 0;
      end
    end
    if (fresh) follow_slots(beat0, beat1, link.seq);
    if (fresh && mask_read_armed && mask_read(beat0, beat1, carried)) begin
      mask_read_armed = 0;
      mask_reads_done++;
      drop      = 0;
      dup       = 0;
      fec       = 0;
      corrupt   = 0;
      flip_beat = 0;
      $display("[%0d] channel into node %0d: read at %h given has_mask in flit seq %0d", cycle,
               RECEIVER, mask_read_addr, link.seq);
    end
    while (fresh && inject_queue.size() != 0) begin
      bit has_data;
      logic header_vc;
      has_data = inject_queue[0].chunks != 0;
      header_vc = inject_queue[0].header[0];
      if (!inject(beat0, beat1, carried)) break;
      injected_count++;
      if (has_data) injected_data++;
      injected_seq.push_back(link.seq);
      if (header_vc == VC_RSP) begin
        credit_strip[RECEIVER][CR_RSP_HDR]++;
        if (has_data) credit_strip[RECEIVER][CR_RSP_DATA]++;
      end else begin
        credit_strip[RECEIVER][CR_REQ_HDR]++;
        if (has_data) credit_strip[RECEIVER][CR_REQ_DATA]++;
      end
      $display("[%0d] channel into node %0d: %s put into flit seq %0d", cycle, RECEIVER,
               header_vc == VC_RSP ? "response" : "request", link.seq);
    end

    if (blackout) begin
      drop = 1;
      blackout_drops++;
    end
    if (flip_beat != 0) begin
      flits_flipped++;
      flip_bit(beat0, beat1, flip_beat - 1, $urandom % BEAT_W);
    end
    if (field_pct != 0 && chance(field_pct)) begin
      field_random_flips++;
      flip_field(beat0, beat1, random_field());
      damaged = 1;
    end
    if (corrupt) flip_field(beat0, beat1, FIELD_CRC);
    if (fec) flits_fec++;
    if (drop) begin
      flits_dropped++;
      if (link.kind == FLIT_INIT) init_dropped++;
      return;
    end

    first.data  = beat0;
    second.data = beat1;
    second.fec  = fec;
    if (link.kind != FLIT_INIT) last_link = beat0[SLOT_W-1:0];
    push(first, first_cycle);
    push(second, cycle);
    // the receiver takes nothing from a flit that fails its CRC or carries the FEC flag
    if (flip_beat == 0 && !damaged && !corrupt && !fec)
      follow_acks(first.data, line[line.size()-1].due);
    if (dup) begin
      flits_duplicated++;
      if (link.kind == FLIT_INIT) init_duplicated++;
      push(first, cycle);
      push(second, cycle);
    end
  endfunction

  always @(posedge i_clk) begin
    // a sender reset between the two beats leaves half a flit on the wire
    if (!i_src_rst_n && holding) begin
      holding = 0;
      flits_truncated++;
      push(held, held_cycle);
    end
    if (i_valid) begin
      beat_entry_t entry;
      entry.data = i_data;
      entry.last = i_last;
      entry.fec  = 1'b0;
      if (!i_last) begin
        if (holding) push(held, held_cycle);
        held       = entry;
        held_cycle = cycle;
        holding    = 1;
      end else if (holding) begin
        holding = 0;
        take_flit(held, held_cycle, entry);
      end else begin
        push(entry, cycle);
      end
    end

    if (line.size() != 0 && line[0].due <= cycle) begin
      beat_entry_t entry;
      entry = line.pop_front();
      // a receiver reset that ends between the two beats cuts the flit as well
      if (!entry.last) first_in_reset = !i_dst_rst_n;
      else if (first_in_reset && i_dst_rst_n) flits_truncated++;
      o_valid   <= 1'b1;
      o_data    <= entry.data;
      o_last    <= entry.last;
      o_fec_err <= entry.fec;
      beats_out++;
    end else begin
      o_valid   <= 1'b0;
      o_fec_err <= 1'b0;
    end
  end

  initial begin
    o_valid   = 1'b0;
    o_data    = '0;
    o_last    = 1'b0;
    o_fec_err = 1'b0;
  end

endmodule
