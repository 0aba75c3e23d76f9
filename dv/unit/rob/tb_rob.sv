module tb_rob;
  import acg_pkg::*;

  localparam int unsigned ID_W = AXI_ID_MAX_W;
  localparam int unsigned NUM_IDS = 1 << ID_W;
  localparam int unsigned TICK = 256;

  localparam int KIND_READ = 0;
  localparam int KIND_WRITE = 1;
  localparam int KIND_ATOMIC = 2;
  localparam int KIND_ATOMIC_STORE = 3;
  localparam int KIND_READ_MISS = 4;
  localparam int KIND_WRITE_MISS = 5;
  localparam int KIND_ATOMIC_ILLEGAL = 6;

  localparam int OUT_PENDING = 0;
  localparam int OUT_RESPONDED = 1;
  localparam int OUT_FAILED = 2;
  localparam int OUT_FUZZY = 3;
  localparam int OUT_LOCAL = 4;
  localparam int OUT_RACED = 5;

  // one piece as the model sees it
  class Piece;
    int num;
    int kind;
    int id;
    int tag;
    int gen;
    bit needs_granule;
    int start;
    int size;
    int beats;
    bit last_piece;
    bit on_r;
    bit on_b;
    bit local_err;
    int local_resp;
    int first_chunk;
    int last_chunk;
    bit has_data;
    int resp;
    logic [SLOT_W-1:0] chunk[BLOCK_CHUNKS];
    longint alloc_cycle;
    bit allocated;
    bit scripted;
    bit withheld;
    int outcome;
    int race_result;
    bit header_sent;
    bit data_complete;
    longint ready_cycle;
    longint hdr_cycle;
    longint data_end_cycle;
    int stamp;
    longint first_rvalid;
    int r_beat;
    bit r_zeroed;
    bit r_done;
    bit b_done;
    bit missing_word1;
    bit link_failed;
    bit timed_out;
    bit rsp_sent;
    int dst;
    bit counted;
    bit released;
    bit stale_sent;
    Piece prev_owner;
  endclass

  // one response on the wire
  class Txn;
    txn_hdr_t hdr;
    Piece piece;
    bit late;
    longint due;
  endclass

  logic clk = 1'b0;
  logic rst_n;
  longint cycle = 0;
  int errors = 0;

  // dut ports
  logic o_tag_valid;
  logic [TAG_W-1:0] o_tag;
  logic [GEN_W-1:0] o_tag_gen;
  logic o_granule_valid;
  logic [ROB_GRANULE_W-1:0] o_granule;
  logic i_alloc_valid;
  alloc_t i_alloc;
  logic i_rsp_hdr_valid;
  txn_hdr_t i_rsp_hdr;
  slot_info_vec_t i_rsp_info;
  logic [PAY_W-1:0] i_slots;
  logic o_s_rvalid;
  logic [ID_W-1:0] o_s_rid;
  logic [AXI_DATA_W-1:0] o_s_rdata;
  logic [AXI_RESP_W-1:0] o_s_rresp;
  logic o_s_rlast;
  logic i_s_rready;
  logic o_s_bvalid;
  logic [ID_W-1:0] o_s_bid;
  logic [AXI_RESP_W-1:0] o_s_bresp;
  logic i_s_bready;
  logic o_credit_rsp_hdr;
  logic o_credit_rsp_data;
  logic [15:0] i_tag_timeout;
  logic i_link_reset;
  logic o_timeout;
  logic o_late_rsp;
  logic o_release_valid;
  logic [TAG_W-1:0] o_release_tag;
  logic [NODE_W-1:0] o_release_dst;
  logic o_release_write;

  // settings
  string test_name;
  int seed;
  int max_cycles;
  int n_bursts;
  int num_ids;
  int p_alloc;
  int p_err;
  int p_miss;
  int p_write;
  int p_atomic;
  int p_multi;
  int p_late;
  int p_withhold;
  int timeout_ticks;
  int min_delay;
  int max_delay;
  int gap;
  int idle;
  int rbp;
  int bbp;
  int short_mode;
  int max_outstanding;
  int link_reset_at;
  int in_order;
  int p_trunc;
  int reset_at;
  int link_reset_open;
  int straddle;
  int rsp_data_grant;
  int stall_limit;
  int link_reset_hdr;

  // model state
  Piece to_alloc[$];
  Piece all_pieces[$];
  Txn waiting[$];
  Txn ready[$];
  Piece rq[NUM_IDS][$];
  Piece bq[NUM_IDS][$];
  int outstanding = 0;
  int piece_count = 0;
  bit delivery_paused = 1'b0;
  longint last_link_reset = -100;
  longint last_hdr = -100;
  longint last_progress = 0;

  // response-data credits of the peer, when a grant is set
  int data_avail = 0;

  // beat builder state
  Txn open_txn;
  int open_next;
  longint pause_until = 0;

  // counters
  longint hdr_sent = 0;
  longint data_hdr_sent = 0;
  longint hdr_credits = 0;
  longint data_credits = 0;
  longint hdr_credits_old = 0;
  longint data_credits_old = 0;
  longint late_expected = 0;
  longint late_seen = 0;
  longint timeouts_seen = 0;
  longint releases_seen = 0;
  longint late_releases = 0;
  Piece tag_owner[NUM_TAGS];
  bit watch_tag[NUM_TAGS];
  longint race_lost = 0;
  longint race_meets = 0;
  longint dr5_meets = 0;
  longint r_beats = 0;
  longint r_errors = 0;
  longint b_errors = 0;
  int link_failed = 0;
  int link_fuzzy = 0;
  longint b_count = 0;
  int max_latency = 0;
  longint hdr_at[$];
  bit hdr_data_at[$];

  // bandwidth window
  longint bw_start = 0;
  longint bw_end = 0;
  longint bw_beats = 0;
  longint bw_inflight_sum = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // error log reports
  typedef struct {
    longint   cycle;
    txn_hdr_t hdr;
    bit       fabricated;
  } sent_hdr_t;
  err_report_t err_timeout;
  err_report_t err_late_rsp;
  sent_hdr_t recent_hdr[$];
  longint timeout_reports = 0;
  longint late_reports[3] = '{0, 0, 0};

  // a timed-out tag is reported with the fields its request was allocated with
  task automatic check_timeout_report();
    Piece piece;
    logic [SLOT_W-1:0] data;
    if (err_timeout.valid !== o_timeout) fail("timeout report without the timeout pulse");
    if (!err_timeout.valid) return;
    timeout_reports++;
    data  = err_timeout.data;
    piece = tag_owner[int'(data[8:0])];
    if (err_timeout.cause !== 4'd1 || err_timeout.slot !== '0) fail("timeout report cause");
    if (data[SLOT_W-1:42] !== '0 || data[15:9] !== '0 || data[23:19] !== '0 || data[31:30] !== '0)
      fail("timeout report reserved bits set");
    // only a withheld response, or one sent to race the timeout, lets a tag time out
    if (piece == null || !(piece.withheld || piece.outcome == OUT_RACED)) begin
      fail($sformatf("timeout report for tag %0d that was not withheld", data[8:0]));
    end else if (cycle - piece.alloc_cycle <= longint'(timeout_ticks) * TICK) begin
      fail($sformatf("timeout of tag %0d taken only %0d cycles after allocation", piece.tag,
                     cycle - piece.alloc_cycle));
    end else if (cycle - piece.alloc_cycle > longint'(timeout_ticks + 1) * TICK + 516) begin
      fail($sformatf("timeout of tag %0d taken %0d cycles after allocation, limit %0d", piece.tag,
                     cycle - piece.alloc_cycle, (timeout_ticks + 1) * TICK + 516));
    end else if (data[18:16] !== GEN_W'(piece.gen) || data[29:24] !== NODE_W'(piece.dst) ||
                 data[39:32] !== ID_W'(piece.id) || data[40] !== piece.on_r ||
                 data[41] !== piece.on_b) begin
      fail($sformatf(
           "timeout report %h for tag %0d, expected gen %0d dst %0d id %0d r %0b b %0b",
           data,
           piece.tag,
           piece.gen,
           piece.dst,
           piece.id,
           piece.on_r,
           piece.on_b
           ));
    end
  endtask

  // a dropped response is reported with its header as driven a few cycles before
  task automatic check_late_report();
    bit found;
    while (recent_hdr.size() != 0 && recent_hdr[0].cycle < cycle - 8) void'(recent_hdr.pop_front());
    if (err_late_rsp.valid !== o_late_rsp) fail("late report without the late pulse");
    if (!err_late_rsp.valid) return;
    if (err_late_rsp.cause inside {4'd1, 4'd2}) late_reports[err_late_rsp.cause]++;
    else late_reports[0]++;
    found = 1'b0;
    foreach (recent_hdr[index]) begin
      if (!found && recent_hdr[index].cycle >= cycle - 4 && recent_hdr[index].hdr === err_late_rsp.data)
      begin
        found = 1'b1;
        // a response of the tag's own request is dropped only after its timeout
        if (!recent_hdr[index].fabricated && err_late_rsp.cause !== 4'd1)
          fail($sformatf(
               "late response of a timed-out tag reported with cause %0d", err_late_rsp.cause));
      end
    end
    if (!found) fail($sformatf("late report %h matches no response just sent", err_late_rsp.data));
    if (err_late_rsp.slot !== '0) fail("late report slot");
  endtask

  acg_rob u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .o_tag_valid      (o_tag_valid),
      .o_tag            (o_tag),
      .o_tag_gen        (o_tag_gen),
      .o_granule_valid  (o_granule_valid),
      .o_granule        (o_granule),
      .i_alloc_valid    (i_alloc_valid),
      .i_alloc          (i_alloc),
      .i_rsp_hdr_valid  (i_rsp_hdr_valid),
      .i_rsp_hdr        (i_rsp_hdr),
      .i_rsp_info       (i_rsp_info),
      .i_slots          (i_slots),
      .o_s_rvalid       (o_s_rvalid),
      .o_s_rid          (o_s_rid),
      .o_s_rdata        (o_s_rdata),
      .o_s_rresp        (o_s_rresp),
      .o_s_rlast        (o_s_rlast),
      .i_s_rready       (i_s_rready),
      .o_s_bvalid       (o_s_bvalid),
      .o_s_bid          (o_s_bid),
      .o_s_bresp        (o_s_bresp),
      .i_s_bready       (i_s_bready),
      .o_credit_rsp_hdr (o_credit_rsp_hdr),
      .o_credit_rsp_data(o_credit_rsp_data),
      .i_tag_timeout    (i_tag_timeout),
      .i_link_reset     (i_link_reset),
      .o_timeout        (o_timeout),
      .o_late_rsp       (o_late_rsp),
      .o_err_timeout    (err_timeout),
      .o_err_late_rsp   (err_late_rsp),
      .o_release_valid  (o_release_valid),
      .o_release_tag    (o_release_tag),
      .o_release_dst    (o_release_dst),
      .o_release_write  (o_release_write)
  );

  function automatic int urand(int n);
    return (n <= 1) ? 0 : int'($urandom % n);
  endfunction

  function automatic bit chance(int percent);
    return urand(100) < percent;
  endfunction

  function automatic logic [SLOT_W-1:0] rand_slot();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  function automatic int worse(int a, int b);
    if (a >= 2 || b >= 2) return (a > b) ? a : b;
    return a & b;
  endfunction

  // piece construction
  function automatic Piece new_piece(int kind, int id, bit last_piece);
    Piece piece = new();
    int   align;
    int   max_beats;
    piece.num          = piece_count++;
    piece.kind         = kind;
    piece.id           = id;
    piece.last_piece   = last_piece;
    piece.outcome      = OUT_PENDING;
    piece.first_rvalid = -1;
    piece.ready_cycle  = -1;
    piece.dst          = urand(NUM_NODES);
    case (kind)
      KIND_READ, KIND_READ_MISS: begin
        piece.size  = short_mode ? urand(5) : (chance(50) ? 7 : urand(8));
        align       = 1 << piece.size;
        piece.start = urand(256) & ~(align - 1);
        max_beats   = (256 - piece.start) / align;
        if (max_beats > 16) max_beats = 16;
        piece.beats = 1 + urand(max_beats);
        if (short_mode && piece.beats > 6) piece.beats = 1 + urand(6);
        // short ranges that may cross the word boundary
        if (straddle != 0 && kind == KIND_READ) begin
          piece.size  = 4;
          piece.start = 16 * urand(8);
          piece.beats = 2 + urand(11);
          if (piece.start / 16 + piece.beats > 16) piece.beats = 16 - piece.start / 16;
        end
        piece.on_r          = 1'b1;
        piece.needs_granule = (kind == KIND_READ);
        if (kind == KIND_READ_MISS) begin
          piece.beats      = 1 + urand(20);
          piece.local_err  = 1'b1;
          piece.local_resp = RESP_DECERR;
          piece.last_piece = 1'b1;
        end
      end
      KIND_ATOMIC, KIND_ATOMIC_ILLEGAL: begin
        piece.size          = urand(6);
        piece.start         = urand(256) & ~((1 << piece.size) - 1);
        piece.beats         = 1;
        piece.on_r          = 1'b1;
        piece.on_b          = 1'b1;
        piece.last_piece    = 1'b1;
        piece.needs_granule = (kind == KIND_ATOMIC);
        if (kind == KIND_ATOMIC_ILLEGAL) begin
          piece.local_err  = 1'b1;
          piece.local_resp = RESP_SLVERR;
        end
      end
      default: begin
        piece.size  = urand(8);
        piece.start = urand(256) & ~((1 << piece.size) - 1);
        piece.beats = 1;
        piece.on_b  = 1'b1;
        if (kind == KIND_ATOMIC_STORE) piece.last_piece = 1'b1;
        if (kind == KIND_WRITE_MISS) begin
          piece.local_err  = 1'b1;
          piece.local_resp = RESP_DECERR;
          piece.last_piece = 1'b1;
        end
      end
    endcase
    piece.first_chunk = piece.start / SLOT_BYTES;
    piece.last_chunk  = (piece.start + piece.beats * (1 << piece.size) - 1) / SLOT_BYTES;
    if (piece.last_chunk > 15) piece.last_chunk = 15;
    if (piece.local_err) piece.outcome = OUT_LOCAL;
    return piece;
  endfunction

  task automatic queue_burst(int kind, int id);
    int pieces;
    pieces = (kind == KIND_READ || kind == KIND_WRITE) && chance(p_multi) ? 2 + urand(2) : 1;
    for (int index = 0; index < pieces; index++) begin
      Piece piece = new_piece(kind, id, index == pieces - 1);
      to_alloc.push_back(piece);
      all_pieces.push_back(piece);
    end
  endtask

  task automatic queue_random_burst();
    int kind;
    int roll = urand(100);
    if (roll < p_miss)
      kind = chance(50) ? KIND_READ_MISS : (chance(70) ? KIND_WRITE_MISS : KIND_ATOMIC_ILLEGAL);
    else if (roll < p_miss + p_atomic) kind = chance(60) ? KIND_ATOMIC : KIND_ATOMIC_STORE;
    else if (roll < p_miss + p_atomic + p_write) kind = KIND_WRITE;
    else kind = KIND_READ;
    queue_burst(kind, urand(num_ids));
  endtask

  // response for a piece
  function automatic Txn make_response(Piece piece);
    Txn txn = new();
    txn.piece           = piece;
    txn.hdr             = '0;
    txn.hdr.vc          = VC_RSP;
    txn.hdr.tag         = TAG_W'(piece.tag);
    txn.hdr.gen         = GEN_W'(piece.gen);
    txn.hdr.first_chunk = CHUNK_W'(piece.first_chunk);
    txn.hdr.last_chunk  = CHUNK_W'(piece.last_chunk);
    txn.hdr.addr        = ADDR_W'(piece.start);
    txn.hdr.size        = AXI_SIZE_W'(piece.size);
    case (piece.kind)
      KIND_READ: txn.hdr.opcode = OP_READ_RESP;
      KIND_WRITE: txn.hdr.opcode = OP_WRITE_RESP;
      default: txn.hdr.opcode = OP_ATOMIC_RESP;
    endcase
    piece.resp = RESP_OKAY;
    if (chance(p_err)) piece.resp = chance(50) ? RESP_SLVERR : RESP_DECERR;
    piece.has_data   = piece.on_r && piece.resp < 2;
    txn.hdr.resp     = AXI_RESP_W'(piece.resp);
    txn.hdr.has_data = piece.has_data;
    for (int chunk = 0; chunk < BLOCK_CHUNKS; chunk++) piece.chunk[chunk] = rand_slot();
    // a response that leaves out the second word of its range
    if (piece.has_data && piece.first_chunk < 8 && piece.last_chunk >= 8 && chance(p_trunc)) begin
      piece.missing_word1 = 1'b1;
      txn.hdr.last_chunk  = CHUNK_W'(7);
    end
    return txn;
  endfunction

  function automatic Txn make_late(Piece piece);
    Txn txn = new();
    txn.piece           = piece;
    txn.late            = 1'b1;
    txn.hdr             = '0;
    txn.hdr.vc          = VC_RSP;
    txn.hdr.opcode      = piece.on_r ? OP_READ_RESP : OP_WRITE_RESP;
    txn.hdr.tag         = TAG_W'(piece.tag);
    txn.hdr.gen         = GEN_W'(piece.gen + 4);
    txn.hdr.first_chunk = CHUNK_W'(piece.first_chunk);
    txn.hdr.last_chunk  = CHUNK_W'(piece.last_chunk);
    txn.hdr.has_data    = piece.on_r && chance(70);
    txn.hdr.resp        = RESP_OKAY;
    return txn;
  endfunction

  // a response for an older life of the tag, with its old generation
  function automatic Txn make_stale(Piece piece);
    Txn txn = make_late(piece);
    txn.hdr.gen = GEN_W'(piece.gen);
    return txn;
  endfunction

  task automatic schedule(Txn txn, longint due);
    txn.due = due;
    waiting.push_back(txn);
  endtask

  // expected r beat
  function automatic logic [BEAT_W-1:0] expected_data(Piece piece, int beat);
    logic [BEAT_W-1:0] data = '0;
    int addr = (piece.start + beat * (1 << piece.size)) & 255;
    int word = addr / 128;
    int span = (piece.size >= 4) ? (1 << (piece.size - 4)) : 1;
    int lane0 = ((addr % 128) / 16) & ~(span - 1);
    for (int lane = lane0; lane < lane0 + span; lane++) begin
      data[SLOT_W*lane+:SLOT_W] = piece.chunk[word*8+lane];
    end
    return data;
  endfunction

  // a pending piece may only come out as a timeout
  task automatic check_timeout_bound(Piece piece, string channel);
    longint elapsed = cycle - piece.alloc_cycle;
    if (timeout_ticks == 0) begin
      fail($sformatf("%s for tag %0d id %0d before any response", channel, piece.tag, piece.id));
    end else if (elapsed <= longint'(timeout_ticks) * TICK) begin
      fail($sformatf("%s timeout for tag %0d after only %0d cycles", channel, piece.tag, elapsed));
    end else if (!piece.withheld) begin
      fail($sformatf("%s timeout for tag %0d that was not withheld", channel, piece.tag));
    end
    piece.outcome   = OUT_FAILED;
    piece.timed_out = 1'b1;
  endtask

  task automatic check_r_beat();
    Piece piece;
    logic [BEAT_W-1:0] data_ok;
    int beat;
    bit zero_ok;
    bit data_match;
    bit last_ok;
    int id = int'(o_s_rid);
    r_beats++;
    if (o_s_rresp[1]) r_errors++;
    if (rq[id].size() == 0) begin
      fail($sformatf("R beat for id %0d with nothing expected", id));
      return;
    end
    piece = rq[id][0];
    beat  = piece.r_beat;
    if (piece.outcome == OUT_PENDING) check_timeout_bound(piece, "R");
    if (piece.outcome == OUT_RACED) begin
      if (piece.race_result == 0) begin
        piece.race_result = (o_s_rresp == RESP_SLVERR && o_s_rdata == '0) ? 2 : 1;
        if (piece.race_result == 2) race_lost++;
      end
    end
    data_ok    = (piece.has_data && piece.resp < 2) ? expected_data(piece, beat) : '0;
    zero_ok    = (o_s_rdata == '0) && (o_s_rresp == RESP_SLVERR);
    data_match = (o_s_rdata == data_ok) && (o_s_rresp == AXI_RESP_W'(piece.resp));
    if (piece.missing_word1 && ((piece.start + beat * (1 << piece.size)) & 128) != 0)
      data_match = zero_ok;
    case (piece.outcome)
      OUT_LOCAL: begin
        if (o_s_rdata != '0 || o_s_rresp != AXI_RESP_W'(piece.local_resp))
          fail($sformatf("R local error beat wrong for tag %0d", piece.tag));
      end
      OUT_RESPONDED: begin
        if (!data_match)
          fail($sformatf(
               "R data/resp mismatch tag %0d id %0d beat %0d resp %0d exp %0d",
               piece.tag,
               id,
               beat,
               o_s_rresp,
               piece.resp
               ));
      end
      OUT_FAILED: begin
        if (!zero_ok) fail($sformatf("R beat of failed tag %0d not SLVERR zero", piece.tag));
      end
      OUT_RACED: begin
        if (piece.race_result == 2 ? !zero_ok : !data_match)
          fail($sformatf("R beat of raced tag %0d inconsistent", piece.tag));
      end
      OUT_FUZZY: begin
        if (!piece.r_zeroed && data_match) begin
        end else if (zero_ok) begin
          piece.r_zeroed = 1'b1;
        end else begin
          fail($sformatf("R beat of tag %0d cut by link reset is wrong", piece.tag));
        end
      end
      default: fail("R beat in bad model state");
    endcase
    last_ok = (o_s_rlast == ((beat == piece.beats - 1) && piece.last_piece));
    if (!last_ok) fail($sformatf("RLAST wrong for tag %0d beat %0d", piece.tag, beat));
    piece.r_beat++;
    if (piece.r_beat == piece.beats) begin
      piece.r_done = 1'b1;
      void'(rq[id].pop_front());
      if (piece.on_b == 1'b0 || piece.b_done) outstanding--;
    end
  endtask

  task automatic check_b();
    int id = int'(o_s_bid);
    int low = RESP_OKAY;
    int high = RESP_OKAY;
    bit first = 1'b1;
    bit found_last = 1'b0;
    b_count++;
    if (o_s_bresp[1]) b_errors++;
    while (bq[id].size() != 0 && !found_last) begin
      Piece piece = bq[id].pop_front();
      int   option_low;
      int   option_high;
      if (piece.outcome == OUT_PENDING) check_timeout_bound(piece, "B");
      case (piece.outcome)
        OUT_LOCAL: begin
          option_low  = piece.local_resp;
          option_high = piece.local_resp;
        end
        OUT_RESPONDED: begin
          option_low  = piece.resp;
          option_high = piece.resp;
        end
        OUT_FAILED: begin
          option_low  = RESP_SLVERR;
          option_high = RESP_SLVERR;
        end
        default: begin
          option_low  = piece.resp;
          option_high = RESP_SLVERR;
        end
      endcase
      low          = first ? option_low : worse(low, option_low);
      high         = first ? option_high : worse(high, option_high);
      first        = 1'b0;
      found_last   = piece.last_piece;
      piece.b_done = 1'b1;
      if (!piece.on_r || piece.r_done) outstanding--;
    end
    if (!found_last) fail($sformatf("B for id %0d without a finished burst", id));
    else if (int'(o_s_bresp) != low && int'(o_s_bresp) != high)
      fail($sformatf("B resp %0d for id %0d, expected %0d or %0d", o_s_bresp, id, low, high));
  endtask

  // allocation like the request engine
  task automatic drive_alloc();
    Piece piece;
    i_alloc_valid = 1'b0;
    i_alloc       = '0;
    if (to_alloc.size() == 0 || !chance(p_alloc) || outstanding >= max_outstanding) return;
    piece = to_alloc[0];
    if (!o_tag_valid || (piece.needs_granule && !o_granule_valid)) return;
    void'(to_alloc.pop_front());
    i_alloc_valid         = 1'b1;
    i_alloc.id            = ID_W'(piece.id);
    i_alloc.on_r          = piece.on_r;
    i_alloc.on_b          = piece.on_b;
    i_alloc.needs_granule = piece.needs_granule;
    i_alloc.local_err     = piece.local_err;
    i_alloc.local_resp    = AXI_RESP_W'(piece.local_resp);
    i_alloc.last_piece    = piece.last_piece;
    i_alloc.start         = BLOCK_OFS_W'(piece.start);
    i_alloc.size          = AXI_SIZE_W'(piece.size);
    i_alloc.beats         = BEATS_W'(piece.beats);
    i_alloc.dst           = NODE_W'(piece.dst);
    piece.tag             = int'(o_tag);
    piece.gen             = int'(o_tag_gen);
    piece.alloc_cycle     = cycle;
    piece.allocated       = 1'b1;
    piece.stamp           = int'(u_dut.u_tags.now_r);
    piece.counted         = !piece.local_err && (cycle != last_link_reset);
    check_reuse(piece);
    // a tag that is reused while watched never answers, so an alias would show
    if (watch_tag[piece.tag] && !piece.scripted && !piece.local_err) begin
      piece.scripted = 1'b1;
      piece.withheld = 1'b1;
    end
    outstanding++;
    if (piece.on_r) rq[piece.id].push_back(piece);
    if (piece.on_b) bq[piece.id].push_back(piece);
    if (!piece.local_err && cycle == last_link_reset) begin
      piece.outcome = OUT_FAILED;
    end else if (!piece.local_err && !piece.scripted) begin
      Txn txn = make_response(piece);
      if (chance(p_withhold)) begin
        piece.withheld = 1'b1;
      end else begin
        schedule(txn, cycle + min_delay + urand(max_delay - min_delay + 1));
        if (chance(p_late)) schedule(make_late(piece), cycle + min_delay + urand(max_delay + 1));
      end
    end
  endtask

  // a tag is reused only after its last request left the count, with the generation of its
  // last life, one higher when that life ended in a timeout
  task automatic check_reuse(Piece piece);
    Piece prev = tag_owner[piece.tag];
    int   step = -1;
    if (prev != null) begin
      if (prev.counted && !prev.released)
        fail($sformatf(
             "tag %0d reused while its request to node %0d is in flight", piece.tag, prev.dst));
      if (prev.timed_out) step = 1;
      else if (prev.outcome == OUT_RESPONDED || prev.outcome == OUT_LOCAL) step = 0;
      else if (prev.outcome == OUT_RACED && prev.race_result != 0) step = prev.race_result - 1;
      if (step >= 0 && piece.gen != ((prev.gen + step) & 7))
        fail($sformatf(
             "tag %0d reused with generation %0d after %0d", piece.tag, piece.gen, prev.gen));
    end
    tag_owner[piece.tag] = piece;
  endtask

  // each counted request is released once, by its response or the late response of a timeout
  task automatic check_release();
    Piece piece;
    int   tag;
    if (!o_release_valid) return;
    releases_seen++;
    tag   = int'(o_release_tag);
    piece = tag_owner[tag];
    if (piece == null || !piece.counted || piece.released) begin
      fail($sformatf("release of tag %0d that has no request counted", tag));
      return;
    end
    if (!piece.rsp_sent && !piece.stale_sent)
      fail($sformatf("release of tag %0d before any response", tag));
    if (int'(o_release_dst) != piece.dst || o_release_write != piece.on_b)
      fail($sformatf(
           "release of tag %0d for node %0d write %0d, allocated for node %0d write %0d",
           tag,
           o_release_dst,
           o_release_write,
           piece.dst,
           piece.on_b
           ));
    piece.released = 1'b1;
    watch_tag[tag] = 1'b0;
    if (piece.timed_out || piece.race_result == 2) late_releases++;
  endtask

  // responses that are due become ready to send
  task automatic release_due();
    int index = 0;
    while (index < waiting.size()) begin
      if (waiting[index].due <= cycle) begin
        ready.push_back(waiting[index]);
        waiting.delete(index);
      end else begin
        index++;
      end
    end
  endtask

  // withheld pieces that have timed out get their response late
  task automatic send_after_timeout();
    foreach (all_pieces[index]) begin
      Piece piece = all_pieces[index];
      if (piece.withheld && piece.outcome == OUT_FAILED && (piece.r_done || piece.b_done) &&
          !piece.header_sent && !delivery_paused) begin
        Txn txn = make_stale(piece);
        piece.header_sent = 1'b1;
        schedule(txn, cycle + urand(50));
      end
    end
  endtask

  // pack responses into beats of seven slots, one header per beat
  task automatic drive_beat();
    bit header_used = 1'b0;
    bit open_is_new = 1'b0;
    i_rsp_hdr_valid = 1'b0;
    i_rsp_hdr       = '0;
    i_rsp_info      = '0;
    for (int slot = 0; slot < PAY_SLOTS; slot++) i_slots[SLOT_W*slot+:SLOT_W] = rand_slot();
    if (delivery_paused || cycle < pause_until || chance(idle)) return;
    for (int slot = 0; slot < PAY_SLOTS; slot++) begin
      if (open_txn != null) begin
        Piece piece = open_txn.piece;
        i_rsp_info[slot].valid       = 1'b1;
        i_rsp_info[slot].is_new      = open_is_new;
        i_rsp_info[slot].chunk       = CHUNK_W'(open_next);
        i_rsp_info[slot].last        = (open_next == int'(open_txn.hdr.last_chunk));
        i_slots[SLOT_W*slot+:SLOT_W] = open_txn.late ? rand_slot() : piece.chunk[open_next];
        if (!open_txn.late) begin
          int word_end = (piece.start / 128) * 8 + 7;
          if (word_end > piece.last_chunk) word_end = piece.last_chunk;
          if (open_next == word_end && piece.ready_cycle < 0) piece.ready_cycle = cycle;
        end
        if (open_next == int'(open_txn.hdr.last_chunk)) begin
          if (!open_txn.late) begin
            piece.data_complete  = 1'b1;
            piece.data_end_cycle = cycle;
          end
          open_txn = null;
        end else begin
          open_next++;
        end
      end else if (!header_used && ready.size() != 0 && !chance(gap)) begin
        int pick = in_order ? 0 : urand(ready.size());
        Txn txn = ready[pick];
        // the peer starts a response only with the credit that it takes
        if (rsp_data_grant != 0 && txn.hdr.has_data) begin
          if (data_avail == 0) continue;
          data_avail--;
        end
        ready.delete(pick);
        header_used                  = 1'b1;
        i_rsp_hdr_valid              = 1'b1;
        i_rsp_hdr                    = txn.hdr;
        i_slots[SLOT_W*slot+:SLOT_W] = txn.hdr;
        hdr_at.push_back(cycle);
        hdr_data_at.push_back(txn.hdr.has_data);
        recent_hdr.push_back('{cycle: cycle, hdr: txn.hdr, fabricated: txn.late});
        if (txn.late) begin
          late_expected++;
          if (txn.hdr.gen == GEN_W'(txn.piece.gen)) txn.piece.stale_sent = 1'b1;
        end else begin
          txn.piece.rsp_sent    = 1'b1;
          txn.piece.header_sent = 1'b1;
          txn.piece.hdr_cycle   = cycle;
          if (txn.hdr.has_data) last_hdr = cycle;
          if (txn.piece.outcome == OUT_PENDING) txn.piece.outcome = OUT_RESPONDED;
          if (!txn.hdr.has_data) begin
            txn.piece.data_complete  = 1'b1;
            txn.piece.data_end_cycle = cycle;
            txn.piece.ready_cycle    = cycle;
          end
        end
        if (txn.hdr.has_data) begin
          open_txn    = txn;
          open_next   = int'(txn.hdr.first_chunk);
          open_is_new = 1'b1;
        end
      end
    end
  endtask

  // link reset in the current cycle
  task automatic do_link_reset();
    i_link_reset    = 1'b1;
    last_link_reset = cycle;
    delivery_paused = 1'b1;
    // the open response is cut and queued ones are lost with the link
    open_txn        = null;
    ready.delete();
    waiting.delete();
    foreach (all_pieces[index]) begin
      Piece piece = all_pieces[index];
      piece.counted = 1'b0;
      if (piece.allocated) watch_tag[piece.tag] = 1'b0;
      if (piece.allocated && !piece.local_err) begin
        if (piece.outcome == OUT_PENDING) begin
          piece.outcome     = OUT_FAILED;
          piece.link_failed = 1'b1;
        end else if (piece.outcome == OUT_RESPONDED) begin
          if (piece.hdr_cycle >= cycle - 1) piece.outcome = OUT_FAILED;
          else if (!piece.data_complete || piece.data_end_cycle >= cycle - 1)
            piece.outcome = OUT_FUZZY;
        end
        if (piece.outcome == OUT_FAILED) link_failed++;
        if (piece.outcome == OUT_FUZZY) link_fuzzy++;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("bursts=%d", n_bursts)) n_bursts = 300;
    if (!$value$plusargs("ids=%d", num_ids)) num_ids = 4;
    if (!$value$plusargs("p_alloc=%d", p_alloc)) p_alloc = 50;
    if (!$value$plusargs("p_err=%d", p_err)) p_err = 0;
    if (!$value$plusargs("p_miss=%d", p_miss)) p_miss = 0;
    if (!$value$plusargs("p_write=%d", p_write)) p_write = 0;
    if (!$value$plusargs("p_atomic=%d", p_atomic)) p_atomic = 0;
    if (!$value$plusargs("p_multi=%d", p_multi)) p_multi = 0;
    if (!$value$plusargs("p_late=%d", p_late)) p_late = 0;
    if (!$value$plusargs("p_withhold=%d", p_withhold)) p_withhold = 0;
    if (!$value$plusargs("timeout=%d", timeout_ticks)) timeout_ticks = 0;
    if (!$value$plusargs("min_delay=%d", min_delay)) min_delay = 5;
    if (!$value$plusargs("max_delay=%d", max_delay)) max_delay = 100;
    if (!$value$plusargs("gap=%d", gap)) gap = 10;
    if (!$value$plusargs("idle=%d", idle)) idle = 10;
    if (!$value$plusargs("rbp=%d", rbp)) rbp = 0;
    if (!$value$plusargs("bbp=%d", bbp)) bbp = 0;
    if (!$value$plusargs("short=%d", short_mode)) short_mode = 0;
    if (!$value$plusargs("max_out=%d", max_outstanding)) max_outstanding = 512;
    if (!$value$plusargs("link_reset_at=%d", link_reset_at)) link_reset_at = -1;
    if (!$value$plusargs("in_order=%d", in_order)) in_order = 0;
    if (!$value$plusargs("p_trunc=%d", p_trunc)) p_trunc = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("link_reset_open=%d", link_reset_open)) link_reset_open = 0;
    if (!$value$plusargs("straddle=%d", straddle)) straddle = 0;
    if (!$value$plusargs("rsp_data_grant=%d", rsp_data_grant)) rsp_data_grant = 0;
    if (!$value$plusargs("stall_limit=%d", stall_limit)) stall_limit = 0;
    if (!$value$plusargs("link_reset_hdr=%d", link_reset_hdr)) link_reset_hdr = -1;
    data_avail = rsp_data_grant;
    void'($urandom(seed));
  end

  // everything is driven on the falling edge
  bit release_request = 1'b0;

  always @(negedge clk) begin
    if (release_request) begin
      rst_n           = 1'b1;
      release_request = 1'b0;
    end
    if (!rst_n) begin
      i_alloc_valid   = 1'b0;
      i_alloc         = '0;
      i_rsp_hdr_valid = 1'b0;
      i_rsp_hdr       = '0;
      i_rsp_info      = '0;
      i_slots         = '0;
      i_s_rready      = 1'b0;
      i_s_bready      = 1'b0;
      i_link_reset    = 1'b0;
      i_tag_timeout   = 16'(timeout_ticks);
    end else begin
      i_link_reset = 1'b0;
      check_release();
      // optionally wait for a response that is cut in the middle of its data, or for a given
      // distance from a response header with data
      if (link_reset_at >= 0 && longint'(link_reset_at) == cycle && link_reset_hdr != 0) begin
        if (link_reset_hdr > 0 ? (last_hdr == cycle - link_reset_hdr) :
            (link_reset_open == 0 || (open_txn != null && !open_txn.late &&
                                      open_txn.piece.hdr_cycle <= cycle - 2)))
          do_link_reset();
        else link_reset_at++;
      end
      script_hook();
      drive_alloc();
      release_due();
      if (p_withhold != 0) send_after_timeout();
      drive_beat();
      // a response header that arrives in the link reset cycle itself
      if (link_reset_hdr == 0 && link_reset_at >= 0 && longint'(link_reset_at) == cycle) begin
        if (last_hdr == cycle) do_link_reset();
        else link_reset_at++;
      end
      i_s_rready = !chance(rbp);
      i_s_bready = !chance(bbp);
      if (o_s_rvalid) begin
        if (rq[o_s_rid].size() != 0 && rq[o_s_rid][0].first_rvalid < 0) begin
          Piece piece;
          piece              = rq[o_s_rid][0];
          piece.first_rvalid = cycle;
          if (piece.ready_cycle >= 0 && piece.r_beat == 0 && piece.outcome == OUT_RESPONDED) begin
            int latency;
            latency = int'(cycle - piece.ready_cycle);
            if (latency > max_latency) max_latency = latency;
          end
        end
      end
      if (o_s_rvalid && i_s_rready) check_r_beat();
      if (o_s_bvalid && i_s_bready) check_b();
      if (o_credit_rsp_hdr) hdr_credits++;
      if (o_credit_rsp_data) data_credits++;
      if (rsp_data_grant != 0 && o_credit_rsp_data) begin
        data_avail++;
        if (data_avail > rsp_data_grant)
          fail($sformatf("response-data credits %0d above the grant %0d", data_avail,
                         rsp_data_grant));
      end
      // credits up to the link reset belong to the old link
      if (cycle == last_link_reset) begin
        hdr_credits_old  = hdr_credits;
        data_credits_old = data_credits;
        hdr_credits      = 0;
        data_credits     = 0;
        data_avail       = rsp_data_grant;
      end
      // with credits held back, work that stops moving has deadlocked
      if (i_alloc_valid || i_rsp_hdr_valid || (o_s_rvalid && i_s_rready) ||
          (o_s_bvalid && i_s_bready) || outstanding == 0)
        last_progress = cycle;
      if (stall_limit != 0 && cycle - last_progress > stall_limit) begin
        fail($sformatf(
             "no progress for %0d cycles, %0d pieces open, %0d responses ready, %0d data credits",
             stall_limit,
             outstanding,
             ready.size(),
             data_avail
             ));
        finish_checks();
      end
      if (o_late_rsp) late_seen++;
      if (o_timeout) timeouts_seen++;
      check_timeout_report();
      check_late_report();
      if (cycle >= bw_start && cycle < bw_end) begin
        if (o_s_rvalid && i_s_rready) bw_beats++;
        bw_inflight_sum += outstanding;
      end
    end
  end

  // same-cycle meetings and staging depth seen inside the unit
  int stage_max = 0;
  longint double_writes = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(u_dut.g_bank[0].u_bank.count_r) > stage_max)
        stage_max = int'(u_dut.g_bank[0].u_bank.count_r);
      if (int'(u_dut.g_bank[1].u_bank.count_r) > stage_max)
        stage_max = int'(u_dut.g_bank[1].u_bank.count_r);
      if (u_dut.g_bank[0].u_bank.i_write_valid == 2'b11 ||
          u_dut.g_bank[1].u_bank.i_write_valid == 2'b11)
        double_writes++;
      if (u_dut.u_tags.check_valid_r && u_dut.u_tags.scan_expired &&
          u_dut.u_tags.o_claim_accept && (u_dut.u_tags.i_claim_tag == u_dut.u_tags.check_tag_r))
        race_meets++;
      if (u_dut.g_list[0].u_list.next_valid && u_dut.g_list[0].u_list.i_event_valid[0] &&
          (u_dut.g_list[0].u_list.i_event_tag[0] == u_dut.g_list[0].u_list.next_tag))
        dr5_meets++;
      if (u_dut.g_list[1].u_list.next_valid && u_dut.g_list[1].u_list.i_event_valid[0] &&
          (u_dut.g_list[1].u_list.i_event_tag[0] == u_dut.g_list[1].u_list.next_tag))
        dr5_meets++;
    end
  end

  // model state after a reset of the unit
  task automatic model_reset();
    to_alloc.delete();
    all_pieces.delete();
    waiting.delete();
    ready.delete();
    for (int id = 0; id < NUM_IDS; id++) begin
      rq[id].delete();
      bq[id].delete();
    end
    open_txn    = null;
    outstanding = 0;
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      tag_owner[tag] = null;
      watch_tag[tag] = 1'b0;
    end
    hdr_at.delete();
    hdr_data_at.delete();
    hdr_credits   = 0;
    data_credits  = 0;
    late_expected = 0;
    late_seen     = 0;
    race_lost     = 0;
  endtask

  // directed scripts
  Txn race_txn;
  int race_offset;

  task automatic script_hook();
    if (race_txn != null) begin
      if (int'(u_dut.u_tags.scan_ptr_r) == ((race_txn.piece.tag + race_offset) & 511) &&
          ((int'(u_dut.u_tags.now_r) - race_txn.piece.stamp) & 16'hffff) >= timeout_ticks) begin
        ready.push_front(race_txn);
        race_txn = null;
      end
    end
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_allocated(Piece piece);
    while (!piece.allocated) @(posedge clk);
  endtask

  task automatic wait_drained();
    bit busy = 1'b1;
    while (busy) begin
      @(posedge clk);
      busy = (to_alloc.size() != 0) || (waiting.size() != 0) || (ready.size() != 0) ||
          (open_txn != null) || (outstanding != 0) || (race_txn != null);
    end
  endtask

  task automatic run_dr5();
    for (int offset = 0; offset < 6; offset++) begin
      for (int order = 0; order < 2; order++) begin
        for (int kind = 0; kind < 2; kind++) begin
          Piece first_piece;
          Piece second_piece;
          Txn first_txn;
          Txn second_txn;
          longint base;
          first_piece              = new_piece(kind == 0 ? KIND_READ : KIND_WRITE, 5, 1'b1);
          second_piece             = new_piece(kind == 0 ? KIND_READ : KIND_WRITE, 5, 1'b1);
          first_piece.size         = 4;
          first_piece.start        = 16 * urand(4);
          first_piece.beats        = 1;
          first_piece.first_chunk  = first_piece.start / 16;
          first_piece.last_chunk   = first_piece.first_chunk;
          second_piece.size        = 4;
          second_piece.start       = 16 * urand(4);
          second_piece.beats       = 1;
          second_piece.first_chunk = second_piece.start / 16;
          second_piece.last_chunk  = second_piece.first_chunk;
          first_piece.scripted     = 1'b1;
          second_piece.scripted    = 1'b1;
          to_alloc.push_back(first_piece);
          to_alloc.push_back(second_piece);
          all_pieces.push_back(first_piece);
          all_pieces.push_back(second_piece);
          wait_allocated(second_piece);
          wait_cycles(4);
          first_txn  = make_response(first_piece);
          second_txn = make_response(second_piece);
          base       = cycle + 2;
          if (order == 0) begin
            schedule(first_txn, base);
            schedule(second_txn, base + offset);
          end else begin
            schedule(second_txn, base);
            schedule(first_txn, base + offset);
          end
          wait_drained();
        end
      end
    end
  endtask

  task automatic run_race();
    for (int round = 0; round < 24; round++) begin
      Piece piece = new_piece(KIND_READ, urand(num_ids), 1'b1);
      piece.size        = 4;
      piece.start       = 16 * urand(16);
      piece.beats       = 1;
      piece.first_chunk = piece.start / 16;
      piece.last_chunk  = piece.first_chunk;
      piece.scripted    = 1'b1;
      to_alloc.push_back(piece);
      all_pieces.push_back(piece);
      wait_allocated(piece);
      race_offset   = round % 3;
      piece.outcome = OUT_RACED;
      race_txn      = make_response(piece);
      wait_drained();
    end
  endtask

  task automatic run_latency();
    Piece piece;
    for (int round = 0; round < 8; round++) begin
      piece = new_piece(KIND_READ, urand(num_ids), 1'b1);
      if (round % 2 == 0) begin
        piece.size  = 7;
        piece.start = 0;
        piece.beats = 2;
      end else begin
        piece.size  = 4;
        piece.start = 16 * urand(16);
        piece.beats = 1 + urand(2);
        if (piece.start + 16 * piece.beats > 256) piece.beats = 1;
      end
      piece.first_chunk = piece.start / 16;
      piece.last_chunk  = (piece.start + piece.beats * (1 << piece.size) - 1) / 16;
      piece.scripted    = 1'b1;
      to_alloc.push_back(piece);
      all_pieces.push_back(piece);
      wait_allocated(piece);
      wait_cycles(20);
      schedule(make_response(piece), cycle + 1);
      wait_drained();
      wait_cycles(20);
    end
  endtask

  // a response held between its flits for longer than the timeout
  task automatic run_dr6();
    for (int round = 0; round < 6; round++) begin
      Piece piece = new_piece(KIND_READ, urand(num_ids), 1'b1);
      piece.size        = 7;
      piece.start       = 0;
      piece.beats       = 2;
      piece.first_chunk = 0;
      piece.last_chunk  = 15;
      piece.scripted    = 1'b1;
      to_alloc.push_back(piece);
      all_pieces.push_back(piece);
      wait_allocated(piece);
      schedule(make_response(piece), cycle + 1 + urand(4));
      while (open_txn == null) @(posedge clk);
      if (round % 2 == 1) @(posedge clk);
      pause_until = cycle + longint'(timeout_ticks + 3) * TICK;
      wait_drained();
    end
  endtask

  // four 256-byte reads of one id, answered later pieces first, with fewer response-data
  // credits than reads in flight. the rounds take four answer orders in turn, and the odd
  // rounds send the four pieces as one burst
  task automatic run_rsp_credit();
    int orders[4][4] = '{'{3, 2, 1, 0}, '{2, 3, 0, 1}, '{3, 1, 2, 0}, '{1, 2, 3, 0}};
    for (int round = 0; round < 8; round++) begin
      Piece pieces[4];
      int id = urand(num_ids);
      for (int index = 0; index < 4; index++) begin
        pieces[index]             = new_piece(KIND_READ, id, round % 2 == 0 || index == 3);
        pieces[index].size        = 7;
        pieces[index].start       = 0;
        pieces[index].beats       = 2;
        pieces[index].first_chunk = 0;
        pieces[index].last_chunk  = 15;
        pieces[index].scripted    = 1'b1;
        to_alloc.push_back(pieces[index]);
        all_pieces.push_back(pieces[index]);
      end
      wait_allocated(pieces[3]);
      wait_cycles(4);
      for (int index = 0; index < 4; index++) begin
        schedule(make_response(pieces[orders[round%4][index]]), cycle + 1 + index);
      end
      wait_drained();
    end
  endtask

  // quarantine: timed-out tags stay out of use until their late response or a link reset
  Piece held[$];

  task automatic churn_until(longint end_cycle);
    while (cycle < end_cycle) begin
      if (to_alloc.size() < 8) queue_random_burst();
      @(posedge clk);
    end
  endtask

  task automatic churn_pieces(int count);
    int start = piece_count;
    while (piece_count < start + count) begin
      if (to_alloc.size() < 8) queue_random_burst();
      @(posedge clk);
    end
  endtask

  task automatic hold_pieces(int count);
    held.delete();
    for (int index = 0; index < count; index++) begin
      Piece piece;
      piece          = new_piece(index % 2 == 0 ? KIND_READ : KIND_WRITE, urand(num_ids), 1'b1);
      piece.scripted = 1'b1;
      piece.withheld = 1'b1;
      to_alloc.push_back(piece);
      all_pieces.push_back(piece);
      held.push_back(piece);
    end
    foreach (held[index]) wait_allocated(held[index]);
    foreach (held[index]) watch_tag[held[index].tag] = 1'b1;
  endtask

  task automatic wait_held_failed();
    bit busy = 1'b1;
    while (busy) begin
      @(posedge clk);
      busy = 1'b0;
      foreach (held[index]) begin
        if (!(held[index].on_r ? held[index].r_done : held[index].b_done)) busy = 1'b1;
      end
    end
  endtask

  task automatic check_held_reused(bit expect_release);
    foreach (held[index]) begin
      Piece piece = held[index];
      if (!piece.timed_out) fail($sformatf("held tag %0d did not time out", piece.tag));
      if (piece.released != expect_release)
        fail($sformatf(
             "held tag %0d released %0d, expected %0d", piece.tag, piece.released, expect_release));
      if (tag_owner[piece.tag] == piece)
        fail($sformatf("held tag %0d was never used again", piece.tag));
    end
  endtask

  // repeated timeouts, then the late responses: each dropped and counted, and each tag used
  // again only after its own late response
  task automatic run_quarantine();
    hold_pieces(8);
    churn_until(cycle + 25000);
    wait_held_failed();
    foreach (held[index]) begin
      if (held[index].released) fail($sformatf("tag %0d released by its timeout", held[index].tag));
      schedule(make_stale(held[index]), cycle + 1 + 200 * index);
    end
    churn_until(cycle + 2000);
    churn_pieces(1600);
    wait_drained();
    check_held_reused(1'b1);
  endtask

  // a link reset ends the quarantine; late responses after it are dropped and release nothing
  task automatic run_quarantine_link();
    hold_pieces(8);
    churn_until(cycle + 3000);
    wait_held_failed();
    wait_drained();
    link_reset_at = int'(cycle) + 2;
    wait_cycles(45);
    delivery_paused = 1'b0;
    foreach (held[index]) schedule(make_stale(held[index]), cycle + 1 + 20 * index);
    churn_pieces(1600);
    wait_drained();
    check_held_reused(1'b0);
  endtask

  // main sequence
  initial begin
    rst_n = 1'b0;
    #0.5;
    wait_cycles(6);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);
    case (test_name)
      "dr5": begin
        gap  = 0;
        idle = 0;
        run_dr5();
        if (dr5_meets == 0) fail("the retire and arrival race was never hit");
      end
      "race": begin
        gap  = 0;
        idle = 0;
        run_race();
        if (race_meets == 0) fail("response and timeout never met in one cycle");
      end
      "dr6": begin
        gap  = 0;
        idle = 0;
        run_dr6();
        if (timeouts_seen != 0) fail("a filling tag timed out");
      end
      "rsp_credit": begin
        gap      = 0;
        idle     = 0;
        in_order = 1;
        run_rsp_credit();
      end
      "quarantine": begin
        run_quarantine();
        if (late_releases != 8) fail($sformatf("%0d late releases, expected 8", late_releases));
      end
      "quarantine_link": begin
        run_quarantine_link();
        if (late_releases != 0) fail($sformatf("%0d late releases, expected 0", late_releases));
      end
      "latency": begin
        gap  = 0;
        idle = 0;
        run_latency();
        if (max_latency > 4) fail($sformatf("latency %0d cycles, limit 4", max_latency));
      end
      "bandwidth": begin
        gap      = 0;
        idle     = 0;
        in_order = 1;
        bw_start = 4000;
        bw_end   = 14000;
        fork
          begin
            while (cycle < bw_end + 1000) begin
              while (to_alloc.size() < 8) begin
                Piece piece;
                piece             = new_piece(KIND_READ, urand(num_ids), 1'b1);
                piece.size        = 7;
                piece.start       = 0;
                piece.beats       = 2;
                piece.first_chunk = 0;
                piece.last_chunk  = 15;
                to_alloc.push_back(piece);
                all_pieces.push_back(piece);
              end
              @(posedge clk);
            end
          end
        join
        wait_drained();
      end
      "reset_mid": begin
        for (int burst = 0; burst < n_bursts; burst++) begin
          queue_random_burst();
          if (to_alloc.size() > 16) wait_cycles(urand(8));
        end
        while (cycle < longint'(reset_at)) @(posedge clk);
        rst_n = 1'b0;
        wait_cycles(3);
        model_reset();
        begin
          Piece stale;
          stale     = new_piece(KIND_READ, 0, 1'b1);
          stale.tag = urand(NUM_TAGS);
          stale.gen = urand(8);
          schedule(make_stale(stale), 0);
          release_due();
        end
        release_request = 1'b1;
        while (!rst_n) @(posedge clk);
        for (int burst = 0; burst < n_bursts; burst++) begin
          queue_random_burst();
          if (to_alloc.size() > 16) wait_cycles(urand(8));
        end
        wait_drained();
      end
      default: begin
        for (int burst = 0; burst < n_bursts; burst++) begin
          queue_random_burst();
          if (to_alloc.size() > 16) wait_cycles(urand(8));
        end
        if (link_reset_at >= 0) begin
          while (cycle <= longint'(link_reset_at)) @(posedge clk);
          wait_cycles(40);
          delivery_paused = 1'b0;
          // some old responses arrive after the reset and must be dropped
          foreach (all_pieces[index]) begin
            if (all_pieces[index].allocated && all_pieces[index].alloc_cycle <= link_reset_at &&
                !all_pieces[index].local_err && index % 5 == 0 &&
                (all_pieces[index].outcome == OUT_FAILED ||
                 all_pieces[index].outcome == OUT_FUZZY)) begin
              Txn txn;
              txn = make_stale(all_pieces[index]);
              schedule(txn, cycle + urand(100));
            end
          end
        end
        wait_drained();
        if (link_reset_at >= 0 && link_failed == 0) fail("the link reset failed no tag");
      end
    endcase
    wait_cycles(200);
    finish_checks();
  end

  task automatic finish_checks();
    longint hdr_expected = 0;
    longint data_expected = 0;
    longint hdr_expected_old = 0;
    longint data_expected_old = 0;
    foreach (hdr_at[index]) begin
      if (hdr_at[index] > last_link_reset) begin
        hdr_expected++;
        if (hdr_data_at[index]) data_expected++;
      end else if (hdr_at[index] < last_link_reset - 1) begin
        hdr_expected_old++;
        if (hdr_data_at[index]) data_expected_old++;
      end
    end
    if (hdr_credits_old != hdr_expected_old)
      fail($sformatf(
           "header credits before the link reset %0d, expected %0d",
           hdr_credits_old,
           hdr_expected_old
           ));
    if (data_credits_old != data_expected_old)
      fail($sformatf(
           "data credits before the link reset %0d, expected %0d",
           data_credits_old,
           data_expected_old
           ));
    for (int id = 0; id < NUM_IDS; id++) begin
      if (rq[id].size() != 0)
        fail($sformatf("id %0d still expects %0d R pieces", id, rq[id].size()));
      if (bq[id].size() != 0)
        fail($sformatf("id %0d still expects %0d B pieces", id, bq[id].size()));
    end
    if (hdr_credits != hdr_expected)
      fail($sformatf("header credits %0d, expected %0d", hdr_credits, hdr_expected));
    if (data_credits != data_expected)
      fail($sformatf("data credits %0d, expected %0d", data_credits, data_expected));
    $display("reports: timeouts %0d, late responses %0d of timed-out tags, %0d unmatched, %0d bad",
             timeout_reports, late_reports[1], late_reports[2], late_reports[0]);
    if (late_reports[0] != 0) fail("late report with an unknown cause");
    if (timeout_reports != timeouts_seen || late_reports[1] + late_reports[2] != late_seen)
      fail("report counts differ from the event pulses");
    if (timeouts_seen != 0 && timeout_reports == 0) fail("no timeout report");
    if (late_seen != late_expected + race_lost)
      fail($sformatf("late responses %0d, expected %0d", late_seen, late_expected + race_lost));
    if (test_name == "bandwidth") begin
      real rate;
      real inflight;
      rate     = real'(bw_beats) / real'(bw_end - bw_start);
      inflight = real'(bw_inflight_sum) / real'(bw_end - bw_start);
      $display("bandwidth: %0.3f R beats per cycle, %0.1f reads in flight", rate, inflight);
      if (rate < 0.80) fail("R rate below 0.80 beats per cycle");
      if (inflight < 185.0) fail("fewer than 185 reads in flight");
    end
    $display("staging depth reached %0d, cycles with two writes to one bank %0d", stage_max,
             double_writes);
    $display("R error beats %0d, B errors %0d, failed by link reset %0d, cut by link reset %0d",
             r_errors, b_errors, link_failed, link_fuzzy);
    $display(
        "pieces %0d, R beats %0d, B %0d, late %0d, timeouts %0d, race meets %0d (lost %0d), retire meets %0d, max latency %0d",
        piece_count, r_beats, b_count, late_seen, timeouts_seen, race_meets, race_lost, dr5_meets,
        max_latency);
    if (p_withhold != 0) begin
      int withheld = 0;
      int cut = 0;
      // a withheld tag caught by a link reset may or may not have timed out first
      foreach (all_pieces[index]) begin
        if (all_pieces[index].withheld) withheld++;
        if (all_pieces[index].withheld && all_pieces[index].link_failed) cut++;
      end
      if (timeouts_seen > withheld || timeouts_seen < withheld - cut)
        fail($sformatf("%0d timeouts, expected %0d to %0d", timeouts_seen, withheld - cut, withheld
             ));
    end
    if (link_reset_open != 0 && link_fuzzy == 0) fail("no response was cut by the link reset");
    foreach (all_pieces[index]) begin
      Piece piece = all_pieces[index];
      if (piece.counted && !piece.released && (piece.rsp_sent || piece.stale_sent))
        fail($sformatf("tag %0d was answered but its request was never released", piece.tag));
    end
    $display("count releases %0d, after a timeout %0d", releases_seen, late_releases);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  endtask

  // watchdog
  initial begin
    wait (cycle > 0);
    while (cycle < longint'(max_cycles)) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog at %0d cycles", max_cycles);
  end

endmodule
