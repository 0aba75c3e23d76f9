`timescale 1ns / 1ps

module tb_ore;

  import acg_pkg::*;

  localparam int unsigned BLOCK_BITS = BLOCK_BYTES * 8;

  typedef struct {
    logic [AXI_ID_MAX_W-1:0] id;
    logic [ADDR_W-1:0]       addr;
    logic [AXI_LEN_W-1:0]    len;
    logic [AXI_SIZE_W-1:0]   size;
    logic [AXI_BURST_W-1:0]  burst;
    logic [AXI_ATOP_W-1:0]   atop;
  } areq_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
    logic                  misplaced;
    areq_t                 request;
  } wbeat_t;

  // expected error log report
  typedef struct {
    logic [3:0]        cause;
    logic [SLOT_W-1:0] data;
  } report_t;

  typedef struct {
    alloc_t                 alloc;
    logic                   check_dst;
    txn_hdr_t               hdr;
    logic [BLOCK_BITS-1:0]  data;
    logic [BLOCK_BYTES-1:0] data_check;
    logic [BLOCK_BYTES-1:0] mask;
    int unsigned            burst_number;
    longint                 w_need;
  } exp_t;

  // a request allocated and not yet taken by the packer
  typedef struct {
    txn_hdr_t               hdr;
    logic [BLOCK_BITS-1:0]  data;
    logic [BLOCK_BYTES-1:0] data_check;
    logic [BLOCK_BYTES-1:0] mask;
    int unsigned            burst_number;
  } push_t;

  // a tag in use is answered at ready_at; a counted one is then released to the engine and
  // freed some cycles later, as the reorder unit does
  typedef struct {
    logic [TAG_W-1:0]  tag;
    logic [GEN_W-1:0]  gen;
    longint            ready_at;
    bit                counted;
    bit                answered;
    logic [NODE_W-1:0] dst;
    bit                write;
  } tag_entry_t;

  logic                            clk;
  logic                            rst_n;

  logic                            s_awvalid;
  logic                            s_awready;
  areq_t                           aw_cur;
  logic                            s_wvalid;
  logic                            s_wready;
  wbeat_t                          w_cur;
  logic                            s_arvalid;
  logic                            s_arready;
  areq_t                           ar_cur;
  logic        [       NODE_W-1:0] node_id;
  window_t     [  NUM_WINDOWS-1:0] windows;
  logic                            tag_valid;
  logic        [        TAG_W-1:0] tag;
  logic        [        GEN_W-1:0] tag_gen;
  logic                            granule_valid;
  logic        [ROB_GRANULE_W-1:0] granule;
  logic                            alloc_valid;
  alloc_t                          alloc;
  logic                            req_valid;
  logic                            req_ready;
  txn_t                            req_txn;
  logic                            link_reset;
  logic                            decerr;
  dst_limit_t  [    NUM_NODES-1:0] dst_limit;
  logic                            release_valid;
  logic        [        TAG_W-1:0] release_tag;
  logic        [       NODE_W-1:0] release_dst;
  logic                            release_write;

  // test knobs
  string                           test;
  int                              n_bursts;
  int                              read_pct;
  int                              atomic_pct;
  int                              miss_pct;
  int                              wrap_pct;
  int                              fixed_pct;
  int                              narrow_pct;
  int                              unaligned_pct;
  int                              partial_pct;
  int                              long_pct;
  int                              bad_atomic_pct;
  int                              valid_pct;
  int                              wvalid_pct;
  int                              ready_pct;
  int                              tag_pool;
  int                              granule_pool;
  int                              return_max;
  int                              reset_every;
  int                              link_reset_pct;
  int                              max_cycles;
  int                              num_dsts;
  int                              req_limit;
  int                              req_limit_max;
  int                              write_limit;
  int                              write_limit_max;
  int                              limit_change_pct;
  int                              dead_dst;
  int                              release_pct;

  // scoreboard state
  areq_t                           ar_q              [        $];
  areq_t                           aw_q              [        $];
  wbeat_t                          w_q               [        $];
  exp_t                            rd_exp            [        $];
  exp_t                            wr_exp            [        $];
  push_t                           push_exp          [        $];
  tag_entry_t                      tag_free          [        $];
  tag_entry_t                      tag_busy          [        $];
  tag_entry_t                      gran_free         [        $];
  tag_entry_t                      gran_busy         [        $];
  tag_entry_t                      release_q         [        $];
  longint                          cycle;
  int                              errors;
  int                              generated;
  int                              burst_count;
  int                              allocs;
  int                              pushes;
  int                              local_decerr;
  logic                            axi_protocol;
  err_report_t                     err_decerr;
  err_report_t                     err_protocol;
  report_t                         exp_decerr        [        2] [$];
  report_t                         exp_proto         [        2] [$];
  areq_t                           exp_wlast         [        $];
  int                              wlast_pct;
  int                              proto_pct;
  int                              proto_reports     [        7];
  int                              decerr_reports;
  int                              decerr_pulses;
  int                              resets_done;
  longint                          first_push_cycle;
  longint                          last_push_cycle;
  longint                          first_w_cycle;
  longint                          last_w_cycle;
  int                              w_beats;
  longint                          ar_fire_cycle;
  longint                          ar_push_cycle;
  longint                          ar_alloc_cycle;
  bit                              in_reset_prev;
  int                              max_beats;
  int                              hits;
  int                              overlap_hits;
  int                              full_block_pieces;
  int                              hole_pieces;
  int                              compare_pushes;
  int                              first_cycle_fires;
  int                              first_wait;
  bit                              offer_after_reset;
  longint                          w_queued;
  longint                          w_accepted;
  longint                          w_held;
  longint                          write_need;
  bit                              write_expected;
  int                              w_budget;
  bit                              stall_watch;

  // destination count model
  int                              model_reqs        [NUM_NODES];
  int                              model_writes      [NUM_NODES];
  dst_limit_t  [    NUM_NODES-1:0] limit_prev;
  int                              limit_waits;
  int                              limit_meets;
  int                              limit_full_seen;
  int                              link_resets_seen;
  int                              releases;
  int                              max_reqs;
  int                              max_writes;
  int                              reinit_resumes;

  // address handshakes and window changes
  int                              ar_fires;
  int                              aw_fires;
  int                              changes_while_waiting;

  acg_ore u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_s_awvalid    (s_awvalid),
      .o_s_awready    (s_awready),
      .i_s_awid       (aw_cur.id),
      .i_s_awaddr     (aw_cur.addr),
      .i_s_awlen      (aw_cur.len),
      .i_s_awsize     (aw_cur.size),
      .i_s_awburst    (aw_cur.burst),
      .i_s_awatop     (aw_cur.atop),
      .i_s_wvalid     (s_wvalid),
      .o_s_wready     (s_wready),
      .i_s_wdata      (w_cur.data),
      .i_s_wstrb      (w_cur.strb),
      .i_s_wlast      (w_cur.last),
      .i_s_arvalid    (s_arvalid),
      .o_s_arready    (s_arready),
      .i_s_arid       (ar_cur.id),
      .i_s_araddr     (ar_cur.addr),
      .i_s_arlen      (ar_cur.len),
      .i_s_arsize     (ar_cur.size),
      .i_s_arburst    (ar_cur.burst),
      .i_node_id      (node_id),
      .i_windows      (windows),
      .i_tag_valid    (tag_valid),
      .i_tag          (tag),
      .i_tag_gen      (tag_gen),
      .i_granule_valid(granule_valid),
      .i_granule      (granule),
      .o_alloc_valid  (alloc_valid),
      .o_alloc        (alloc),
      .o_req_valid    (req_valid),
      .i_req_ready    (req_ready),
      .o_req_txn      (req_txn),
      .i_dst_limit    (dst_limit),
      .i_release_valid(release_valid),
      .i_release_tag  (release_tag),
      .i_release_dst  (release_dst),
      .i_release_write(release_write),
      .i_link_reset   (link_reset),
      .o_decerr       (decerr),
      .o_axi_protocol (axi_protocol),
      .o_err_decerr   (err_decerr),
      .o_err_protocol (err_protocol)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic int urange(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(input int pct);
    return int'($urandom % 100) < pct;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] random_beat();
    logic [AXI_DATA_W-1:0] value;
    for (int word = 0; word < AXI_DATA_W / 32; word++) value[32*word+:32] = $urandom;
    return value;
  endfunction

  // window table and its reference lookup
  task automatic setup_windows();
    for (int window = 0; window < NUM_WINDOWS; window++) begin
      int unsigned page_bits;
      logic [ADDR_W-WINDOW_LSB-1:0] mask;
      page_bits = $urandom % 24;
      mask      = {(ADDR_W - WINDOW_LSB) {1'b1}} << page_bits;
      if (chance(20)) mask = mask & {$urandom, $urandom};
      mask[ADDR_W-WINDOW_LSB-1]                 = 1'b1;
      windows[window].mask                      = mask;
      windows[window].base                      = {$urandom, $urandom} & mask;
      windows[window].base[ADDR_W-WINDOW_LSB-1] = 1'b0;
      windows[window].dst                       = NODE_W'($urandom % num_dsts);
      windows[window].enable                    = chance(80);
      // overlap an earlier window so that the lowest index must win
      if (window > 0 && chance(40)) begin
        windows[window].base = windows[urange(0, window-1)].base & mask;
      end
    end
    windows[0].enable = 1'b1;
  endtask

  function automatic bit lookup(input logic [ADDR_W-1:0] addr, output logic [NODE_W-1:0] dst);
    dst  = '0;
    hits = 0;
    for (int window = 0; window < NUM_WINDOWS; window++) begin
      if (windows[window].enable &&
          ((addr[ADDR_W-1:WINDOW_LSB] & windows[window].mask) ==
           (windows[window].base & windows[window].mask))) begin
        hits++;
      end
    end
    if (hits > 1) overlap_hits++;
    for (int window = 0; window < NUM_WINDOWS; window++) begin
      if (windows[window].enable &&
          ((addr[ADDR_W-1:WINDOW_LSB] & windows[window].mask) ==
           (windows[window].base & windows[window].mask))) begin
        dst = windows[window].dst;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr(input bit miss);
    logic [ADDR_W-1:0] addr;
    int window;
    addr = {$urandom, $urandom};
    if (miss) begin
      addr[ADDR_W-1] = 1'b1;
    end else begin
      do window = urange(0, NUM_WINDOWS - 1); while (!windows[window].enable);
      addr[ADDR_W-1:WINDOW_LSB] = (windows[window].base & windows[window].mask) |
          (addr[ADDR_W-1:WINDOW_LSB] & ~windows[window].mask);
    end
    return addr;
  endfunction

  // reference splitter: walks the burst beat by beat as the AXI address rules give it
  task automatic model_burst(input bit is_write, input areq_t request, ref wbeat_t beats[$],
                             input logic [NODE_W-1:0] dst);
    longint unsigned bytes;
    longint unsigned count;
    longint unsigned aligned;
    longint unsigned bound;
    longint unsigned beat_al;
    longint unsigned low;
    longint unsigned high;
    longint unsigned prev_high;
    bit wrap;
    bit fixed;
    bit open;
    exp_t piece;
    int unsigned piece_beats;
    logic [ADDR_W-1:0] first;
    logic [ADDR_W-1:0] last;

    bytes = 64'd1 << request.size;
    count = longint'(request.len) + 1;
    aligned = request.addr & ~(bytes - 1);
    wrap = (request.burst == BURST_WRAP) &&
        (request.len == 1 || request.len == 3 || request.len == 7 || request.len == 15);
    fixed = (request.burst == BURST_FIXED);
    bound = (request.addr / (bytes * count)) * (bytes * count);
    beat_al = aligned;
    open = 1'b0;
    prev_high = 0;
    piece_beats = 0;
    first = '0;
    last = '0;
    piece = '{default: '0};
    for (longint unsigned n = 0; n < count; n++) begin
      if (n > 0 && !fixed) begin
        beat_al += bytes;
        if (wrap && beat_al == bound + bytes * count) beat_al = bound;
      end
      low  = (n == 0 || fixed) ? request.addr : beat_al;
      high = beat_al + bytes - 1;
      if (!open || fixed || (low >> 8) != (prev_high >> 8) || low != prev_high + 1) begin
        piece.w_need = is_write ? w_queued - longint'(count) + longint'(n) : 0;
        if (open) finish_piece(is_write, request, dst, first, last, piece_beats, 1'b0, piece);
        open             = 1'b1;
        first            = low;
        piece_beats      = 0;
        piece.data       = '0;
        piece.mask       = '0;
        piece.data_check = '0;
      end
      last = high;
      piece_beats++;
      if (is_write) begin
        for (longint unsigned byte_addr = low; byte_addr <= high; byte_addr++) begin
          int unsigned lane;
          int unsigned block_byte;
          lane                        = int'(byte_addr % AXI_STRB_W);
          block_byte                  = int'(byte_addr % BLOCK_BYTES);
          piece.data[8*block_byte+:8] = beats[n].data[8*lane+:8];
          piece.mask[block_byte]      = beats[n].strb[lane];
        end
      end
      prev_high = high;
    end
    piece.w_need = is_write ? w_queued : 0;
    finish_piece(is_write, request, dst, first, last, piece_beats, 1'b1, piece);
  endtask

  task automatic finish_piece(input bit is_write, input areq_t request,
                              input logic [NODE_W-1:0] dst, input logic [ADDR_W-1:0] first,
                              input logic [ADDR_W-1:0] last, input int unsigned piece_beats,
                              input bit last_piece, input exp_t piece_in);
    exp_t piece;
    int unsigned first_ofs;
    int unsigned last_ofs;
    bit hole;
    piece     = piece_in;
    first_ofs = int'(first % BLOCK_BYTES);
    last_ofs  = int'(last % BLOCK_BYTES);
    if (last_ofs < first_ofs || (last >> 8) != (first >> 8)) begin
      $error("model piece leaves its block: %h..%h", first, last);
      errors++;
    end
    hole             = 1'b0;
    piece.data_check = '0;
    for (int unsigned block_byte = first_ofs; block_byte <= last_ofs; block_byte++) begin
      if (!piece.mask[block_byte]) hole = 1'b1;
      piece.data_check[block_byte] = piece.mask[block_byte];
    end
    piece.alloc               = '0;
    piece.alloc.id            = request.id;
    piece.alloc.on_r          = !is_write;
    piece.alloc.on_b          = is_write;
    piece.alloc.needs_granule = !is_write;
    piece.alloc.last_piece    = last_piece;
    piece.alloc.start         = first[BLOCK_OFS_W-1:0];
    piece.alloc.size          = request.size;
    piece.alloc.beats         = is_write ? '0 : BEATS_W'(piece_beats);
    piece.alloc.dst           = dst;
    piece.check_dst           = 1'b1;
    piece.hdr                 = '0;
    piece.hdr.vc              = VC_REQ;
    piece.hdr.opcode          = is_write ? OP_WRITE : OP_READ;
    piece.hdr.dst             = dst;
    piece.hdr.addr            = first;
    piece.hdr.len_m1          = BLOCK_OFS_W'(last_ofs - first_ofs);
    piece.hdr.first_chunk     = CHUNK_W'(first_ofs / SLOT_BYTES);
    piece.hdr.last_chunk      = CHUNK_W'(last_ofs / SLOT_BYTES);
    piece.hdr.has_data        = is_write;
    piece.hdr.has_mask        = is_write && hole;
    piece.hdr.size            = request.size;
    piece.burst_number        = burst_count;
    if (is_write) wr_exp.push_back(piece);
    else rd_exp.push_back(piece);
  endtask

  // one local answer for the whole burst
  task automatic model_local(input bit is_write, input areq_t request, input bit miss,
                             input logic [NODE_W-1:0] dst);
    exp_t piece;
    bit   returns_data;
    piece                     = '{default: '0};
    returns_data              = !is_write || request.atop[5];
    piece.alloc.id            = request.id;
    piece.alloc.on_r          = returns_data;
    piece.alloc.on_b          = is_write;
    piece.alloc.needs_granule = 1'b0;
    piece.alloc.local_err     = 1'b1;
    piece.alloc.local_resp    = miss ? RESP_DECERR : RESP_SLVERR;
    piece.alloc.last_piece    = 1'b1;
    piece.alloc.start         = request.addr[BLOCK_OFS_W-1:0];
    piece.alloc.size          = request.size;
    piece.alloc.beats         = returns_data ? BEATS_W'(request.len) + 1 : '0;
    piece.alloc.dst           = miss ? '0 : dst;
    piece.check_dst           = !miss;
    piece.burst_number        = burst_count;
    piece.w_need              = is_write ? w_queued : 0;
    if (miss) local_decerr++;
    if (is_write) wr_exp.push_back(piece);
    else rd_exp.push_back(piece);
  endtask

  // reference AXI rules for the subordinate; 0 when the request is legal
  function automatic int protocol_cause(input bit is_write, input areq_t request);
    longint unsigned bytes;
    opcode_e opcode;
    bytes = 64'd1 << request.size;
    if (is_write && request.atop != '0) return atomic_legal(request, opcode) ? 0 : 5;
    if (request.burst == 2'b11) return 1;
    if (request.burst == BURST_WRAP) begin
      if (!(request.len inside {8'd1, 8'd3, 8'd7, 8'd15})) return 2;
      if (request.addr % bytes != 0) return 3;
    end
    if (request.burst == BURST_INCR &&
        ((request.addr % 4096) & ~(bytes - 1)) + (longint'(request.len) + 1) * bytes > 4096)
      return 4;
    return 0;
  endfunction

  // error log record of a request, as the register map gives it
  function automatic logic [SLOT_W-1:0] request_record(input bit is_write, input areq_t request,
                                                       input int beats_left, input bit wlast);
    logic [SLOT_W-1:0] record;
    record        = '0;
    record[47:0]  = request.addr;
    record[55:48] = request.id;
    record[63:56] = request.len;
    record[66:64] = request.size;
    record[69:68] = request.burst;
    record[70]    = is_write;
    record[71]    = (request.atop != '0);
    record[77:72] = request.atop;
    record[88:80] = 9'(beats_left);
    record[96]    = wlast;
    return record;
  endfunction

  // reports checked in order per side against the reference rules
  task automatic check_reports();
    report_t expected;
    bit side;
    if (!rst_n) return;
    if (err_decerr.valid !== decerr) begin
      $error("decerr report %b with o_decerr %b at cycle %0d", err_decerr.valid, decerr, cycle);
      errors++;
    end
    if (axi_protocol !== err_protocol.valid) begin
      $error("protocol event %b with report %b at cycle %0d", axi_protocol, err_protocol.valid,
             cycle);
      errors++;
    end
    if (err_decerr.valid) begin
      decerr_reports++;
      side = err_decerr.data[70];
      if (exp_decerr[side].size() == 0) begin
        if (resets_done == 0) begin
          $error("decerr report %h without a window miss", err_decerr.data);
          errors++;
        end
      end else begin
        expected = exp_decerr[side].pop_front();
        if (err_decerr.cause !== expected.cause || err_decerr.data !== expected.data ||
            err_decerr.slot !== '0) begin
          $error("decerr report cause %0d data %h, expected %h", err_decerr.cause, err_decerr.data,
                 expected.data);
          errors++;
        end
      end
    end
    if (err_protocol.valid) begin
      if (err_protocol.cause inside {[4'd1 : 4'd6]}) proto_reports[err_protocol.cause]++;
      if (err_protocol.cause == 4'd6) begin
        areq_t request;
        logic [SLOT_W-1:0] fields;
        logic [SLOT_W-1:0] mask;
        if (exp_wlast.size() == 0) begin
          $error("wlast report %h without a misplaced WLAST", err_protocol.data);
          errors++;
        end else begin
          request     = exp_wlast.pop_front();
          // address and beat count are those of the current piece
          mask        = '1;
          mask[47:0]  = '0;
          mask[88:80] = '0;
          fields      = request_record(1'b1, request, 0, err_protocol.data[96]);
          if ((err_protocol.data & mask) !== (fields & mask) || err_protocol.data[88:80] == '0 ||
              err_protocol.data[47:BLOCK_OFS_W] < request.addr[47:BLOCK_OFS_W]) begin
            $error("wlast report %h, expected fields %h", err_protocol.data, fields);
            errors++;
          end
        end
      end else begin
        side = err_protocol.data[70];
        if (exp_proto[side].size() == 0) begin
          if (resets_done == 0) begin
            $error("protocol report %h without a violation", err_protocol.data);
            errors++;
          end
        end else begin
          expected = exp_proto[side].pop_front();
          if (err_protocol.cause !== expected.cause || err_protocol.data !== expected.data ||
              err_protocol.slot !== '0) begin
            $error("protocol report cause %0d data %h, expected cause %0d data %h",
                   err_protocol.cause, err_protocol.data, expected.cause, expected.data);
            errors++;
          end
        end
      end
    end
  endtask

  // reference atomic rules
  function automatic bit atomic_legal(input areq_t request, output opcode_e opcode);
    int unsigned bytes;
    int unsigned align;
    bit legal;
    bit wrap_ok;
    bytes  = 1 << request.size;
    align  = bytes;
    legal  = 1'b1;
    opcode = OP_ATOMIC_STORE;
    case (request.atop[5:4])
      2'b01: begin
        opcode = OP_ATOMIC_STORE;
        legal  = bytes <= 8;
      end
      2'b10: begin
        opcode = OP_ATOMIC_LOAD;
        legal  = bytes <= 8;
      end
      2'b11: begin
        if (request.atop == 6'b110000) begin
          opcode = OP_ATOMIC_SWAP;
          legal  = bytes <= 8;
        end else begin
          opcode = OP_ATOMIC_COMPARE;
          legal  = (request.atop == 6'b110001) && bytes >= 2 && bytes <= 32;
          align  = bytes / 2;
        end
      end
      default: legal = 1'b0;
    endcase
    // AXI5 gives an AtomicCompare addressed to the upper half of its window a WRAP burst, and
    // the subordinate takes INCR for either half
    wrap_ok = (opcode == OP_ATOMIC_COMPARE) && (request.addr % bytes != 0);
    if (request.len != 0) legal = 1'b0;
    if (!(request.burst == BURST_INCR || (request.burst == BURST_WRAP && wrap_ok))) legal = 1'b0;
    if (request.addr % align != 0) legal = 1'b0;
    return legal;
  endfunction

  task automatic model_atomic(input areq_t request, ref wbeat_t beats[$],
                              input logic [NODE_W-1:0] dst);
    exp_t piece;
    opcode_e opcode;
    int unsigned bytes;
    int unsigned first_ofs;
    void'(atomic_legal(request, opcode));
    bytes     = 1 << request.size;
    first_ofs = int'(request.addr % BLOCK_BYTES) & ~(bytes - 1);
    piece     = '{default: '0};
    for (int unsigned offset = 0; offset < bytes; offset++) begin
      int unsigned block_byte;
      block_byte                   = first_ofs + offset;
      piece.data[8*block_byte+:8]  = beats[0].data[8*(block_byte%AXI_STRB_W)+:8];
      piece.data_check[block_byte] = 1'b1;
    end
    piece.alloc.id            = request.id;
    piece.alloc.on_r          = request.atop[5];
    piece.alloc.on_b          = 1'b1;
    piece.alloc.needs_granule = request.atop[5];
    piece.alloc.last_piece    = 1'b1;
    piece.alloc.start         = request.addr[BLOCK_OFS_W-1:0];
    piece.alloc.size          = request.size;
    piece.alloc.beats         = request.atop[5] ? BEATS_W'(1) : '0;
    piece.alloc.dst           = dst;
    piece.check_dst           = 1'b1;
    piece.hdr.vc              = VC_REQ;
    piece.hdr.opcode          = opcode;
    piece.hdr.dst             = dst;
    piece.hdr.addr            = request.addr;
    piece.hdr.len_m1          = BLOCK_OFS_W'(bytes - 1);
    piece.hdr.first_chunk     = CHUNK_W'(first_ofs / SLOT_BYTES);
    piece.hdr.last_chunk      = CHUNK_W'((first_ofs + bytes - 1) / SLOT_BYTES);
    piece.hdr.has_data        = 1'b1;
    piece.hdr.size            = request.size;
    piece.hdr.atop            = request.atop;
    piece.burst_number        = burst_count;
    piece.w_need              = w_queued;
    wr_exp.push_back(piece);
  endtask

  // random bursts
  function automatic logic [AXI_LEN_W-1:0] clip_to_page(input areq_t request);
    longint unsigned bytes;
    longint unsigned room;
    longint unsigned max_beats;
    bytes     = 64'd1 << request.size;
    room      = 4096 - ((request.addr & ~(bytes - 1)) % 4096);
    max_beats = room / bytes;
    if (longint'(request.len) + 1 > max_beats) return AXI_LEN_W'(max_beats - 1);
    return request.len;
  endfunction

  function automatic areq_t random_request(input bit is_write);
    areq_t request;
    int mode;
    request.id   = AXI_ID_MAX_W'($urandom);
    request.atop = '0;
    request.size = chance(narrow_pct) ? AXI_SIZE_W'(urange(0, 6)) : 3'd7;
    request.addr = random_addr(chance(miss_pct));
    mode         = urange(0, 99);
    if (mode < wrap_pct) begin
      request.burst = BURST_WRAP;
      if (chance(90)) begin
        case (urange(
            0, 3
        ))
          0: request.len = 8'd1;
          1: request.len = 8'd3;
          2: request.len = 8'd7;
          default: request.len = 8'd15;
        endcase
        request.addr = request.addr & ~((64'd1 << request.size) - 1);
      end else begin
        request.len = AXI_LEN_W'(urange(0, 20));
        request.len = clip_to_page(request);
      end
    end else if (mode < wrap_pct + fixed_pct) begin
      request.burst = BURST_FIXED;
      request.len   = AXI_LEN_W'(urange(0, 15));
      if (!chance(unaligned_pct)) request.addr = request.addr & ~((64'd1 << request.size) - 1);
    end else begin
      request.burst = BURST_INCR;
      if (chance(long_pct)) request.len = AXI_LEN_W'($urandom);
      else if (chance(50)) request.len = AXI_LEN_W'(urange(0, 3));
      else request.len = AXI_LEN_W'(urange(0, 31));
      if (!chance(unaligned_pct)) request.addr = request.addr & ~((64'd1 << request.size) - 1);
      request.len = clip_to_page(request);
    end
    // protocol violations the subordinate must answer itself
    if (chance(proto_pct)) begin
      case (urange(
          0, 2
      ))
        0: request.burst = 2'b11;
        1: begin
          request.burst = BURST_INCR;
          request.size  = 3'd7;
          request.addr  = (request.addr & ~ADDR_W'(12'hFFF)) | ADDR_W'(12'hF00);
          request.len   = AXI_LEN_W'(urange(2, 20));
        end
        default: begin
          request.burst = BURST_WRAP;
          request.len   = AXI_LEN_W'(urange(0, 1) != 0 ? 5 : 2);
        end
      endcase
    end
    return request;
  endfunction

  function automatic areq_t random_atomic();
    areq_t request;
    int kind;
    int bytes;
    request.id    = AXI_ID_MAX_W'($urandom);
    request.addr  = random_addr(chance(miss_pct));
    request.len   = '0;
    request.burst = BURST_INCR;
    kind          = urange(0, 3);
    case (kind)
      0: request.atop = {2'b01, 4'($urandom)};
      1: request.atop = {2'b10, 4'($urandom)};
      2: request.atop = 6'b110000;
      default: request.atop = 6'b110001;
    endcase
    request.size = (kind == 3) ? AXI_SIZE_W'(urange(1, 5)) : AXI_SIZE_W'(urange(0, 3));
    bytes        = 1 << request.size;
    request.addr = request.addr & ~ADDR_W'(bytes - 1);
    if (kind == 3 && chance(50)) request.addr = request.addr + ADDR_W'(bytes / 2);
    if (chance(bad_atomic_pct)) begin
      case (urange(
          0, 5
      ))
        0: request.len = AXI_LEN_W'(urange(1, 3));
        1: request.size = (kind == 3) ? AXI_SIZE_W'(urange(6, 7)) : AXI_SIZE_W'(urange(4, 7));
        2: request.addr = request.addr | ADDR_W'(1);
        3: request.burst = chance(50) ? BURST_WRAP : BURST_FIXED;
        4: request.atop = {2'b11, 4'(urange(2, 15))};
        default: request.atop = {2'b00, 4'(urange(1, 15))};
      endcase
      if (kind == 3 && request.size == 3'd0) request.size = 3'd1;
    end
    return request;
  endfunction

  task automatic generate_burst(input bit is_write);
    bit atomic;
    atomic = is_write && chance(atomic_pct);
    queue_burst(is_write, atomic ? random_atomic() : random_request(is_write));
  endtask

  task automatic queue_burst(input bit is_write, input areq_t request);
    wbeat_t beats[$];
    logic [NODE_W-1:0] dst;
    bit hit;
    bit atomic;
    opcode_e opcode;
    int cause;
    int misplaced;
    atomic    = is_write && (request.atop != '0);
    hit       = lookup(request.addr, dst);
    cause     = protocol_cause(is_write, request);
    misplaced = (is_write && chance(wlast_pct)) ? urange(0, int'(request.len)) : -1;
    if (!hit)
      exp_decerr[is_write].push_back('{cause: 4'd1, data: request_record(is_write, request, 0, 0)
                                     });
    if (cause != 0)
      exp_proto[is_write].push_back('{cause: 4'(cause),
                                    data: request_record(is_write, request, 0, 0)});
    if (is_write) begin
      for (int n = 0; n <= int'(request.len); n++) begin
        wbeat_t beat;
        beat.request   = request;
        beat.misplaced = (n == misplaced);
        beat.data      = random_beat();
        if (chance(partial_pct)) begin
          beat.strb = {$urandom, $urandom, $urandom, $urandom};
          if (chance(50)) beat.strb = beat.strb | {$urandom, $urandom, $urandom, $urandom};
        end else begin
          beat.strb = '1;
        end
        beat.last = (n == int'(request.len)) ^ beat.misplaced;
        beats.push_back(beat);
        w_q.push_back(beat);
        w_queued++;
      end
      aw_q.push_back(request);
    end else begin
      ar_q.push_back(request);
    end
    if (!hit) model_local(is_write, request, 1'b1, dst);
    else if (cause != 0) model_local(is_write, request, 1'b0, dst);
    else if (atomic) model_atomic(request, beats, dst);
    else model_burst(is_write, request, beats, dst);
    burst_count++;
    generated++;
  endtask

  // resource pools as the reorder unit shows them
  task automatic fill_pools();
    tag_free.delete();
    tag_busy.delete();
    gran_free.delete();
    gran_busy.delete();
    release_q.delete();
    for (int entry = 0; entry < tag_pool; entry++) begin
      tag_free.push_back('{tag: TAG_W'(entry), gen: GEN_W'($urandom), default: 0});
    end
    for (int entry = 0; entry < granule_pool; entry++) begin
      gran_free.push_back('{tag: TAG_W'(entry), gen: '0, default: 0});
    end
    for (int node = 0; node < NUM_NODES; node++) begin
      model_reqs[node]   = 0;
      model_writes[node] = 0;
    end
  endtask

  // a counted tag is answered first and freed only after its release reached the engine;
  // the tags of a dead destination are never answered
  task automatic release_pools();
    for (int entry = tag_busy.size() - 1; entry >= 0; entry--) begin
      if (tag_busy[entry].ready_at <= cycle) begin
        if (tag_busy[entry].counted && !tag_busy[entry].answered) begin
          if (dead_dst < 0 || int'(tag_busy[entry].dst) != dead_dst) begin
            tag_busy[entry].answered = 1'b1;
            tag_busy[entry].ready_at = longint'(1) << 62;
            release_q.push_back(tag_busy[entry]);
          end
        end else begin
          tag_entry_t freed;
          freed     = tag_busy[entry];
          freed.gen = freed.gen + 1'b1;
          tag_free.push_back(freed);
          tag_busy.delete(entry);
        end
      end
    end
    for (int entry = gran_busy.size() - 1; entry >= 0; entry--) begin
      if (gran_busy[entry].ready_at <= cycle) begin
        gran_free.push_back(gran_busy[entry]);
        gran_busy.delete(entry);
      end
    end
  endtask

  // monitor and checks at the clock edge
  task automatic check_alloc();
    exp_t   expected;
    alloc_t got;
    if (!alloc_valid) return;
    allocs++;
    got = alloc;
    if (int'(got.beats) > max_beats) max_beats = int'(got.beats);
    if (int'(got.beats) == BLOCK_BYTES) full_block_pieces++;
    if (!tag_valid || tag_free.size() == 0 || tag != tag_free[0].tag) begin
      $error("allocation without a tag at cycle %0d", cycle);
      errors++;
    end
    if (got.needs_granule && (!granule_valid || gran_free.size() == 0)) begin
      $error("allocation without a granule at cycle %0d", cycle);
      errors++;
    end
    if (got.on_b) begin
      if (wr_exp.size() == 0) begin
        $error("unexpected write allocation %p", got);
        errors++;
        return;
      end
      expected = wr_exp.pop_front();
    end else begin
      if (rd_exp.size() == 0) begin
        $error("unexpected read allocation %p", got);
        errors++;
        return;
      end
      expected = rd_exp.pop_front();
    end
    if (!expected.check_dst) got.dst = expected.alloc.dst;
    if (got !== expected.alloc) begin
      $error("alloc mismatch (burst %0d) at cycle %0d\n  got      %p\n  expected %p",
             expected.burst_number, cycle, got, expected.alloc);
      errors++;
    end
    if (!expected.alloc.local_err) begin
      push_t item;
      item.hdr          = expected.hdr;
      item.hdr.src      = node_id;
      item.hdr.tag      = tag_free[0].tag;
      item.hdr.gen      = tag_free[0].gen;
      item.data         = expected.data;
      item.data_check   = expected.data_check;
      item.mask         = expected.mask;
      item.burst_number = expected.burst_number;
      push_exp.push_back(item);
      if (ar_alloc_cycle < 0 && !got.on_b) ar_alloc_cycle = cycle;
    end
    begin
      tag_entry_t used;
      used          = tag_free.pop_front();
      used.ready_at = cycle + urange(1, return_max);
      used.counted  = !got.local_err && !link_reset;
      used.answered = 1'b0;
      used.dst      = got.dst;
      used.write    = got.on_b;
      tag_busy.push_back(used);
    end
    if (got.needs_granule) begin
      tag_entry_t used;
      used          = gran_free.pop_front();
      used.ready_at = cycle + urange(1, return_max);
      gran_busy.push_back(used);
    end
  endtask

  // the packer side, in allocation order
  task automatic check_push();
    push_t expected;
    if (!(req_valid && req_ready)) return;
    if (push_exp.size() == 0) begin
      $error("push without allocation at cycle %0d", cycle);
      errors++;
      return;
    end
    expected = push_exp.pop_front();
    pushes++;
    if (req_txn.hdr.has_mask) hole_pieces++;
    if (expected.hdr.opcode == OP_ATOMIC_COMPARE) compare_pushes++;
    if (first_push_cycle < 0) first_push_cycle = cycle;
    last_push_cycle = cycle;
    if (ar_push_cycle < 0 && !expected.hdr.has_data) ar_push_cycle = cycle;
    if (req_txn.hdr !== expected.hdr) begin
      $error("header mismatch (burst %0d) at cycle %0d\n  got      %p\n  expected %p",
             expected.burst_number, cycle, req_txn.hdr, expected.hdr);
      errors++;
    end
    if (expected.hdr.has_data) begin
      logic [BLOCK_BITS-1:0] flat_data;
      flat_data = req_txn.data;
      for (int block_byte = 0; block_byte < BLOCK_BYTES; block_byte++) begin
        if (expected.data_check[block_byte] &&
            flat_data[8*block_byte+:8] !== expected.data[8*block_byte+:8]) begin
          $error("data byte %0d mismatch (burst %0d): got %h expected %h", block_byte,
                 expected.burst_number, flat_data[8*block_byte+:8], expected.data[8*block_byte+:8]);
          errors++;
          break;
        end
      end
    end
    if (expected.hdr.has_mask && req_txn.mask !== expected.mask) begin
      $error("mask mismatch (burst %0d)\n  got      %h\n  expected %h", expected.burst_number,
             req_txn.mask, expected.mask);
      errors++;
    end
  endtask

  bit ar_fire;
  bit aw_fire;
  bit w_fire;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    ar_fire = s_arvalid && s_arready;
    aw_fire = s_awvalid && s_awready;
    w_fire  = s_wvalid && s_wready;
    if (!rst_n) begin
      if (in_reset_prev && (s_arready || s_awready || s_wready)) begin
        $error("ready asserted in reset at cycle %0d", cycle);
        errors++;
      end
      in_reset_prev = 1'b1;
    end else begin
      // the burst offered in the first cycle out of reset must be taken within three cycles
      if (in_reset_prev && offer_after_reset) begin
        offer_after_reset = 1'b0;
        first_wait        = 3;
        if (!s_arvalid && !s_awvalid) begin
          $error("no burst offered in the first cycle after reset");
          errors++;
        end
      end else if (first_wait > 0) begin
        if (ar_fire || aw_fire) begin
          first_cycle_fires++;
          first_wait        = 0;
          offer_after_reset = 1'b0;
        end else if (--first_wait == 0) begin
          $error("burst offered in the first cycle after reset was not taken");
          errors++;
        end
      end
      in_reset_prev = 1'b0;
      if (ar_fire && ar_fire_cycle < 0) ar_fire_cycle = cycle;
      if (ar_fire) ar_fires++;
      if (aw_fire) aw_fires++;
      if (w_fire) begin
        if (first_w_cycle < 0) first_w_cycle = cycle;
        last_w_cycle = cycle;
        w_beats++;
        w_accepted++;
      end
      if (decerr) decerr_pulses++;
      if (w_fire && w_cur.misplaced) exp_wlast.push_back(w_cur.request);
      check_reports();
      if (stall_watch) begin
        if (alloc_valid || req_valid) begin
          $error("allocation or push while W is withheld at cycle %0d", cycle);
          errors++;
        end
        if (!tag_valid || !granule_valid) begin
          $error("tag or granule pool empty during the W stall at cycle %0d", cycle);
          errors++;
        end
      end
      check_offer();
      check_push();
      check_alloc();
      // the request register is dropped by a link reset and its tag fails
      if (link_reset) push_exp.delete();
      update_counts();
    end
  end

  // a remote piece is allocated only while its destination is under both of its limits, as
  // they stood in the cycle before
  task automatic check_offer();
    int node;
    if (alloc_valid && !alloc.local_err) begin
      node = int'(alloc.dst);
      if (model_reqs[node] >= int'(limit_prev[node].req)) begin
        $error("request allocated to node %0d with %0d in flight, limit %0d at cycle %0d", node,
               model_reqs[node], limit_prev[node].req, cycle);
        errors++;
      end
      if (alloc.on_b && model_writes[node] >= int'(limit_prev[node].write)) begin
        $error("write allocated to node %0d with %0d in flight, limit %0d at cycle %0d", node,
               model_writes[node], limit_prev[node].write, cycle);
        errors++;
      end
    end
    if (u_dut.resources != '0 && (u_dut.resources & ~u_dut.under_limit) != '0) limit_waits++;
    limit_prev = dst_limit;
  endtask

  // destination counts as the engine must keep them
  task automatic update_counts();
    if (link_reset) begin
      for (int node = 0; node < NUM_NODES; node++) begin
        model_reqs[node]   = 0;
        model_writes[node] = 0;
      end
      link_resets_seen++;
      return;
    end
    if (release_valid) begin
      releases++;
      model_reqs[release_dst]--;
      if (release_write) model_writes[release_dst]--;
      if (alloc_valid && !alloc.local_err && alloc.dst == release_dst) limit_meets++;
    end
    if (alloc_valid && !alloc.local_err) begin
      model_reqs[alloc.dst]++;
      if (alloc.on_b) model_writes[alloc.dst]++;
      if (model_reqs[alloc.dst] > max_reqs) max_reqs = model_reqs[alloc.dst];
      if (model_writes[alloc.dst] > max_writes) max_writes = model_writes[alloc.dst];
      if (model_reqs[alloc.dst] == int'(dst_limit[alloc.dst].req)) limit_full_seen++;
      if (dead_dst >= 0 && int'(alloc.dst) == dead_dst) reinit_resumes++;
    end
  endtask

  // the engine's counts against the model, after the edge
  task automatic compare_counts();
    for (int node = 0; node < NUM_NODES; node++) begin
      if (int'(u_dut.u_limit.req_count_r[node]) != model_reqs[node] ||
          int'(u_dut.u_limit.write_count_r[node]) != model_writes[node]) begin
        $error("node %0d counts %0d requests and %0d writes, model %0d and %0d at cycle %0d", node,
               u_dut.u_limit.req_count_r[node], u_dut.u_limit.write_count_r[node],
               model_reqs[node], model_writes[node], cycle);
        errors++;
      end
    end
  endtask

  // releases reach the engine one per cycle; a tag is freed some cycles after its release
  task automatic drive_release();
    release_valid = 1'b0;
    release_tag   = TAG_W'($urandom);
    release_dst   = NODE_W'($urandom);
    release_write = 1'($urandom);
    if (release_q.size() == 0 || !chance(release_pct)) return;
    release_valid = 1'b1;
    release_tag   = release_q[0].tag;
    release_dst   = release_q[0].dst;
    release_write = release_q[0].write;
    void'(release_q.pop_front());
    foreach (tag_busy[entry]) begin
      if (tag_busy[entry].tag == release_tag && tag_busy[entry].answered) begin
        tag_busy[entry].counted  = 1'b0;
        tag_busy[entry].ready_at = cycle + urange(1, return_max);
      end
    end
  endtask

  // a link reset ends every count; answered tags are freed and the rest return unanswered
  task automatic drop_counts();
    release_q.delete();
    foreach (tag_busy[entry]) begin
      if (tag_busy[entry].counted) begin
        tag_busy[entry].counted = 1'b0;
        if (tag_busy[entry].answered || tag_busy[entry].ready_at > cycle + return_max) begin
          tag_busy[entry].ready_at = cycle + urange(1, return_max);
        end
      end
    end
  endtask

  task automatic change_limit();
    int node;
    node                  = urange(0, num_dsts - 1);
    dst_limit[node].req   = REQ_LIMIT_W'(urange(1, req_limit_max));
    dst_limit[node].write = WR_LIMIT_W'(urange(1, write_limit_max));
  endtask

  task automatic setup_limits();
    for (int node = 0; node < NUM_NODES; node++) begin
      dst_limit[node].req   = REQ_LIMIT_W'(req_limit);
      dst_limit[node].write = WR_LIMIT_W'(write_limit);
      if (req_limit_max > 0) dst_limit[node].req = REQ_LIMIT_W'(urange(1, req_limit_max));
      if (write_limit_max > 0) dst_limit[node].write = WR_LIMIT_W'(urange(1, write_limit_max));
    end
    limit_prev = dst_limit;
  endtask

  // drivers, after the edge
  always @(negedge clk) begin
    if (!rst_n) begin
      s_arvalid = 1'b0;
      s_awvalid = 1'b0;
      s_wvalid  = 1'b0;
    end else begin
      if (ar_fire) void'(ar_q.pop_front());
      if (aw_fire) void'(aw_q.pop_front());
      if (w_fire) begin
        void'(w_q.pop_front());
        if (w_budget > 0) w_budget--;
      end
      if (!s_arvalid || ar_fire) begin
        s_arvalid = (ar_q.size() != 0) && (offer_after_reset || chance(valid_pct));
      end
      if (s_arvalid) ar_cur = ar_q[0];
      if (!s_awvalid || aw_fire) begin
        s_awvalid = (aw_q.size() != 0) && (offer_after_reset || chance(valid_pct));
      end
      if (s_awvalid) aw_cur = aw_q[0];
      if (!s_wvalid || w_fire) begin
        s_wvalid = (w_q.size() != 0) && (w_budget != 0) && chance(wvalid_pct);
      end
      if (s_wvalid) w_cur = w_q[0];
    end
    ar_fire = 1'b0;
    aw_fire = 1'b0;
    w_fire  = 1'b0;
    if (rst_n) compare_counts();
    if (link_reset) drop_counts();
    release_pools();
    drive_release();
    if (rst_n && chance(limit_change_pct)) change_limit();
    tag_valid     = tag_free.size() != 0;
    tag           = tag_valid ? tag_free[0].tag : TAG_W'($urandom);
    tag_gen       = tag_valid ? tag_free[0].gen : GEN_W'($urandom);
    granule_valid = gran_free.size() != 0;
    granule       = granule_valid ? ROB_GRANULE_W'(gran_free[0].tag) : ROB_GRANULE_W'($urandom);
    req_ready     = chance(ready_pct);
    link_reset    = chance(link_reset_pct);
  end

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    push_exp.delete();
    repeat (cycles) @(negedge clk);
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    rd_exp.delete();
    wr_exp.delete();
    foreach (exp_decerr[side]) exp_decerr[side].delete();
    foreach (exp_proto[side]) exp_proto[side].delete();
    exp_wlast.delete();
    fill_pools();
    w_queued   = 0;
    w_accepted = 0;
    resets_done++;
  endtask

  // keep the channels supplied
  task automatic run_traffic(input int count);
    int next_reset;
    next_reset = (reset_every > 0) ? urange(reset_every / 2, reset_every) : -1;
    while (generated < count) begin
      @(negedge clk);
      if (next_reset == 0) begin
        apply_reset(urange(1, 6));
        // release between edges so that the first burst is offered in the first cycle
        @(posedge clk);
        #0.5;
        generate_burst(chance(50));
        offer_after_reset = 1'b1;
        rst_n             = 1'b1;
        next_reset        = urange(reset_every / 2, reset_every);
      end else if (next_reset > 0) begin
        next_reset--;
      end
      if (ar_q.size() < 4 && chance(read_pct)) generate_burst(1'b0);
      if (aw_q.size() < 4 && chance(100 - read_pct)) generate_burst(1'b1);
    end
    wait_drain();
  endtask

  task automatic wait_drain();
    while (ar_q.size() != 0 || aw_q.size() != 0 || w_q.size() != 0 || rd_exp.size() != 0 ||
           wr_exp.size() != 0) begin
      @(negedge clk);
    end
    repeat (20) @(negedge clk);
  endtask

  // directed checks
  task automatic latency_test();
    areq_t request;
    logic [NODE_W-1:0] dst;
    request = '{
        id: 8'h5A,
        addr: random_addr(1'b0),
        len: 8'd1,
        size: 3'd7,
        burst: BURST_INCR,
        atop: '0
    };
    request.addr[7:0] = '0;
    request.addr[11:8] = 4'h0;
    void'(lookup(request.addr, dst));
    repeat (10) @(negedge clk);
    ar_fire_cycle  = -1;
    ar_alloc_cycle = -1;
    ar_push_cycle  = -1;
    ar_q.push_back(request);
    model_burst(1'b0, request, w_q, dst);
    burst_count++;
    wait_drain();
    $display("AR accepted to tag allocation: %0d cycles, to request push: %0d cycles",
             ar_alloc_cycle - ar_fire_cycle, ar_push_cycle - ar_fire_cycle);
    if (ar_alloc_cycle - ar_fire_cycle > 4 || ar_alloc_cycle < 0) begin
      $error("AR to allocation latency %0d exceeds 4 cycles", ar_alloc_cycle - ar_fire_cycle);
      errors++;
    end
    if (ar_push_cycle - ar_fire_cycle > 5 || ar_push_cycle < 0) begin
      $error("AR to push latency %0d exceeds 5 cycles", ar_push_cycle - ar_fire_cycle);
      errors++;
    end
  endtask

  task automatic stream_test(input bit is_write, input int count, input int beats_per_piece);
    longint push_span;
    longint limit;
    for (int n = 0; n < count; n++) begin
      areq_t request;
      logic [NODE_W-1:0] dst;
      wbeat_t beats[$];
      request = '{
          id: AXI_ID_MAX_W'(n),
          addr: random_addr(1'b0),
          len: AXI_LEN_W'(beats_per_piece - 1),
          size: 3'd7,
          burst: BURST_INCR,
          atop: '0
      };
      request.addr[7:0] = '0;
      void'(lookup(request.addr, dst));
      if (is_write) begin
        for (int beat = 0; beat < beats_per_piece; beat++) begin
          wbeat_t item;
          item.data      = random_beat();
          item.strb      = '1;
          item.last      = (beat == beats_per_piece - 1);
          item.misplaced = 1'b0;
          item.request   = request;
          beats.push_back(item);
          w_q.push_back(item);
          w_queued++;
        end
        aw_q.push_back(request);
      end else begin
        ar_q.push_back(request);
      end
      model_burst(is_write, request, beats, dst);
      burst_count++;
    end
    first_push_cycle = -1;
    first_w_cycle    = -1;
    w_beats          = 0;
    wait_drain();
    push_span = last_push_cycle - first_push_cycle + 1;
    limit     = is_write ? count * beats_per_piece : count;
    $display("%s stream: %0d pieces of %0d beats pushed in %0d cycles",
             is_write ? "write" : "read", count, beats_per_piece, push_span);
    if (push_span > limit) begin
      $error("%s stream slower than one beat per cycle: %0d pieces in %0d cycles",
             is_write ? "write" : "read", count, push_span);
      errors++;
    end
    if (is_write) begin
      $display("W beats: %0d accepted in %0d cycles", w_beats, last_w_cycle - first_w_cycle + 1);
      if (last_w_cycle - first_w_cycle + 1 != w_beats) begin
        $error("W channel below one beat per cycle");
        errors++;
      end
    end
  endtask

  // hand-picked bursts at the splitting limits, each sent as a read and as a write
  task automatic corner_test();
    areq_t list[$];
    areq_t request;
    logic [ADDR_W-1:0] base;
    base       = random_addr(1'b0);
    base[11:0] = '0;
    list.push_back('{id: 8'd1, addr: base, len: 8'd255, size: 3'd0, burst: BURST_INCR,
                   atop: '0});
    list.push_back('{id: 8'd2, addr: base | 48'h080, len: 8'd255, size: 3'd0,
                   burst: BURST_INCR, atop: '0});
    list.push_back('{id: 8'd3, addr: base, len: 8'd31, size: 3'd7, burst: BURST_INCR, atop: '0
                   });
    list.push_back('{id: 8'd4, addr: base | 48'hF0F, len: 8'd0, size: 3'd7, burst: BURST_INCR,
                   atop: '0});
    list.push_back('{id: 8'd5, addr: base | 48'h3FF, len: 8'd1, size: 3'd1, burst: BURST_INCR,
                   atop: '0});
    list.push_back('{id: 8'd6, addr: base | 48'h780, len: 8'd15, size: 3'd7, burst: BURST_WRAP,
                   atop: '0});
    list.push_back('{id: 8'd7, addr: base | 48'h900, len: 8'd15, size: 3'd7, burst: BURST_WRAP,
                   atop: '0});
    list.push_back('{id: 8'd8, addr: base | 48'h170, len: 8'd15, size: 3'd4, burst: BURST_WRAP,
                   atop: '0});
    list.push_back('{id: 8'd9, addr: base | 48'h03B, len: 8'd1, size: 3'd0, burst: BURST_WRAP,
                   atop: '0});
    list.push_back('{id: 8'd10, addr: base | 48'h0C0, len: 8'd3, size: 3'd6, burst: BURST_WRAP,
                   atop: '0});
    list.push_back('{id: 8'd11, addr: base | 48'h0C1, len: 8'd15, size: 3'd7,
                   burst: BURST_FIXED, atop: '0});
    list.push_back('{id: 8'd12, addr: base | 48'h100, len: 8'd2, size: 3'd5, burst: BURST_WRAP,
                   atop: '0});
    list.push_back('{id: 8'd13, addr: base | 48'h1F3, len: 8'd6, size: 3'd2, burst: 2'b11,
                   atop: '0});
    list.push_back('{id: 8'd14, addr: base | 48'hFFF, len: 8'd0, size: 3'd0, burst: BURST_INCR,
                   atop: '0});
    list.push_back('{id: 8'd15, addr: base | 48'h0FF, len: 8'd1, size: 3'd0, burst: BURST_INCR,
                   atop: '0});
    // unaligned wrap starts follow the same address rules
    list.push_back('{id: 8'd16, addr: base | 48'h20D, len: 8'd3, size: 3'd2, burst: BURST_WRAP,
                   atop: '0});
    list.push_back('{id: 8'd17, addr: base | 48'h5C5, len: 8'd7, size: 3'd6, burst: BURST_WRAP,
                   atop: '0});
    list.push_back('{id: 8'd18, addr: base | 48'h6F9, len: 8'd15, size: 3'd4,
                   burst: BURST_WRAP, atop: '0});
    // bursts that cross a 4 KB boundary
    list.push_back('{id: 8'd19, addr: base | 48'hF80, len: 8'd1, size: 3'd7, burst: BURST_INCR,
                   atop: '0});
    list.push_back('{id: 8'd20, addr: base | 48'hFFE, len: 8'd1, size: 3'd1, burst: BURST_INCR,
                   atop: '0});
    foreach (list[entry]) begin
      queue_burst(1'b0, list[entry]);
      queue_burst(1'b1, list[entry]);
    end
    // every atomic kind at its smallest and largest size
    for (int kind = 0; kind < 4; kind++) begin
      for (int size = 0; size <= 5; size++) begin
        request = '{
            id: AXI_ID_MAX_W'(8'h40 + 8 * kind + size),
            addr: base | 48'h3E0,
            len: '0,
            size: AXI_SIZE_W'(size),
            burst: BURST_INCR,
            atop: '0
        };
        case (kind)
          0: request.atop = 6'b010000;
          1: request.atop = 6'b101000;
          2: request.atop = 6'b110000;
          default: request.atop = 6'b110001;
        endcase
        queue_burst(1'b1, request);
        if (kind == 3 && size >= 1) begin
          request.addr = request.addr + ADDR_W'((1 << size) / 2);
          queue_burst(1'b1, request);
        end
      end
    end
    wait_drain();
    if (full_block_pieces != 1) begin
      $error("expected exactly one read piece of 256 beats, saw %0d", full_block_pieces);
      errors++;
    end
  endtask

  // single-beat WRAP atomics: legal only for an AtomicCompare on the upper half of its window
  task automatic atomic_wrap_test();
    areq_t request;
    logic [ADDR_W-1:0] base;
    int sent;
    int refused;
    base        = random_addr(1'b0);
    base[11:0]  = '0;
    sent        = 0;
    refused     = 0;
    partial_pct = 0;
    for (int size = 1; size <= 5; size++) begin
      int bytes;
      bytes = 1 << size;
      // upper half, WRAP and INCR
      request = '{
          id: AXI_ID_MAX_W'(8'h20 + size),
          addr: (base | 48'h200) + ADDR_W'(bytes / 2),
          len: '0,
          size: AXI_SIZE_W'(size),
          burst: BURST_WRAP,
          atop: 6'b110001
      };
      queue_burst(1'b1, request);
      request.burst = BURST_INCR;
      queue_burst(1'b1, request);
      sent += 2;
      // lower half with WRAP, upper half with FIXED or two beats
      request.addr  = base | 48'h200;
      request.burst = BURST_WRAP;
      queue_burst(1'b1, request);
      request.addr  = (base | 48'h200) + ADDR_W'(bytes / 2);
      request.burst = BURST_FIXED;
      queue_burst(1'b1, request);
      request.burst = BURST_WRAP;
      request.len   = 8'd1;
      queue_burst(1'b1, request);
      refused += 3;
    end
    // store, load and swap never take WRAP
    for (int kind = 0; kind < 3; kind++) begin
      for (int size = 0; size <= 3; size++) begin
        request = '{
            id: AXI_ID_MAX_W'(8'h30 + 4 * kind + size),
            addr: base | 48'h340,
            len: '0,
            size: AXI_SIZE_W'(size),
            burst: BURST_WRAP,
            atop: '0
        };
        case (kind)
          0: request.atop = 6'b010000;
          1: request.atop = 6'b100001;
          default: request.atop = 6'b110000;
        endcase
        queue_burst(1'b1, request);
        refused++;
      end
    end
    wait_drain();
    if (compare_pushes != sent) begin
      $error("%0d AtomicCompare requests sent, expected %0d", compare_pushes, sent);
      errors++;
    end
    if (proto_reports[5] != refused || proto_reports[2] != 0 || proto_reports[3] != 0) begin
      $error("%0d atomic, %0d wrap length and %0d wrap alignment reports, expected %0d, 0, 0",
             proto_reports[5], proto_reports[2], proto_reports[3], refused);
      errors++;
    end
  endtask

  // writes whose W data is withheld
  task automatic queue_write(input areq_t request, input int strobe_pct);
    int saved_pct;
    saved_pct   = partial_pct;
    partial_pct = strobe_pct;
    queue_burst(1'b1, request);
    partial_pct = saved_pct;
  endtask

  task automatic hold_w(input int cycles);
    stall_watch = 1'b1;
    repeat (cycles) @(negedge clk);
    stall_watch = 1'b0;
  endtask

  // pieces allocated so far must be exactly those whose last beat has been taken
  task automatic check_write_pieces(input longint needs[$], input string label);
    int ready;
    int done;
    ready = 0;
    foreach (needs[piece]) if (needs[piece] <= w_accepted) ready++;
    done = needs.size() - wr_exp.size();
    if (done != ready) begin
      $error("%s: %0d write pieces allocated after %0d W beats, expected %0d", label, done,
             w_accepted, ready);
      errors++;
    end
  endtask

  task automatic w_stall_test();
    localparam int STALL_CYCLES = 4000;
    localparam int GAP_CYCLES = 1000;
    localparam int AW_WAIT_CYCLES = 2000;
    areq_t request;
    longint needs[$];
    longint total;
    int waited;

    // full block, two blocks, partial strobes, atomic store, window miss
    w_budget = 0;
    request = '{
        id: 8'h21,
        addr: random_addr(1'b0),
        len: 8'd1,
        size: 3'd7,
        burst: BURST_INCR,
        atop: '0
    };
    request.addr[7:0] = '0;
    queue_write(request, 0);
    request.id        = 8'h22;
    request.addr      = random_addr(1'b0);
    request.addr[8:0] = '0;
    request.len       = 8'd3;
    queue_write(request, 0);
    request.id        = 8'h23;
    request.addr      = random_addr(1'b0);
    request.addr[7:0] = '0;
    request.len       = 8'd1;
    queue_write(request, 100);
    request.id   = 8'h24;
    request.addr = random_addr(1'b0) & ~ADDR_W'(7);
    request.len  = '0;
    request.size = 3'd3;
    request.atop = 6'b010000;
    queue_write(request, 0);
    request.id         = 8'h25;
    request.addr       = random_addr(1'b1);
    request.addr[11:0] = '0;
    request.len        = 8'd2;
    request.size       = 3'd7;
    request.atop       = '0;
    queue_write(request, 0);
    foreach (wr_exp[piece]) needs.push_back(wr_exp[piece].w_need);
    total = w_queued;

    hold_w(STALL_CYCLES);
    $display("W withheld for %0d cycles: %0d of 5 AW accepted, %0d write pieces waiting",
             STALL_CYCLES, 5 - aw_q.size(), wr_exp.size());
    check_write_pieces(needs, "stall");

    // one beat at a time, each followed by a long gap
    while (w_accepted < total) begin
      w_budget = 1;
      while (w_budget != 0) @(negedge clk);
      repeat (GAP_CYCLES) @(negedge clk);
      check_write_pieces(needs, "gap");
    end
    wait_drain();

    // late W beats while a later AW waits behind them
    needs.delete();
    w_budget = 0;
    request = '{
        id: 8'h31,
        addr: random_addr(1'b0),
        len: 8'd3,
        size: 3'd7,
        burst: BURST_INCR,
        atop: '0
    };
    request.addr[8:0] = '0;
    queue_write(request, 0);
    total             = w_queued;
    request.id        = 8'h32;
    request.addr      = random_addr(1'b0);
    request.addr[7:0] = '0;
    request.len       = 8'd1;
    queue_write(request, 0);
    foreach (wr_exp[piece]) needs.push_back(wr_exp[piece].w_need);
    waited      = 0;
    stall_watch = 1'b1;
    while (aw_q.size() != 0 && waited < AW_WAIT_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    stall_watch = 1'b0;
    if (aw_q.size() != 0) begin
      $error("second AW not accepted within %0d cycles while W is withheld", AW_WAIT_CYCLES);
      errors++;
    end
    hold_w(STALL_CYCLES);
    check_write_pieces(needs, "second AW in");

    // the first burst's beats only
    w_budget = int'(total - w_accepted);
    while (w_budget != 0) @(negedge clk);
    repeat (GAP_CYCLES) @(negedge clk);
    check_write_pieces(needs, "first burst's W");
    w_budget = -1;
    wait_drain();
    check_write_pieces(needs, "end");
  endtask

  // every answered tag is released and every count returns to zero
  function automatic bit counts_pending();
    if (release_q.size() != 0) return 1'b1;
    foreach (tag_busy[entry]) begin
      if (tag_busy[entry].counted && int'(tag_busy[entry].dst) != dead_dst) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic settle_counts();
    int waited;
    waited = 0;
    while (counts_pending() && waited < 100000) begin
      @(negedge clk);
      waited++;
    end
    repeat (4) @(negedge clk);
    for (int node = 0; node < NUM_NODES; node++) begin
      if (dead_dst >= 0 && node == dead_dst) continue;
      if (u_dut.u_limit.req_count_r[node] != '0 || u_dut.u_limit.write_count_r[node] != '0) begin
        $error("node %0d idle with %0d requests and %0d writes counted", node,
               u_dut.u_limit.req_count_r[node], u_dut.u_limit.write_count_r[node]);
        errors++;
      end
    end
  endtask

  // window words rewritten while requests wait behind a long burst
  function automatic bit burst_pending(input int unsigned number);
    foreach (rd_exp[entry]) if (rd_exp[entry].burst_number == number) return 1'b1;
    foreach (wr_exp[entry]) if (wr_exp[entry].burst_number == number) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [NODE_W-1:0] other_dst(input logic [NODE_W-1:0] dst);
    return NODE_W'((int'(dst) + urange(1, num_dsts - 1)) % num_dsts);
  endfunction

  task automatic wait_fires(input bit is_write, input int count);
    do @(negedge clk); while ((is_write ? aw_fires : ar_fires) < count);
  endtask

  // Each round sends, on one channel, a 4 KB burst A that waits on the tag pool and then
  // requests B to F. The window of B changes its destination, the lower of C's two windows is
  // disabled and a window moves onto D's page, all once D has been accepted, so B, C and D
  // must keep the windows of their handshakes. E's destination and F's enable change in the
  // cycle after their handshakes, so E and F must take the new words.
  task automatic window_change_test();
    for (int round = 0; round < n_bursts; round++) begin
      bit is_write;
      int fires;
      int order[$];
      int window_a;
      int window_b;
      int window_c_low;
      int window_c_high;
      int window_d;
      int window_e;
      int window_f;
      int unsigned first_burst;
      logic [ADDR_W-WINDOW_LSB-1:0] page_high;
      logic [ADDR_W-WINDOW_LSB-1:0] page[7];
      areq_t request[6];
      logic [NODE_W-1:0] dst_e_old;
      logic [NODE_W-1:0] dst_e_new;

      is_write = round[0];
      fires    = is_write ? aw_fires : ar_fires;

      // windows
      order.delete();
      for (int window = 0; window < NUM_WINDOWS; window++) begin
        windows[window].enable = 1'b0;
        windows[window].dst    = NODE_W'($urandom % num_dsts);
        windows[window].mask   = '1;
        windows[window].base   = {$urandom, $urandom};
        order.push_back(window);
      end
      order.shuffle();
      window_a      = order[0];
      window_b      = order[1];
      window_c_low  = (order[2] < order[3]) ? order[2] : order[3];
      window_c_high = (order[2] < order[3]) ? order[3] : order[2];
      window_d      = order[4];
      window_e      = order[5];
      window_f      = order[6];
      page_high     = {$urandom, $urandom};
      page_high[ADDR_W-WINDOW_LSB-1] = 1'b0;
      foreach (page[number]) page[number] = {page_high[ADDR_W-WINDOW_LSB-1:3], 3'(number)};
      windows[window_a].base      = page[0];
      windows[window_b].base      = page[1];
      windows[window_c_low].base  = page[2];
      windows[window_c_high].base = page[2];
      windows[window_c_high].dst  = other_dst(windows[window_c_low].dst);
      windows[window_d].base      = page[4];
      windows[window_e].base      = page[5];
      windows[window_f].base      = page[6];
      foreach (order[entry]) if (entry < 6) windows[order[entry]].enable = 1'b1;

      // requests; D's page 3 has no window
      request[0] = '{
          id: AXI_ID_MAX_W'($urandom),
          addr: {page[0], 12'h000},
          len: 8'd31,
          size: 3'd7,
          burst: BURST_INCR,
          atop: '0
      };
      for (int number = 1; number < 6; number++) begin
        request[number] = '{
            id: AXI_ID_MAX_W'($urandom),
            addr: {page[number+(number>=4)], 4'($urandom), 8'h00},
            len: 8'd1,
            size: 3'd7,
            burst: BURST_INCR,
            atop: '0
        };
      end

      // expected routes: A to D by the words as they stand, E and F by the words they follow
      first_burst = burst_count;
      for (int number = 0; number < 4; number++) queue_burst(is_write, request[number]);
      dst_e_old = windows[window_e].dst;
      dst_e_new = other_dst(dst_e_old);
      windows[window_e].dst = dst_e_new;
      queue_burst(is_write, request[4]);
      windows[window_e].dst = dst_e_old;
      windows[window_f].enable = 1'b1;
      queue_burst(is_write, request[5]);
      windows[window_f].enable = 1'b0;

      // B, C and D waiting
      wait_fires(is_write, fires + 4);
      repeat (urange(1, 4)) @(negedge clk);
      for (int number = 1; number < 4; number++) begin
        if (burst_pending(first_burst + number)) begin
          changes_while_waiting++;
        end else begin
          $error("round %0d: request %0d was allocated before its window changed", round, number);
          errors++;
        end
      end
      windows[window_b].dst          = other_dst(windows[window_b].dst);
      windows[window_c_low].enable   = 1'b0;
      windows[window_d].base         = page[3];

      // E and F in the cycle after their handshakes
      wait_fires(is_write, fires + 5);
      windows[window_e].dst = dst_e_new;
      wait_fires(is_write, fires + 6);
      windows[window_f].enable = 1'b1;
      wait_drain();
    end
    $display("%0d window changes landed while their requests waited", changes_while_waiting);
  endtask

  // the limit tests must have met what they aim at
  task automatic check_coverage();
    if (req_limit_max > 0 || req_limit < 8) begin
      if (limit_full_seen == 0 || limit_waits == 0) begin
        $error("no destination reached its limit");
        errors++;
      end
      if (limit_meets == 0 && (req_limit_max > 1 || (req_limit > 1 && req_limit < 8))) begin
        $error("no allocation met a release on one destination");
        errors++;
      end
    end
    if (dead_dst >= 0) begin
      int limit_dead;
      limit_dead = int'(dst_limit[dead_dst].req);
      $display("%0d allocations to the unanswering node %0d, limit %0d", reinit_resumes, dead_dst,
               limit_dead);
      if (reinit_resumes <= limit_dead || link_resets_seen == 0) begin
        $error("link resets did not release the unanswering node's count");
        errors++;
      end
    end
  endtask

  task automatic get_knobs();
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("bursts=%d", n_bursts)) n_bursts = 2000;
    if (!$value$plusargs("read_pct=%d", read_pct)) read_pct = 50;
    if (!$value$plusargs("atomic_pct=%d", atomic_pct)) atomic_pct = 10;
    if (!$value$plusargs("miss_pct=%d", miss_pct)) miss_pct = 10;
    if (!$value$plusargs("wlast_pct=%d", wlast_pct)) wlast_pct = 0;
    if (!$value$plusargs("proto_pct=%d", proto_pct)) proto_pct = 0;
    if (!$value$plusargs("wrap_pct=%d", wrap_pct)) wrap_pct = 20;
    if (!$value$plusargs("fixed_pct=%d", fixed_pct)) fixed_pct = 10;
    if (!$value$plusargs("narrow_pct=%d", narrow_pct)) narrow_pct = 60;
    if (!$value$plusargs("unaligned_pct=%d", unaligned_pct)) unaligned_pct = 30;
    if (!$value$plusargs("partial_pct=%d", partial_pct)) partial_pct = 30;
    if (!$value$plusargs("long_pct=%d", long_pct)) long_pct = 10;
    if (!$value$plusargs("bad_atomic_pct=%d", bad_atomic_pct)) bad_atomic_pct = 25;
    if (!$value$plusargs("valid_pct=%d", valid_pct)) valid_pct = 70;
    if (!$value$plusargs("wvalid_pct=%d", wvalid_pct)) wvalid_pct = 70;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("tags=%d", tag_pool)) tag_pool = 16;
    if (!$value$plusargs("granules=%d", granule_pool)) granule_pool = 8;
    if (!$value$plusargs("return_max=%d", return_max)) return_max = 40;
    if (!$value$plusargs("reset_every=%d", reset_every)) reset_every = 0;
    if (!$value$plusargs("link_reset_pct=%d", link_reset_pct)) link_reset_pct = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    if (!$value$plusargs("dsts=%d", num_dsts)) num_dsts = NUM_NODES;
    if (!$value$plusargs("req_limit=%d", req_limit)) req_limit = DST_REQ_LIMIT;
    if (!$value$plusargs("req_limit_max=%d", req_limit_max)) req_limit_max = 0;
    if (!$value$plusargs("write_limit=%d", write_limit)) write_limit = DST_WRITE_LIMIT;
    if (!$value$plusargs("write_limit_max=%d", write_limit_max)) write_limit_max = 0;
    if (!$value$plusargs("limit_change_pct=%d", limit_change_pct)) limit_change_pct = 0;
    if (!$value$plusargs("dead_dst=%d", dead_dst)) dead_dst = -1;
    if (!$value$plusargs("release_pct=%d", release_pct)) release_pct = 100;
  endtask

  // cycle watchdog
  initial begin
    wait (max_cycles > 0);
    while (cycle < max_cycles) @(posedge clk);
    $fatal(1, "watchdog: test %s still running after %0d cycles (read %0d, write %0d left)", test,
           max_cycles, rd_exp.size(), wr_exp.size());
  end

  initial begin
    cycle          = 0;
    errors         = 0;
    generated      = 0;
    burst_count    = 0;
    allocs         = 0;
    pushes         = 0;
    local_decerr   = 0;
    decerr_pulses  = 0;
    resets_done    = 0;
    decerr_reports = 0;
    foreach (proto_reports[cause]) proto_reports[cause] = 0;
    first_push_cycle  = -1;
    last_push_cycle   = -1;
    first_w_cycle     = -1;
    last_w_cycle      = -1;
    w_beats           = 0;
    ar_fire_cycle     = -1;
    ar_push_cycle     = -1;
    ar_alloc_cycle    = -1;
    in_reset_prev     = 1'b0;
    max_beats         = 0;
    overlap_hits      = 0;
    full_block_pieces = 0;
    hole_pieces       = 0;
    compare_pushes    = 0;
    first_cycle_fires = 0;
    first_wait        = 0;
    max_cycles        = 0;
    w_queued          = 0;
    w_accepted        = 0;
    w_held            = 0;
    write_need        = 0;
    write_expected    = 1'b0;
    w_budget          = -1;
    stall_watch       = 1'b0;
    limit_waits       = 0;
    limit_meets       = 0;
    limit_full_seen   = 0;
    link_resets_seen  = 0;
    releases          = 0;
    max_reqs          = 0;
    max_writes        = 0;
    reinit_resumes    = 0;
    ar_fires          = 0;
    aw_fires          = 0;
    changes_while_waiting = 0;
    release_valid     = 1'b0;
    release_tag       = '0;
    release_dst       = '0;
    release_write     = 1'b0;
    get_knobs();
    setup_limits();
    node_id = NODE_W'($urandom);
    setup_windows();
    fill_pools();
    rst_n      = 1'b0;
    s_arvalid  = 1'b0;
    s_awvalid  = 1'b0;
    s_wvalid   = 1'b0;
    link_reset = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    case (test)
      "latency": latency_test();
      "corners": corner_test();
      "atomic_wrap": atomic_wrap_test();
      "read_stream": stream_test(1'b0, n_bursts, 2);
      "write_stream": stream_test(1'b1, n_bursts, 2);
      "write_stream_short": stream_test(1'b1, n_bursts, 1);
      "w_stall": w_stall_test();
      "window_change": window_change_test();
      default: run_traffic(n_bursts);
    endcase

    $display(
        "reports: decerr %0d, protocol burst %0d, wrap length %0d, wrap alignment %0d, page %0d, atomic %0d, wlast %0d",
        decerr_reports, proto_reports[1], proto_reports[2], proto_reports[3], proto_reports[4],
        proto_reports[5], proto_reports[6]);
    if (resets_done == 0 && (exp_decerr[0].size() + exp_decerr[1].size() + exp_proto[0].size() +
                             exp_proto[1].size() + exp_wlast.size()) != 0) begin
      $error("error reports never seen: decerr %0d %0d, protocol %0d %0d, wlast %0d",
             exp_decerr[0].size(), exp_decerr[1].size(), exp_proto[0].size(), exp_proto[1].size(),
             exp_wlast.size());
      errors++;
    end
    if (wlast_pct != 0 && proto_reports[6] == 0) begin
      $error("no misplaced WLAST was reported");
      errors++;
    end
    if (decerr_pulses != local_decerr && resets_done == 0) begin
      $error("o_decerr pulsed %0d times for %0d window misses", decerr_pulses, local_decerr);
      errors++;
    end
    if (rd_exp.size() != 0 || wr_exp.size() != 0) begin
      $error("pieces never allocated: read %0d, write %0d", rd_exp.size(), wr_exp.size());
      errors++;
    end
    settle_counts();
    if (resets_done != 0 && first_cycle_fires != resets_done) begin
      $error("%0d of %0d bursts offered right after reset were taken", first_cycle_fires,
             resets_done);
      errors++;
    end
    $display("test %s: %0d bursts, %0d allocations, %0d pushes, %0d misses, %0d resets, %0d cycles",
             test, burst_count, allocs, pushes, local_decerr, resets_done, cycle);
    $display("largest piece %0d R beats, %0d pieces of 256 beats, %0d masked writes", max_beats,
             full_block_pieces, hole_pieces);
    $display("%0d bursts hit more than one window", overlap_hits);
    $display("largest count %0d requests and %0d writes, %0d allocations reached a limit",
             max_reqs, max_writes, limit_full_seen);
    $display("%0d cycles waited on a limit, %0d releases (%0d met an allocation), %0d link resets",
             limit_waits, releases, limit_meets, link_resets_seen);
    check_coverage();
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // oldest expected write, read a quarter period after the falling edge so that the drivers
  // and the model have settled before the next rising edge
  always @(negedge clk) begin
    #0.25;
    w_held         = w_accepted;
    write_expected = wr_exp.size() != 0;
    write_need     = write_expected ? wr_exp[0].w_need : 0;
  end

`ifndef SYNTHESIS
  // verible-verilog-format off
  a_write_alloc_after_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && alloc.on_b |-> write_expected && w_held >= write_need)
  else $error("write allocated with %0d of %0d W beats taken", w_held, write_need);
  // verible-verilog-format on
`endif

endmodule
