`timescale 1ns / 1ps

module tb_ibc;
  import acg_pkg::*;

  localparam int unsigned NODE = 6'd9;
  localparam longint unsigned REGION_BASE = 64'h0000_1000_0000;
  localparam longint unsigned REGION_SIZE = 64'h1_0000;
  localparam longint unsigned SHARED_ADDR = 64'h0000_2000_0040;
  localparam longint unsigned ERR_SLV_BASE = 64'h00EE_0000_0000;
  localparam longint unsigned ERR_DEC_BASE = 64'h00DD_0000_0000;
  localparam longint unsigned ERR_WR_BASE = 64'h00CC_0000_0000;
  localparam int unsigned MAX_SRC = 8;
  localparam int unsigned HELD_REQ = 128;
  localparam int unsigned HELD_WR = 32;
  localparam real HELD_TOLERANCE = 0.1;

  typedef logic [BLOCK_CHUNKS-1:0][SLOT_W-1:0] block_data_t;

  // settings
  string test_name;
  int unsigned num_requests;
  int unsigned mem_latency;
  int unsigned mem_jitter;
  int unsigned mem_channels;
  int unsigned channel_step;
  int unsigned isolation_mode;
  int unsigned source_cap;
  int unsigned ready_pct;
  int unsigned rsp_ready_pct;
  int unsigned idle_pct;
  int unsigned gap_pct;
  int unsigned interleave;
  int unsigned excl_support;
  int unsigned excl_fail_pct;
  int unsigned retry_limit;
  int unsigned num_blocks;
  int unsigned block_base;
  int unsigned pct_read;
  int unsigned pct_write;
  int unsigned pct_atomic;
  int unsigned pct_error;
  int unsigned pct_memerr;
  int unsigned pct_wrerr;
  int unsigned admit_value;
  int unsigned timeout_cycles;
  int unsigned bandwidth_mode;
  int unsigned shared_mode;
  int unsigned b2b_mode;
  int unsigned epoch_mode;
  int unsigned link_resets;
  int unsigned block_mode;
  int unsigned reset_mode;
  int unsigned small_mode;
  int unsigned max_cycles_x100;
  int unsigned pool_mode;
  int unsigned held_mode;
  int unsigned held_writes;
  int unsigned held_window;
  int unsigned slow_lat;
  int unsigned hold_hdr_value;
  int unsigned hold_gran_value;
  bit hold_set;
  int unsigned sources[$];
  longint unsigned trace_block;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  // dut signals
  logic req_hdr_valid;
  txn_hdr_t req_hdr;
  slot_info_vec_t req_info;
  logic [PAY_W-1:0] slots;
  logic m_awvalid, m_awready, m_awlock;
  logic [M_ID_W-1:0] m_awid;
  logic [ADDR_W-1:0] m_awaddr;
  logic [AXI_LEN_W-1:0] m_awlen;
  logic [AXI_SIZE_W-1:0] m_awsize;
  logic [AXI_BURST_W-1:0] m_awburst;
  logic [AXI_CACHE_W-1:0] m_awcache;
  logic [AXI_PROT_W-1:0] m_awprot;
  logic m_wvalid, m_wready, m_wlast;
  logic [AXI_DATA_W-1:0] m_wdata;
  logic [AXI_STRB_W-1:0] m_wstrb;
  logic m_bvalid, m_bready;
  logic [M_ID_W-1:0] m_bid;
  logic [AXI_RESP_W-1:0] m_bresp;
  logic m_arvalid, m_arready, m_arlock;
  logic [M_ID_W-1:0] m_arid;
  logic [ADDR_W-1:0] m_araddr;
  logic [AXI_LEN_W-1:0] m_arlen;
  logic [AXI_SIZE_W-1:0] m_arsize;
  logic [AXI_BURST_W-1:0] m_arburst;
  logic [AXI_CACHE_W-1:0] m_arcache;
  logic [AXI_PROT_W-1:0] m_arprot;
  logic m_rvalid, m_rready, m_rlast;
  logic [M_ID_W-1:0] m_rid;
  logic [AXI_DATA_W-1:0] m_rdata;
  logic [AXI_RESP_W-1:0] m_rresp;
  logic rsp_valid, rsp_ready;
  txn_t rsp_txn;
  logic credit_hdr, credit_data;
  logic [NUM_SOURCES-1:0][ADMIT_W-1:0] admit_limit;
  hold_limit_t [NUM_SOURCES-1:0] hold_limit;
  logic hold_excess;
  logic [3:0] atomic_retry_limit;
  logic [EPOCH_W-1:0] epoch;
  logic link_reset;
  logic store_busy;
  logic decerr, slverr;
  err_report_t err_decerr;
  err_report_t err_slverr;
  logic [NUM_SOURCES-1:0] admit_stall;

  // error reports expected from the requests made: class 0 decerr, 1 slverr
  typedef struct {
    int unsigned            cls;
    logic [ERR_CAUSE_W-1:0] cause;
    txn_hdr_t               hdr;
  } report_t;
  report_t report_expect[$];
  int unsigned report_kind;
  int unsigned reports_seen[2];
  longint unsigned stall_cycles[NUM_SOURCES];
  logic [NUM_SOURCES-1:0][ADMIT_W-1:0] admit_limit_q;

  acg_ibc dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_req_hdr_valid     (req_hdr_valid),
      .i_req_hdr           (req_hdr),
      .i_req_info          (req_info),
      .i_slots             (slots),
      .o_m_awvalid         (m_awvalid),
      .i_m_awready         (m_awready),
      .o_m_awid            (m_awid),
      .o_m_awaddr          (m_awaddr),
      .o_m_awlen           (m_awlen),
      .o_m_awsize          (m_awsize),
      .o_m_awburst         (m_awburst),
      .o_m_awlock          (m_awlock),
      .o_m_awcache         (m_awcache),
      .o_m_awprot          (m_awprot),
      .o_m_wvalid          (m_wvalid),
      .i_m_wready          (m_wready),
      .o_m_wdata           (m_wdata),
      .o_m_wstrb           (m_wstrb),
      .o_m_wlast           (m_wlast),
      .i_m_bvalid          (m_bvalid),
      .o_m_bready          (m_bready),
      .i_m_bid             (m_bid),
      .i_m_bresp           (m_bresp),
      .o_m_arvalid         (m_arvalid),
      .i_m_arready         (m_arready),
      .o_m_arid            (m_arid),
      .o_m_araddr          (m_araddr),
      .o_m_arlen           (m_arlen),
      .o_m_arsize          (m_arsize),
      .o_m_arburst         (m_arburst),
      .o_m_arlock          (m_arlock),
      .o_m_arcache         (m_arcache),
      .o_m_arprot          (m_arprot),
      .i_m_rvalid          (m_rvalid),
      .o_m_rready          (m_rready),
      .i_m_rid             (m_rid),
      .i_m_rdata           (m_rdata),
      .i_m_rresp           (m_rresp),
      .i_m_rlast           (m_rlast),
      .o_rsp_valid         (rsp_valid),
      .i_rsp_ready         (rsp_ready),
      .o_rsp_txn           (rsp_txn),
      .o_credit_req_hdr    (credit_hdr),
      .o_credit_req_data   (credit_data),
      .i_node_id           (6'(NODE)),
      .i_admit_limit       (admit_limit),
      .i_hold_limit        (hold_limit),
      .o_hold_excess       (hold_excess),
      .i_atomic_retry_limit(atomic_retry_limit),
      .i_epoch             (epoch),
      .i_link_reset        (link_reset),
      .o_store_busy        (store_busy),
      .o_decerr            (decerr),
      .o_slverr            (slverr),
      .o_err_decerr        (err_decerr),
      .o_err_slverr        (err_slverr),
      .o_admit_stall       (admit_stall)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  function automatic void fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  // memory contents
  function automatic logic [BEAT_W-1:0] init_word(input longint unsigned word_addr);
    logic [BEAT_W-1:0] word;
    for (int i = 0; i < BEAT_W / 32; i++) begin
      logic [31:0] mix;
      mix = 32'(word_addr) * 32'h9E37_79B1 + 32'(i) * 32'h85EB_CA77 + 32'(word_addr >> 32);
      mix = mix ^ (mix >> 15);
      mix = mix * 32'h2C1B_3C6D;
      word[32*i+:32] = mix ^ (mix >> 12);
    end
    return word;
  endfunction

  logic [BEAT_W-1:0] mem_words[longint unsigned];
  logic [BEAT_W-1:0] ref_words[longint unsigned];

  function automatic logic [BEAT_W-1:0] mem_get(input longint unsigned word_addr);
    if (mem_words.exists(word_addr)) return mem_words[word_addr];
    return init_word(word_addr);
  endfunction

  function automatic logic [7:0] ref_byte(input longint unsigned addr);
    logic [BEAT_W-1:0] word;
    word = ref_words.exists(addr >> 7) ? ref_words[addr>>7] : init_word(addr >> 7);
    return word[8*(addr%128)+:8];
  endfunction

  function automatic void ref_set(input longint unsigned addr, input logic [7:0] value);
    logic [BEAT_W-1:0] word;
    word                  = ref_words.exists(addr >> 7) ? ref_words[addr>>7] : init_word(addr >> 7);
    word[8*(addr%128)+:8] = value;
    ref_words[addr>>7]    = word;
  endfunction

  // reference model
  typedef struct {
    txn_hdr_t    hdr;
    block_data_t data;
    bit          shared;
    bit          old;
    bit          counted;
    bit          wr;
    int unsigned sent_cycle;
  } expect_t;

  expect_t expected[int unsigned];
  int unsigned outstanding_reads[longint unsigned];
  int unsigned tag_next[NUM_SOURCES];
  int unsigned responses;
  int unsigned shared_seen[longint unsigned];
  longint unsigned shared_count;
  longint unsigned shared_init;
  int unsigned excl_writes[longint unsigned];
  longint unsigned unknown_blocks[$];

  function automatic string hdr_str(input txn_hdr_t hdr);
    return $sformatf(
        {
          "op %h src %0d dst %0d tag %0d gen %0d addr %h len %0d chunks %0d..%0d data %0d mask %0d",
          " size %0d atop %h resp %0d"
        },
        hdr.opcode,
        hdr.src,
        hdr.dst,
        hdr.tag,
        hdr.gen,
        hdr.addr,
        hdr.len_m1,
        hdr.first_chunk,
        hdr.last_chunk,
        hdr.has_data,
        hdr.has_mask,
        hdr.size,
        hdr.atop,
        hdr.resp
    );
  endfunction

  function automatic int unsigned key_of(input int unsigned src, input int unsigned tag);
    return src * NUM_TAGS + tag;
  endfunction

  function automatic bit is_big(input logic [AXI_ATOP_W-1:0] atop);
    return atop[3] && (atop[5:4] == ATOP_STORE || atop[5:4] == ATOP_LOAD);
  endfunction

  // atomic on the reference image, giving back the original bytes
  function automatic void ref_atomic(
      input logic [ADDR_W-1:0] addr, input logic [2:0] size, input logic [AXI_ATOP_W-1:0] atop,
      input logic [BLOCK_BYTES*8-1:0] operand, output logic [BLOCK_BYTES*8-1:0] orig);
    int unsigned bytes;
    longint unsigned block;
    int unsigned offset;
    orig   = '0;
    bytes  = 1 << size;
    block  = addr & ~64'hFF;
    offset = addr & 8'hFF;
    if (atop == ATOP_COMPARE) begin
      int unsigned half;
      bit equal;
      half  = bytes / 2;
      equal = 1;
      for (int unsigned i = 0; i < half; i++) begin
        orig[8*(offset+i)+:8] = ref_byte(block + offset + i);
        if (orig[8*(offset+i)+:8] != operand[8*(offset+i)+:8]) equal = 0;
      end
      if (equal) begin
        for (int unsigned i = 0; i < half; i++) begin
          ref_set(block + offset + i, operand[8*((offset+i)^half)+:8]);
        end
      end
    end else begin
      longint unsigned mem_value;
      longint unsigned op_value;
      longint unsigned result;
      longint unsigned width_mask;
      longint signed mem_signed;
      longint signed op_signed;
      bit big;
      big       = is_big(atop);
      mem_value = 0;
      op_value  = 0;
      for (int unsigned i = 0; i < bytes; i++) begin
        int unsigned shift;
        shift                 = big ? 8 * (bytes - 1 - i) : 8 * i;
        orig[8*(offset+i)+:8] = ref_byte(block + offset + i);
        mem_value |= longint'(orig[8*(offset+i)+:8]) << shift;
        op_value |= longint'(operand[8*(offset+i)+:8]) << shift;
      end
      width_mask = (bytes == 8) ? 64'hFFFF_FFFF_FFFF_FFFF : ((64'd1 << (8 * bytes)) - 1);
      mem_signed = longint'(mem_value << (64 - 8 * bytes)) >>> (64 - 8 * bytes);
      op_signed  = longint'(op_value << (64 - 8 * bytes)) >>> (64 - 8 * bytes);
      if (atop == ATOP_SWAP) result = op_value;
      else begin
        case (atop[2:0])
          AOP_ADD:  result = (mem_value + op_value) & width_mask;
          AOP_CLR:  result = mem_value & ~op_value;
          AOP_EOR:  result = mem_value ^ op_value;
          AOP_SET:  result = mem_value | op_value;
          AOP_SMAX: result = (op_signed > mem_signed) ? op_value : mem_value;
          AOP_SMIN: result = (op_signed < mem_signed) ? op_value : mem_value;
          AOP_UMAX: result = (op_value > mem_value) ? op_value : mem_value;
          default:  result = (op_value < mem_value) ? op_value : mem_value;
        endcase
      end
      for (int unsigned i = 0; i < bytes; i++) begin
        int unsigned shift;
        shift = big ? 8 * (bytes - 1 - i) : 8 * i;
        ref_set(block + offset + i, 8'(result >> shift));
      end
    end
  endfunction

  // request generation
  typedef struct {
    txn_t txn;
    bit   valid;
    bit   broken;
  } pending_t;

  pending_t next_req;
  bit made_broken;

  // requester model: end-to-end limits per source, counted from request to response, where a
  // source never has more requests open than it has tags
  int unsigned req_limit[NUM_SOURCES];
  int unsigned wr_limit[NUM_SOURCES];
  int unsigned req_open[NUM_SOURCES];
  int unsigned wr_open[NUM_SOURCES];
  bit src_off[NUM_SOURCES];
  bit writes_only[NUM_SOURCES];

  function automatic bit src_ready(input int unsigned src);
    if (src_off[src]) return 0;
    if (req_limit[src] != 0 && req_open[src] >= req_limit[src]) return 0;
    if (writes_only[src] && wr_limit[src] != 0 && wr_open[src] >= wr_limit[src]) return 0;
    return 1;
  endfunction

  function automatic bit any_source_ready();
    foreach (sources[i]) if (src_ready(sources[i])) return 1;
    return 0;
  endfunction

  function automatic void recount_open();
    foreach (req_open[i]) begin
      req_open[i] = 0;
      wr_open[i]  = 0;
    end
    foreach (expected[key]) begin
      req_open[key/NUM_TAGS]++;
      if (expected[key].wr) wr_open[key/NUM_TAGS]++;
    end
  endfunction

  int unsigned kind_count[4];
  int unsigned broken_pct;
  int unsigned broken_sent;
  int unsigned generated;
  int unsigned hdr_credits;
  int unsigned data_credits;
  int unsigned src_turn;
  bit gen_paused;

  // beats placed by hand, each of which may also carry the link reset
  typedef struct {
    bit               hdr_valid;
    txn_hdr_t         hdr;
    slot_info_vec_t   info;
    logic [PAY_W-1:0] slots;
    bit               link_reset;
  } manual_t;

  manual_t manual_beats[$];
  bit manual_reset_open;
  int unsigned stale_mode;
  int unsigned stale_reads;
  int unsigned stale_writes;
  int unsigned stale_sources;
  int unsigned stale_held_writes;
  int unsigned mask_read_pct;
  bit hold_r;
  bit hold_w;
  bit hold_b;
  int unsigned ar_taken;
  int unsigned aw_taken;

  function automatic longint unsigned region_of(input int unsigned src);
    return REGION_BASE + src * REGION_SIZE;
  endfunction

  function automatic void rand_range(output int unsigned start, output int unsigned stop);
    int unsigned pick;
    pick = $urandom_range(0, 9);
    if (small_mode) begin
      start = $urandom_range(0, 255);
      stop  = start + $urandom_range(0, 15 - start % 16);
    end else if (pick < 3) begin
      start = 0;
      stop  = 255;
    end else if (pick < 5) begin
      start = $urandom_range(0, 15) * 16;
      stop  = start + $urandom_range(0, 255 - start);
    end else begin
      start = $urandom_range(0, 255);
      stop  = start + $urandom_range(0, (255 - start) % 40);
    end
  endfunction

  function automatic void make_request(output txn_t txn);
    int unsigned src;
    int unsigned kind;
    int unsigned start;
    int unsigned stop;
    longint unsigned block;
    int unsigned tag;
    int unsigned roll;
    expect_t exp;

    txn         = '0;
    made_broken = 0;
    report_kind = 0;
    while (!src_ready(sources[src_turn])) src_turn = (src_turn + 1) % sources.size();
    src      = sources[src_turn];
    src_turn = (src_turn + 1) % sources.size();
    if (b2b_mode) src = sources[0];
    // tags are taken in turn, skipping those still open
    tag = tag_next[src];
    while (expected.exists(key_of(src, tag))) tag = (tag + 1) % NUM_TAGS;
    tag_next[src] = (tag + 1) % NUM_TAGS;

    roll          = $urandom_range(0, 99);
    if (roll < pct_read) kind = 0;
    else if (roll < pct_read + pct_write) kind = 1;
    else if (roll < pct_read + pct_write + pct_atomic) kind = 2;
    else kind = 3;
    if (shared_mode) kind = 2;
    if (writes_only[src]) kind = 1;
    else if (kind != 0 && wr_limit[src] != 0 && wr_open[src] >= wr_limit[src]) kind = 0;

    block = region_of(src) + 256 * (block_base + $urandom_range(0, num_blocks - 1));
    // the first source reads only the fastest channel and the others only the slowest
    if (isolation_mode)
      block = region_of(
          src
      ) + 256 * (mem_channels * $urandom_range(
          0, num_blocks - 1
      ) + ((src == sources[0]) ? 0 : mem_channels - 1));
    if (b2b_mode) block = region_of(src) + 256 * (generated % num_blocks);
    if (pct_memerr != 0 && $urandom_range(0, 99) < pct_memerr)
      block = ($urandom_range(
          0, 1
      ) ? ERR_SLV_BASE : ERR_DEC_BASE) + region_of(
          src
      ) + 256 * $urandom_range(
          0, 3
      );
    // atomics whose write local memory refuses after a good read
    if (kind == 2 && pct_wrerr != 0 && coin(pct_wrerr))
      block = ERR_WR_BASE + region_of(src) + 256 * $urandom_range(0, 3);
    // a write must not pass a read of its own source that is still out, so a free block is
    // preferred and otherwise the write is held back until those reads are answered
    for (
        int unsigned attempt = 0;
        attempt < 16 && (kind == 1 || kind == 2) && !b2b_mode && outstanding_reads.exists(
            block
        ) && outstanding_reads[block] != 0;
        attempt++
    ) begin
      block = (block & ~64'hFFFF) + 256 * (block_base + $urandom_range(0, num_blocks - 1));
    end

    txn.hdr.vc     = VC_REQ;
    txn.hdr.src    = 6'(src);
    txn.hdr.dst    = 6'(NODE);
    txn.hdr.tag    = 9'(tag);
    txn.hdr.gen    = 3'($urandom_range(0, 7));
    exp.hdr        = '0;
    exp.data       = '0;
    exp.shared     = 0;
    exp.old        = 0;
    exp.counted    = 0;
    exp.sent_cycle = cycle;
    exp.hdr.vc     = VC_RSP;
    exp.hdr.src    = 6'(NODE);
    exp.hdr.dst    = 6'(src);
    exp.hdr.tag    = txn.hdr.tag;
    exp.hdr.gen    = txn.hdr.gen;
    exp.hdr.resp   = RESP_OKAY;

    if (kind == 0 || kind == 1) begin
      rand_range(start, stop);
      if (bandwidth_mode) begin
        start = 0;
        stop  = 255;
      end
      txn.hdr.opcode      = (kind == 0) ? OP_READ : OP_WRITE;
      txn.hdr.addr        = ADDR_W'(block + start);
      txn.hdr.len_m1      = 8'(stop - start);
      txn.hdr.first_chunk = 4'(start / 16);
      txn.hdr.last_chunk  = 4'(stop / 16);
      txn.hdr.size        = 3'd7;
      txn.hdr.has_data    = (kind == 1);
      if (kind == 1) begin
        // a broken write loses its tail in the unpacker and must change nothing
        made_broken      = (broken_pct != 0) && coin(broken_pct) && (generated + 1 < num_requests);
        txn.hdr.has_mask = $urandom_range(0, 1);
        for (int unsigned c = 0; c < BLOCK_CHUNKS; c++) begin
          for (int unsigned w = 0; w < 4; w++) txn.data[c][32*w+:32] = $urandom();
        end
        for (int unsigned b = start; b <= stop; b++) begin
          bit on;
          on = txn.hdr.has_mask ? ($urandom_range(0, 3) != 0) : 1'b1;
          if (txn.hdr.has_mask) txn.mask[b/128][b%128] = on;
          if (on && block < ERR_DEC_BASE && !made_broken)
            ref_set(block + b, txn.data[b/16][8*(b%16)+:8]);
        end
        exp.hdr.opcode = OP_WRITE_RESP;
        if (made_broken) begin
          exp.hdr.resp = RESP_SLVERR;
          want_slverr++;
          report_kind = 3;
        end
      end else if (mask_read_pct != 0 && coin(mask_read_pct)) begin
        // a read with mask slots is answered with slverr and never reaches memory
        txn.hdr.has_mask = 1;
        for (int unsigned k = 0; k < MASK_SLOTS; k++) txn.mask[k] = {4{$urandom()}};
        exp.hdr.opcode = OP_READ_RESP;
        exp.hdr.resp   = RESP_SLVERR;
        want_slverr++;
        report_kind = 2;
      end else begin
        exp.hdr.opcode   = OP_READ_RESP;
        exp.hdr.has_data = 1;
        for (int unsigned c = start / 16; c <= stop / 16; c++) begin
          for (int unsigned i = 0; i < 16; i++) exp.data[c][8*i+:8] = ref_byte(block + 16 * c + i);
        end
        outstanding_reads[block] = outstanding_reads.exists(block) ? outstanding_reads[block] + 1 :
            1;
        exp.counted = 1;
      end
      exp.hdr.first_chunk = txn.hdr.first_chunk;
      exp.hdr.last_chunk  = txn.hdr.last_chunk;
    end else if (kind == 2) begin
      int unsigned type_pick;
      int unsigned bytes;
      int unsigned align;
      int unsigned offset;
      int unsigned base;
      logic [BLOCK_BYTES*8-1:0] operand;
      logic [BLOCK_BYTES*8-1:0] orig;
      type_pick = $urandom_range(0, 3);
      if (shared_mode) type_pick = 0;
      unique case (type_pick)
        0: begin
          txn.hdr.opcode = OP_ATOMIC_LOAD;
          txn.hdr.atop   = {ATOP_LOAD, 1'($urandom_range(0, 1)), 3'($urandom_range(0, 7))};
          txn.hdr.size   = 3'($urandom_range(0, 3));
        end
        1: begin
          txn.hdr.opcode = OP_ATOMIC_STORE;
          txn.hdr.atop   = {ATOP_STORE, 1'($urandom_range(0, 1)), 3'($urandom_range(0, 7))};
          txn.hdr.size   = 3'($urandom_range(0, 3));
        end
        2: begin
          txn.hdr.opcode = OP_ATOMIC_SWAP;
          txn.hdr.atop   = ATOP_SWAP;
          txn.hdr.size   = 3'($urandom_range(0, 3));
        end
        default: begin
          txn.hdr.opcode = OP_ATOMIC_COMPARE;
          txn.hdr.atop   = ATOP_COMPARE;
          txn.hdr.size   = 3'($urandom_range(1, 5));
        end
      endcase
      if (shared_mode) begin
        txn.hdr.atop = {ATOP_LOAD, 1'b0, AOP_ADD};
        txn.hdr.size = 3'd3;
      end
      bytes  = 1 << txn.hdr.size;
      align  = (txn.hdr.opcode == OP_ATOMIC_COMPARE) ? bytes / 2 : bytes;
      offset = align * $urandom_range(0, 256 / align - 1);
      if (shared_mode) begin
        block  = SHARED_ADDR & ~64'hFF;
        offset = SHARED_ADDR & 64'hFF;
      end
      base                = offset & ~(bytes - 1);
      txn.hdr.addr        = ADDR_W'(block + offset);
      txn.hdr.len_m1      = 8'(bytes - 1);
      txn.hdr.first_chunk = 4'(base / 16);
      txn.hdr.last_chunk  = 4'((base + bytes - 1) / 16);
      txn.hdr.has_data    = 1;
      operand             = '0;
      for (int unsigned b = base; b < base + bytes; b++) operand[8*b+:8] = 8'($urandom());
      if (shared_mode) begin
        operand[8*offset+:64] = 64'd1;
      end
      if (txn.hdr.opcode == OP_ATOMIC_COMPARE && $urandom_range(0, 1)) begin
        for (int unsigned i = 0; i < bytes / 2; i++)
        operand[8*(offset+i)+:8] = ref_byte(block + offset + i);
      end
      for (int unsigned c = 0; c < BLOCK_CHUNKS; c++) txn.data[c] = operand[128*c+:128];
      if (block >= ERR_DEC_BASE) begin
        exp.hdr.resp = (block >= ERR_SLV_BASE) ? RESP_SLVERR : RESP_DECERR;
        orig         = '0;
      end else if (block >= ERR_WR_BASE || (excl_fail_pct >= 100 && excl_support)) begin
        // every exclusive write fails, and only a compare that misses succeeds without a write
        bit equal;
        equal = (txn.hdr.opcode == OP_ATOMIC_COMPARE);
        orig  = '0;
        for (int unsigned i = 0; i < bytes / 2 && equal; i++) begin
          if (ref_byte(block + offset + i) != operand[8*(offset+i)+:8]) equal = 0;
        end
        if (txn.hdr.opcode == OP_ATOMIC_COMPARE && !equal) begin
          for (int unsigned i = 0; i < bytes / 2; i++)
          orig[8*(offset+i)+:8] = ref_byte(block + offset + i);
        end else begin
          exp.hdr.resp = RESP_SLVERR;
          // an error from local memory is passed on without a report
          if (block < ERR_WR_BASE) begin
            want_slverr++;
            report_kind = 4;
          end
        end
      end else if (!shared_mode) begin
        ref_atomic(txn.hdr.addr, txn.hdr.size, txn.hdr.atop, operand, orig);
      end
      exp.hdr.opcode      = (txn.hdr.opcode == OP_ATOMIC_STORE) ? OP_WRITE_RESP : OP_ATOMIC_RESP;
      exp.hdr.first_chunk = 4'(offset / 16);
      exp.hdr.last_chunk  = 4'(offset / 16);
      exp.hdr.has_data    = (exp.hdr.opcode == OP_ATOMIC_RESP);
      exp.data[offset/16] = orig[128*(offset/16)+:128];
      exp.shared          = shared_mode;
    end else begin
      int unsigned bad;
      bad = $urandom_range(0, 3);
      rand_range(start, stop);
      txn.hdr.addr        = ADDR_W'(block + start);
      txn.hdr.len_m1      = 8'(stop - start);
      txn.hdr.first_chunk = 4'(start / 16);
      txn.hdr.last_chunk  = 4'(stop / 16);
      txn.hdr.size        = 3'd7;
      exp.hdr.resp        = RESP_SLVERR;
      if (bad != 0) want_slverr++;
      report_kind = (bad == 0) ? 1 : 2;
      unique case (bad)
        0: begin
          txn.hdr.opcode   = $urandom_range(0, 1) ? OP_READ : OP_WRITE;
          txn.hdr.has_data = (txn.hdr.opcode == OP_WRITE);
          txn.hdr.dst      = 6'(NODE ^ 1);
          exp.hdr.resp     = RESP_DECERR;
          want_decerr++;
        end
        1: begin
          txn.hdr.opcode = 4'h7;
        end
        2: begin
          txn.hdr.opcode      = OP_WRITE;
          txn.hdr.has_data    = 1;
          txn.hdr.first_chunk = 4'(txn.hdr.last_chunk + 1);
          txn.hdr.last_chunk  = txn.hdr.first_chunk;
        end
        default: begin
          txn.hdr.opcode      = OP_ATOMIC_SWAP;
          txn.hdr.atop        = ATOP_SWAP;
          txn.hdr.size        = 3'd4;
          txn.hdr.len_m1      = 8'd15;
          txn.hdr.addr        = ADDR_W'(block + 16);
          txn.hdr.first_chunk = 4'd1;
          txn.hdr.last_chunk  = 4'd1;
          txn.hdr.has_data    = 1;
        end
      endcase
      exp.hdr.opcode = (txn.hdr.opcode == OP_READ) ? OP_READ_RESP :
          (txn.hdr.opcode == OP_ATOMIC_SWAP) ? OP_ATOMIC_RESP : OP_WRITE_RESP;
      exp.hdr.first_chunk = txn.hdr.first_chunk;
      exp.hdr.last_chunk = txn.hdr.last_chunk;
      if (txn.hdr.opcode == OP_ATOMIC_SWAP) begin
        exp.hdr.first_chunk = 4'd1;
        exp.hdr.last_chunk  = 4'd1;
      end
    end
    if (block >= ERR_DEC_BASE && kind < 2 && !made_broken) begin
      exp.hdr.resp     = (block >= ERR_SLV_BASE) ? RESP_SLVERR : RESP_DECERR;
      exp.hdr.has_data = 0;
    end
    if (exp.hdr.resp != RESP_OKAY) exp.hdr.has_data = 0;
    exp.hdr.addr               = txn.hdr.addr;
    exp.hdr.len_m1             = txn.hdr.len_m1;
    exp.hdr.size               = txn.hdr.size;
    exp.hdr.atop               = txn.hdr.atop;
    exp.wr                     = txn.hdr.has_data;
    expected[key_of(src, tag)] = exp;
    req_open[src]++;
    if (exp.wr) wr_open[src]++;
    kind_count[kind]++;
    if (report_kind != 0) begin
      report_t report;
      report.cls = (report_kind == 1) ? 0 : 1;
      report.cause    = (report_kind == 1) ? 4'd2 : (report_kind == 2) ? 4'd1 :
          (report_kind == 3) ? 4'd2 : 4'd3;
      report.hdr = txn.hdr;
      report.hdr.rsvd = '0;
      report.hdr.resp = '0;
      report_expect.push_back(report);
    end
    if (trace_block != 0 && (txn.hdr.addr >> 8) == (trace_block >> 8))
      $display("[%0d] gen %s", cycle, hdr_str(txn.hdr));
    generated++;
  endfunction

  // unpacker model
  typedef struct {
    bit                 is_mask;
    logic [CHUNK_W-1:0] chunk;
    logic [SLOT_W-1:0]  payload;
    bit                 last;
  } item_t;

  item_t open_items[$];
  longint unsigned open_block;
  bit open_block_valid;

  function automatic void items_of(input txn_t txn, ref item_t items[$]);
    item_t item;
    items.delete();
    if (txn.hdr.has_mask) begin
      for (int unsigned k = 0; k < MASK_SLOTS; k++) begin
        item.is_mask = 1;
        item.chunk   = 4'(k);
        item.payload = txn.mask[k];
        item.last    = 0;
        items.push_back(item);
      end
    end
    if (txn.hdr.has_data) begin
      for (int unsigned c = txn.hdr.first_chunk; c <= txn.hdr.last_chunk; c++) begin
        item.is_mask = 0;
        item.chunk   = 4'(c);
        item.payload = txn.data[c];
        item.last    = 0;
        items.push_back(item);
      end
    end
    if (items.size() > 0) items[items.size()-1].last = 1;
  endfunction

  // hold model of the first source, exact while that source is blocked at admission
  int unsigned held_hdr_model;
  int unsigned held_gran_model;
  int unsigned want_excess;
  int unsigned src0_sent;

  function automatic void hold_model(input bit has_data);
    held_hdr_model++;
    if (has_data) held_gran_model++;
    if (hold_set && (held_hdr_model > hold_hdr_value ||
        (has_data && held_gran_model > hold_gran_value)))
      want_excess++;
  endfunction

  task automatic drive_beat();
    int unsigned pos;
    item_t items[$];
    slot_info_vec_t info;
    logic [PAY_W-1:0] beat;
    logic hdr_valid;
    txn_hdr_t hdr;

    if (manual_reset_open) begin
      manual_reset_open = 0;
      link_reset <= 0;
      stale_book();
    end
    if (manual_beats.size() != 0) begin
      manual_t placed;
      placed = manual_beats.pop_front();
      req_hdr_valid <= placed.hdr_valid;
      req_hdr       <= placed.hdr;
      req_info      <= placed.info;
      slots         <= placed.slots;
      if (placed.link_reset) begin
        link_reset <= 1;
        epoch      <= epoch + 1;
        manual_reset_open = 1;
      end
      return;
    end

    info      = '0;
    beat      = '0;
    hdr_valid = 0;
    hdr       = '0;
    pos       = 0;
    if (!gen_paused && $urandom_range(0, 99) >= idle_pct) begin
      if (gap_pct != 0 && $urandom_range(0, 99) < gap_pct) pos = $urandom_range(0, 2);
      while (open_items.size() > 0 && pos < PAY_SLOTS) begin
        item_t item;
        item                     = open_items.pop_front();
        info[pos].valid          = 1;
        info[pos].is_new         = 0;
        info[pos].is_mask        = item.is_mask;
        info[pos].chunk          = item.chunk;
        info[pos].last           = item.last;
        beat[SLOT_W*pos+:SLOT_W] = item.payload;
        pos++;
      end
      if (open_items.size() == 0 && gap_pct != 0 && $urandom_range(0, 99) < gap_pct) pos++;
      if (!next_req.valid && !gen_paused && generated < num_requests && any_source_ready()) begin
        make_request(next_req.txn);
        next_req.valid  = 1;
        next_req.broken = made_broken;
      end
      if (open_items.size() == 0 && pos < PAY_SLOTS && next_req.valid && hdr_credits > 0 &&
          !(next_req.txn.hdr.has_data && outstanding_reads.exists(
              next_req.txn.hdr.addr & ~64'hFF
          ) && outstanding_reads[next_req.txn.hdr.addr&~64'hFF] != 0) &&
              (!next_req.txn.hdr.has_data || data_credits > 0)) begin
        hdr_valid = 1;
        hdr       = next_req.txn.hdr;
        if (expected.exists(key_of(hdr.src, hdr.tag)))
          expected[key_of(hdr.src, hdr.tag)].sent_cycle = cycle;
        beat[SLOT_W*pos+:SLOT_W] = next_req.txn.hdr;
        hdr_credits--;
        if (next_req.txn.hdr.has_data) data_credits--;
        if (hdr.src == sources[0]) begin
          src0_sent++;
          hold_model(hdr.has_data);
        end
        pos++;
        items_of(next_req.txn, items);
        if (next_req.broken) begin
          int unsigned keep;
          keep = $urandom_range(0, items.size() - 1);
          while (items.size() > keep) void'(items.pop_back());
          broken_sent++;
        end
        next_req.valid = 0;
        while (items.size() > 0 && pos < PAY_SLOTS) begin
          item_t item;
          item                     = items.pop_front();
          info[pos].valid          = 1;
          info[pos].is_new         = 1;
          info[pos].is_mask        = item.is_mask;
          info[pos].chunk          = item.chunk;
          info[pos].last           = item.last;
          beat[SLOT_W*pos+:SLOT_W] = item.payload;
          pos++;
        end
        open_items       = items;
        open_block       = hdr.addr & ~64'hFF;
        open_block_valid = (items.size() > 0);
      end
    end
    req_hdr_valid <= hdr_valid;
    req_hdr       <= hdr;
    req_info      <= info;
    slots         <= beat;
  endtask

  // memory model
  typedef struct {
    logic [M_ID_W-1:0]      id;
    longint unsigned        addr;
    int unsigned            beats;
    bit                     lock;
    int unsigned            due;
    logic [1:0][BEAT_W-1:0] data;
    logic [AXI_RESP_W-1:0]  resp;
    int unsigned            sent;
    longint unsigned        order;
    bit [1:0]               bad_beat;
    bit                     old;
  } axreq_t;

  // a write waits here with its data and takes effect when its b is sent
  typedef struct {
    axreq_t                     aw;
    logic [1:0][BEAT_W-1:0]     data;
    logic [1:0][AXI_STRB_W-1:0] strb;
    int unsigned                due;
  } bresp_t;

  // reads wait per id and leave each id in order, while ids are free to pass each other
  axreq_t read_q[1<<M_ID_W][$];
  int unsigned read_ids[$];
  bit r_locked;
  int unsigned r_cur_id;
  longint unsigned read_order;
  longint unsigned open_orders[$];
  int unsigned reads_out_of_order;
  int unsigned beats_interleaved;
  axreq_t aw_queue[$];
  bresp_t b_queue[$];
  logic [BEAT_W-1:0] w_data_q[$];
  logic [AXI_STRB_W-1:0] w_strb_q[$];
  bit w_last_q[$];
  bit monitor_valid[int unsigned];
  longint unsigned monitor_addr[int unsigned];
  int unsigned last_b_due[int unsigned];
  int unsigned reads_in_flight;
  int unsigned max_reads_in_flight;
  int unsigned src_in_flight[NUM_SOURCES];
  int unsigned src_max_in_flight[NUM_SOURCES];
  // local reads and writes per source, and when one block is read and a write B is sent
  int unsigned reads_of[NUM_SOURCES];
  int unsigned writes_of[NUM_SOURCES];
  longint unsigned probe_block;
  int probe_ar_cycle = -1;
  int probe_b_cycle = -1;
  // first local read or write of one source once armed, and the first atomic B
  bit probe_src_on;
  int unsigned probe_src;
  int probe_src_cycle = -1;
  int probe_atomic_b_cycle = -1;
  // Requests issued under an older link stay in their source's admission count until local
  // memory completes them. Those handshaken at or after the link reset, before the first request
  // of the new link arrives, are older too.
  bit old_link_open;
  int unsigned old_open[NUM_SOURCES];
  int unsigned overlap_issues;
  axreq_t b_out;

  function automatic logic [AXI_RESP_W-1:0] region_resp(input longint unsigned addr);
    if (addr >= ERR_SLV_BASE) return RESP_SLVERR;
    if (addr >= ERR_DEC_BASE) return RESP_DECERR;
    return RESP_OKAY;
  endfunction

  function automatic int unsigned src_of(input longint unsigned addr);
    longint unsigned plain;
    plain = (addr >= ERR_WR_BASE) ? (addr & 64'h0000_FFFF_FFFF) : addr;
    if (plain >= REGION_BASE && plain < REGION_BASE + NUM_SOURCES * REGION_SIZE)
      return (plain - REGION_BASE) / REGION_SIZE;
    return NUM_SOURCES;
  endfunction

  // blocks are spread over channels by address, each with its own extra latency
  function automatic int unsigned channel_of(input longint unsigned addr);
    return (addr >> BLOCK_OFS_W) % mem_channels;
  endfunction

  // the first source's region is the slow one when a slow latency is set
  function automatic int unsigned delay(input longint unsigned addr);
    int unsigned base;
    int unsigned jitter;
    base   = (slow_lat != 0 && src_of(addr) == sources[0]) ? slow_lat : mem_latency;
    jitter = (mem_jitter != 0) ? $urandom_range(0, mem_jitter) : 0;
    return base + channel_of(addr) * channel_step + jitter;
  endfunction

  function automatic bit coin(input int unsigned pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  // the w beats of the oldest aw, applied when its b goes out
  function automatic void mem_collect(input axreq_t aw);
    bresp_t b;
    int unsigned due;
    b.aw   = aw;
    b.data = '0;
    b.strb = '0;
    for (int unsigned beat = 0; beat < aw.beats; beat++) begin
      bit last;
      b.data[beat] = w_data_q.pop_front();
      b.strb[beat] = w_strb_q.pop_front();
      last         = w_last_q.pop_front();
      if (last != (beat == aw.beats - 1)) fail("wlast does not match awlen");
    end
    due = cycle + delay(aw.addr);
    if (last_b_due.exists(aw.id) && due < last_b_due[aw.id]) due = last_b_due[aw.id];
    last_b_due[aw.id] = due;
    b.due             = due;
    b_queue.push_back(b);
  endfunction

  // exclusive writes check the monitor of their id
  function automatic logic [AXI_RESP_W-1:0] mem_apply(input bresp_t b);
    logic [AXI_RESP_W-1:0] resp;
    bit do_write;
    resp = region_resp(b.aw.addr);
    if (b.aw.addr >= ERR_WR_BASE && b.aw.addr < ERR_DEC_BASE) resp = RESP_SLVERR;
    do_write = (resp == RESP_OKAY);
    if (b.aw.lock && excl_support && resp == RESP_OKAY) begin
      longint unsigned key;
      key              = b.aw.addr;
      excl_writes[key] = excl_writes.exists(key) ? excl_writes[key] + 1 : 1;
      if (monitor_valid.exists(
              b.aw.id
          ) && monitor_valid[b.aw.id] && monitor_addr[b.aw.id] == b.aw.addr && !coin(
              excl_fail_pct
          )) begin
        resp = RESP_EXOKAY;
      end else begin
        resp     = RESP_OKAY;
        do_write = 0;
      end
      monitor_valid[b.aw.id] = 0;
    end
    for (int unsigned beat = 0; beat < b.aw.beats && do_write; beat++) begin
      logic [BEAT_W-1:0] word;
      longint unsigned word_addr;
      word_addr = (b.aw.addr >> 7) + beat;
      word      = mem_get(word_addr);
      for (int unsigned i = 0; i < AXI_STRB_W; i++)
      if (b.strb[beat][i]) word[8*i+:8] = b.data[beat][8*i+:8];
      mem_words[word_addr] = word;
      if (trace_block != 0 && (word_addr >> 1) == (trace_block >> 8))
        $display(
            "[%0d] mem write id %h addr %h strb %h", cycle, b.aw.id, word_addr << 7, b.strb[beat]
        );
      foreach (monitor_valid[id]) begin
        if (monitor_valid[id] && monitor_addr[id] == (word_addr << 7)) monitor_valid[id] = 0;
      end
    end
    return resp;
  endfunction

  // reads see memory as it is when their address is taken
  function automatic void mem_snapshot(ref axreq_t ar);
    ar.resp     = region_resp(ar.addr);
    ar.data     = '0;
    // an error may sit on one beat of two, and the response must still carry it
    ar.bad_beat = 2'b11;
    if (ar.beats == 2) ar.bad_beat = 2'($urandom_range(1, 3));
    if (ar.resp == RESP_OKAY) begin
      for (int unsigned beat = 0; beat < ar.beats; beat++)
      ar.data[beat] = mem_get((ar.addr >> 7) + beat);
      if (ar.lock && excl_support) begin
        ar.resp              = RESP_EXOKAY;
        monitor_valid[ar.id] = 1;
        monitor_addr[ar.id]  = ar.addr;
      end
    end
  endfunction

  // a plain read or write that reached local memory under an older link
  function automatic void count_old(input axreq_t req);
    if (req.id < MID_ATOMIC_BASE && src_of(req.addr) < NUM_SOURCES) old_open[src_of(req.addr)]++;
  endfunction

  function automatic void release_old(input axreq_t req);
    int unsigned src;
    src = src_of(req.addr);
    if (req.id >= MID_ATOMIC_BASE || src >= NUM_SOURCES) return;
    if (old_open[src] == 0) fail("older request released twice");
    else old_open[src]--;
    if (src_in_flight[src] != 0) src_in_flight[src]--;
  endfunction

  // a newer request of a source that reached local memory while an older one was still open
  function automatic void count_new(input axreq_t req);
    int unsigned src;
    src = src_of(req.addr);
    if (req.old) count_old(req);
    else if (req.id < MID_ATOMIC_BASE && src < NUM_SOURCES && old_open[src] != 0) overlap_issues++;
  endfunction

  int unsigned w_beats_have;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_arready <= 0;
      m_awready <= 0;
      m_wready  <= 0;
      m_rvalid  <= 0;
      m_bvalid  <= 0;
      foreach (read_q[id]) read_q[id].delete();
      read_ids.delete();
      open_orders.delete();
      r_locked = 0;
      aw_queue.delete();
      b_queue.delete();
      w_data_q.delete();
      w_strb_q.delete();
      w_last_q.delete();
      monitor_valid.delete();
      last_b_due.delete();
      reads_in_flight = 0;
      old_link_open   = 0;
      foreach (old_open[i]) old_open[i] = 0;
    end else begin
      // requests open at local memory when the link resets are older than the link
      if (link_reset) begin
        old_link_open = 1;
        foreach (old_open[i]) old_open[i] = 0;
        for (int unsigned id = 0; id < (1 << M_ID_W); id++) begin
          foreach (read_q[id][k]) begin
            read_q[id][k].old = 1;
            count_old(read_q[id][k]);
          end
        end
        foreach (aw_queue[k]) begin
          aw_queue[k].old = 1;
          count_old(aw_queue[k]);
        end
        foreach (b_queue[k]) begin
          b_queue[k].aw.old = 1;
          count_old(b_queue[k].aw);
        end
        if (m_bvalid) begin
          b_out.old = 1;
          count_old(b_out);
        end
        // what has completed at local memory has left the count, even if never answered
        foreach (src_in_flight[i]) src_in_flight[i] = old_open[i];
      end

      // address and data acceptance
      if (m_arvalid && m_arready) begin
        axreq_t ar;
        ar_taken++;
        if (m_arsize != 3'd7 || m_arburst != BURST_INCR) fail("ar size or burst");
        if (m_araddr[6:0] != 0) fail("ar not word aligned");
        ar.id    = m_arid;
        ar.addr  = m_araddr;
        ar.beats = m_arlen + 1;
        ar.lock  = m_arlock;
        ar.due   = cycle + delay(m_araddr);
        ar.sent  = 0;
        ar.order = read_order++;
        ar.old   = old_link_open;
        mem_snapshot(ar);
        // every read owns its id until its last beat, so no id ever has two reads open
        if (read_q[m_arid].size() != 0)
          fail($sformatf("arid %h reused while a read is open", m_arid));
        if (m_arid < MID_ATOMIC_BASE) begin
          if (m_arlock) fail("normal read with arlock");
          reads_in_flight++;
          if (reads_in_flight > max_reads_in_flight) max_reads_in_flight = reads_in_flight;
          if (src_of(ar.addr) < NUM_SOURCES) src_in_flight[src_of(ar.addr)]++;
          if (src_of(ar.addr) < NUM_SOURCES) reads_of[src_of(ar.addr)]++;
          if (probe_block != 0 && probe_ar_cycle < 0 && (ar.addr & ~64'hFF) == probe_block)
            probe_ar_cycle = cycle;
          if (probe_src_on && probe_src_cycle < 0 && src_of(ar.addr) == probe_src)
            probe_src_cycle = cycle;
        end else begin
          if (m_arid >= MID_ATOMIC_BASE + ATOMIC_POOL) fail($sformatf("bad arid %h", m_arid));
          if (!m_arlock) fail("atomic read without arlock");
          if (m_arlen != 0) fail("atomic read longer than one beat");
        end
        count_new(ar);
        if (read_q[m_arid].size() == 0) read_ids.push_back(m_arid);
        read_q[m_arid].push_back(ar);
        open_orders.push_back(ar.order);
      end
      if (m_awvalid && m_awready) begin
        axreq_t aw;
        aw_taken++;
        if (m_awsize != 3'd7 || m_awburst != BURST_INCR) fail("aw size or burst");
        aw.id    = m_awid;
        aw.addr  = m_awaddr;
        aw.beats = m_awlen + 1;
        aw.lock  = m_awlock;
        aw.due   = 0;
        aw.data  = '0;
        aw.resp  = RESP_OKAY;
        aw.old   = old_link_open;
        if (m_awid >= MID_ATOMIC_BASE) begin
          if (m_awlen != 0) fail("atomic write longer than one beat");
        end else begin
          if (m_awid < MID_WRITE_BASE || m_awid >= MID_ATOMIC_BASE) fail("bad awid");
          if (m_awlock) fail("normal write with awlock");
          if (src_of(aw.addr) != m_awid - MID_WRITE_BASE && src_of(aw.addr) < NUM_SOURCES)
            fail("awid does not match the source");
          if (src_of(aw.addr) < NUM_SOURCES) src_in_flight[src_of(aw.addr)]++;
          if (src_of(aw.addr) < NUM_SOURCES) writes_of[src_of(aw.addr)]++;
          if (probe_src_on && probe_src_cycle < 0 && src_of(aw.addr) == probe_src)
            probe_src_cycle = cycle;
        end
        count_new(aw);
        aw_queue.push_back(aw);
      end
      if (m_wvalid && m_wready) begin
        w_data_q.push_back(m_wdata);
        w_strb_q.push_back(m_wstrb);
        w_last_q.push_back(m_wlast);
      end
      while (aw_queue.size() > 0 && w_data_q.size() >= aw_queue[0].beats) begin
        axreq_t aw;
        aw = aw_queue.pop_front();
        mem_collect(aw);
      end

      // b channel
      if (m_bvalid && m_bready && probe_b_cycle < 0 &&
          m_bid == MID_WRITE_BASE + M_ID_W'(sources[0]))
        probe_b_cycle = cycle;
      if (m_bvalid && m_bready && probe_src_on && probe_atomic_b_cycle < 0 &&
          m_bid >= MID_ATOMIC_BASE)
        probe_atomic_b_cycle = cycle;
      if (m_bvalid && m_bready) begin
        m_bvalid <= 0;
        if (b_out.old) release_old(b_out);
      end
      if (!m_bvalid || m_bready) begin
        int pick;
        pick = -1;
        foreach (b_queue[i]) begin
          if (pick < 0 && b_queue[i].due <= cycle) begin
            bit older_same;
            older_same = 0;
            for (int j = 0; j < i; j++) if (b_queue[j].aw.id == b_queue[i].aw.id) older_same = 1;
            if (!older_same) pick = i;
          end
        end
        if (pick >= 0 && coin(ready_pct) && !hold_b) begin
          b_out = b_queue[pick].aw;
          m_bvalid <= 1;
          m_bid    <= b_queue[pick].aw.id;
          m_bresp  <= mem_apply(b_queue[pick]);
          b_queue.delete(pick);
        end
      end

      // r channel: any id whose head is due may send, and beats of different ids interleave
      if (m_rvalid && m_rready) begin
        m_rvalid <= 0;
        read_q[r_cur_id][0].sent++;
        if (m_rlast) begin
          axreq_t done;
          done = read_q[r_cur_id].pop_front();
          if (done.old) release_old(done);
          // a read that ends while an older one is still open has passed it
          if (open_orders[0] != done.order) reads_out_of_order++;
          foreach (open_orders[i]) begin
            if (open_orders[i] == done.order) begin
              open_orders.delete(i);
              break;
            end
          end
          if (read_q[r_cur_id].size() == 0) begin
            foreach (read_ids[i]) begin
              if (read_ids[i] == r_cur_id) begin
                read_ids.delete(i);
                break;
              end
            end
          end
          if (r_cur_id < MID_ATOMIC_BASE) reads_in_flight--;
          r_locked = 0;
        end else begin
          r_locked = !interleave;
        end
      end
      if (!m_rvalid || m_rready) begin
        int unsigned ready_ids[$];
        ready_ids.delete();
        if (r_locked) ready_ids.push_back(r_cur_id);
        else begin
          foreach (read_ids[i])
          if (read_q[read_ids[i]][0].due <= cycle) ready_ids.push_back(read_ids[i]);
        end
        if (ready_ids.size() != 0 && coin(ready_pct) && !hold_r) begin
          int unsigned id;
          axreq_t head;
          id = ready_ids[$urandom_range(0, ready_ids.size()-1)];
          if (id != r_cur_id && read_q[r_cur_id].size() != 0 && read_q[r_cur_id][0].sent != 0)
            beats_interleaved++;
          r_cur_id = id;
          head     = read_q[id][0];
          m_rvalid <= 1;
          m_rid    <= M_ID_W'(id);
          m_rresp  <= head.bad_beat[head.sent] ? head.resp : RESP_OKAY;
          m_rlast  <= (head.sent == head.beats - 1);
          m_rdata  <= head.data[head.sent];
        end
      end

      m_arready <= coin(ready_pct);
      m_awready <= coin(ready_pct);
      m_wready  <= coin(ready_pct) && !hold_w;

      // the first request of the new link arrives
      if (req_hdr_valid && !link_reset) old_link_open = 0;
    end
  end

  // response checker
  int unsigned rsp_cycles[$];
  longint unsigned latency_sum[NUM_SOURCES];
  int unsigned latency_count[NUM_SOURCES];
  bit rst_n_q;
  bit rsp_seen_valid;
  bit rsp_seen_taken;
  int unsigned hdr_pulses;
  int unsigned data_pulses;
  bit old_epoch_window;
  int unsigned old_epoch_pulses;
  int unsigned decerr_pulses;
  int unsigned want_decerr;
  int unsigned want_slverr;
  int unsigned slverr_pulses;
  int unsigned excess_pulses;
  int unsigned rsp_count[NUM_SOURCES];

  // rready stays high from the cycle after reset, so local memory never waits on the link
  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if (rst_n && rst_n_q && !m_rready) fail("rready low");
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (credit_hdr) begin
        hdr_credits++;
        hdr_pulses++;
        if (old_epoch_window) old_epoch_pulses++;
      end
      if (credit_data) begin
        data_credits++;
        data_pulses++;
        if (old_epoch_window) old_epoch_pulses++;
      end
      if (hdr_credits > IBC_HDR_ENTRIES) fail("header credits above the grant");
      if (data_credits > IBC_GRANULES) fail("data credits above the grant");
      if (decerr) decerr_pulses++;
      if (hold_excess) excess_pulses++;
      if (slverr) slverr_pulses++;
      // every event pulse comes with its report
      check_report(0, decerr, err_decerr);
      check_report(1, slverr, err_slverr);
      check_admit_stall();

      // the consumer drops whatever it takes during a link reset
      if (rsp_valid && rsp_ready && !link_reset) begin
        txn_hdr_t got;
        int unsigned key;
        got = rsp_txn.hdr;
        key = key_of(got.dst, got.tag);
        responses++;
        rsp_cycles.push_back(cycle);
        if (!expected.exists(key)) begin
          fail($sformatf(
               "unexpected response dst %0d tag %0d opcode %h", got.dst, got.tag, got.opcode));
        end else begin
          expect_t exp;
          exp = expected[key];
          latency_sum[got.dst] += cycle - exp.sent_cycle;
          latency_count[got.dst]++;
          if (exp.old)
            fail($sformatf("response of an older epoch dst %0d tag %0d", got.dst, got.tag));
          if (exp.shared) begin
            longint unsigned value;
            value = rsp_txn.data[SHARED_ADDR[7:4]][8*SHARED_ADDR[3:0]+:64];
            if (got.resp != RESP_OKAY || !got.has_data) fail("shared atomic failed");
            if (value < shared_init || value >= shared_init + shared_count)
              fail($sformatf("shared atomic returned %h out of range", value));
            if (shared_seen.exists(value)) fail($sformatf("shared atomic value %h twice", value));
            shared_seen[value] = 1;
            if (got.opcode != exp.hdr.opcode || got.gen != exp.hdr.gen) fail("shared header");
          end else begin
            txn_hdr_t want;
            want = exp.hdr;
            if (got != want) begin
              fail($sformatf("header mismatch\n  got  %s\n  want %s", hdr_str(got), hdr_str(want)));
            end else if (want.has_data) begin
              for (int unsigned c = want.first_chunk; c <= want.last_chunk; c++) begin
                if (rsp_txn.data[c] !== exp.data[c])
                  fail($sformatf(
                       "data mismatch addr %h dst %0d tag %0d chunk %0d got %h want %h",
                       got.addr,
                       got.dst,
                       got.tag,
                       c,
                       rsp_txn.data[c],
                       exp.data[c]
                       ));
              end
            end
          end
          if (exp.counted) begin
            longint unsigned block;
            block = got.addr & ~64'hFF;
            if (outstanding_reads.exists(block) && outstanding_reads[block] > 0)
              outstanding_reads[block]--;
          end
          rsp_count[key/NUM_TAGS]++;
          req_open[key/NUM_TAGS]--;
          if (exp.wr) wr_open[key/NUM_TAGS]--;
          expected.delete(key);
        end
      end
      // a request stops counting against its source when its response is presented
      if (rsp_valid && (!rsp_seen_valid || rsp_seen_taken) && !link_reset) begin
        if (src_in_flight[rsp_txn.hdr.dst] > 0 && (rsp_txn.hdr.opcode == OP_READ_RESP ||
            (rsp_txn.hdr.opcode == OP_WRITE_RESP && rsp_txn.hdr.atop == 0)))
          src_in_flight[rsp_txn.hdr.dst]--;
      end
      rsp_seen_valid <= rsp_valid;
      rsp_seen_taken <= rsp_valid && rsp_ready;
      rsp_ready      <= coin(rsp_ready_pct);
    end else begin
      rsp_ready <= 0;
    end
  end

  // stimulus
  always @(posedge clk) begin
    if (!rst_n) begin
      req_hdr_valid <= 0;
      req_info      <= '0;
      slots         <= '0;
    end else begin
      drive_beat();
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // admission: local-memory requests of one source never exceed its limit. A request counts
  // until its response is built, and the testbench counts it until the response is presented,
  // so a response in the spare word, or in the output word before its first presentation is
  // counted, may show one over. Checked between edges, after both counts have moved.
  function automatic int unsigned built_unseen(int unsigned source);
    built_unseen = 0;
    if (dut.u_rsp.u_data.spare_valid_r && dut.u_rsp.u_data.spare_hdr_r.dst == source)
      built_unseen++;
    if (rsp_valid && (!rsp_seen_valid || rsp_seen_taken) && rsp_txn.hdr.dst == source)
      built_unseen++;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      foreach (src_in_flight[s]) begin
        int unsigned held;
        held = src_in_flight[s] - built_unseen(s);
        if (src_in_flight[s] < built_unseen(s)) held = 0;
        if (held > src_max_in_flight[s]) src_max_in_flight[s] = held;
        if (admit_value != 0 && held > admit_limit[s])
          fail($sformatf("source %0d has %0d in flight over limit %0d", s, held, admit_limit[s]));
      end
    end
  end

  // a completer error is reported with the request header as it was sent
  task automatic check_report(input int unsigned cls, input logic pulse, input err_report_t report);
    int found;
    if (report.valid !== pulse)
      fail($sformatf("error report %0d valid %b with event %b", cls, report.valid, pulse));
    if (!report.valid) return;
    reports_seen[cls]++;
    found = -1;
    foreach (report_expect[index]) begin
      if (found < 0 && report_expect[index].cls == cls && report_expect[index].hdr === report.data)
        found = index;
    end
    if (found < 0) begin
      fail($sformatf("error report %0d of header %h matches no bad request", cls, report.data));
    end else begin
      if (report.cause !== report_expect[found].cause || report.slot !== '0)
        fail($sformatf(
             "error report %0d cause %0d, expected %0d",
             cls,
             report.cause,
             report_expect[found].cause
             ));
      report_expect.delete(found);
    end
  endtask

  // a stalled source has a request waiting and its limit in flight, so the requests it has
  // open reach its limit; a response may have left in the cycle the stall is registered
  task automatic check_admit_stall();
    for (int unsigned src = 0; src < NUM_SOURCES; src++) begin
      if (admit_stall[src]) begin
        stall_cycles[src]++;
        if (!epoch_mode && !reset_mode && req_open[src] < int'(admit_limit_q[src]))
          fail($sformatf(
               "source %0d stalled with %0d requests open and limit %0d",
               src,
               req_open[src],
               admit_limit_q[src]
               ));
      end
    end
    admit_limit_q = admit_limit;
  endtask

  task automatic wait_idle(input int unsigned limit_cycles);
    int unsigned start;
    start = cycle;
    while ((expected.size() > 0 || generated < num_requests || next_req.valid ||
            open_items.size() > 0) && cycle - start < limit_cycles) begin
      @(posedge clk);
    end
  endtask

  // the model adopts what memory holds for blocks that older writes may have changed
  function automatic void adopt_unknown();
    foreach (unknown_blocks[i]) begin
      ref_words[unknown_blocks[i]>>7]     = mem_get(unknown_blocks[i] >> 7);
      ref_words[(unknown_blocks[i]>>7)+1] = mem_get((unknown_blocks[i] >> 7) + 1);
    end
    unknown_blocks.delete();
  endfunction

  task automatic check_memory();
    foreach (ref_words[word_addr]) begin
      logic [BEAT_W-1:0] got;
      bit skip;
      skip = 0;
      foreach (unknown_blocks[i]) if ((word_addr << 7) >> 8 == unknown_blocks[i] >> 8) skip = 1;
      got = mem_get(word_addr);
      if (!skip && got !== ref_words[word_addr]) begin
        for (int unsigned i = 0; i < 128; i++) begin
          if (got[8*i+:8] !== ref_words[word_addr][8*i+:8]) begin
            fail($sformatf(
                 "memory byte %h got %h want %h",
                 (word_addr << 7) + i,
                 got[8*i+:8],
                 ref_words[word_addr][8*i+:8]
                 ));
            break;
          end
        end
      end
    end
  endtask

  // The peer's view of a link reset: no request sent before it is ever answered, and its credit
  // counts restart at the grants.
  function automatic void stale_book();
    int unsigned keys[$];
    foreach (expected[key]) keys.push_back(key);
    foreach (keys[i]) expected.delete(keys[i]);
    recount_open();
    outstanding_reads.delete();
    hdr_credits      = IBC_HDR_ENTRIES;
    data_credits     = IBC_GRANULES;
    old_epoch_window = 1;
  endfunction

  // a request from the peer, placed by hand at slot pos of a new beat with its slots behind it
  function automatic void queue_txn(input txn_t txn, input int unsigned pos, input bit with_reset,
                                    input bit first_beat_only);
    item_t items[$];
    manual_t placed;
    int unsigned at;
    items_of(txn, items);
    at                              = pos;
    placed.hdr_valid                = 1;
    placed.hdr                      = txn.hdr;
    placed.info                     = '0;
    placed.slots                    = '0;
    placed.link_reset               = with_reset;
    placed.slots[SLOT_W*at+:SLOT_W] = txn.hdr;
    at++;
    while (items.size() > 0 && at < PAY_SLOTS) begin
      item_t item;
      item                            = items.pop_front();
      placed.info[at].valid           = 1;
      placed.info[at].is_new          = 1;
      placed.info[at].is_mask         = item.is_mask;
      placed.info[at].chunk           = item.chunk;
      placed.info[at].last            = item.last;
      placed.slots[SLOT_W*at+:SLOT_W] = item.payload;
      at++;
    end
    manual_beats.push_back(placed);
    while (items.size() > 0 && !first_beat_only) begin
      placed.hdr_valid  = 0;
      placed.hdr        = '0;
      placed.info       = '0;
      placed.slots      = '0;
      placed.link_reset = 0;
      at                = 0;
      while (items.size() > 0 && at < PAY_SLOTS) begin
        item_t item;
        item                            = items.pop_front();
        placed.info[at].valid           = 1;
        placed.info[at].is_new          = 0;
        placed.info[at].is_mask         = item.is_mask;
        placed.info[at].chunk           = item.chunk;
        placed.info[at].last            = item.last;
        placed.slots[SLOT_W*at+:SLOT_W] = item.payload;
        at++;
      end
      manual_beats.push_back(placed);
    end
    hdr_credits--;
    if (txn.hdr.has_data) data_credits--;
  endfunction

  // a link reset with no request beside it
  function automatic void queue_link_reset();
    manual_t placed;
    placed.hdr_valid  = 0;
    placed.hdr        = '0;
    placed.info       = '0;
    placed.slots      = '0;
    placed.link_reset = 1;
    manual_beats.push_back(placed);
  endfunction

  // a plain read or write of bytes at addr, inside one block
  function automatic txn_t plain_txn(input int unsigned src, input int unsigned tag,
                                     input bit is_write, input longint unsigned addr,
                                     input int unsigned bytes);
    txn_t txn;
    int unsigned start;
    txn                 = '0;
    start               = addr % BLOCK_BYTES;
    txn.hdr.vc          = VC_REQ;
    txn.hdr.opcode      = is_write ? OP_WRITE : OP_READ;
    txn.hdr.src         = 6'(src);
    txn.hdr.dst         = 6'(NODE);
    txn.hdr.tag         = 9'(tag);
    txn.hdr.gen         = 3'(tag);
    txn.hdr.addr        = ADDR_W'(addr);
    txn.hdr.len_m1      = 8'(bytes - 1);
    txn.hdr.first_chunk = 4'(start / 16);
    txn.hdr.last_chunk  = 4'((start + bytes - 1) / 16);
    txn.hdr.size        = 3'd7;
    txn.hdr.has_data    = is_write;
    if (is_write) begin
      for (int unsigned c = 0; c < BLOCK_CHUNKS; c++) txn.data[c] = {4{$urandom()}};
    end
    return txn;
  endfunction

  // an 8-byte AtomicLoad ADD at addr
  function automatic txn_t atomic_txn(input int unsigned src, input int unsigned tag,
                                      input longint unsigned addr);
    txn_t txn;
    txn                             = '0;
    txn.hdr.vc                      = VC_REQ;
    txn.hdr.opcode                  = OP_ATOMIC_LOAD;
    txn.hdr.src                     = 6'(src);
    txn.hdr.dst                     = 6'(NODE);
    txn.hdr.tag                     = 9'(tag);
    txn.hdr.addr                    = ADDR_W'(addr);
    txn.hdr.len_m1                  = 8'd7;
    txn.hdr.first_chunk             = 4'((addr % BLOCK_BYTES) / 16);
    txn.hdr.last_chunk              = 4'((addr % BLOCK_BYTES) / 16);
    txn.hdr.size                    = 3'd3;
    txn.hdr.atop                    = {ATOP_LOAD, 1'b0, AOP_ADD};
    txn.hdr.has_data                = 1;
    txn.data[(addr%BLOCK_BYTES)/16] = 128'd1 << (8 * (addr % 16));
    return txn;
  endfunction

  // the response a plain request must get, with a write applied to the reference image
  function automatic void expect_plain(input txn_t txn);
    expect_t exp;
    int unsigned start;
    int unsigned key;
    start               = txn.hdr.addr % BLOCK_BYTES;
    exp.hdr             = '0;
    exp.data            = '0;
    exp.shared          = 0;
    exp.old             = 0;
    exp.counted         = 0;
    exp.wr              = txn.hdr.has_data;
    exp.sent_cycle      = cycle;
    exp.hdr.vc          = VC_RSP;
    exp.hdr.opcode      = txn.hdr.has_data ? OP_WRITE_RESP : OP_READ_RESP;
    exp.hdr.src         = 6'(NODE);
    exp.hdr.dst         = txn.hdr.src;
    exp.hdr.tag         = txn.hdr.tag;
    exp.hdr.gen         = txn.hdr.gen;
    exp.hdr.addr        = txn.hdr.addr;
    exp.hdr.len_m1      = txn.hdr.len_m1;
    exp.hdr.size        = txn.hdr.size;
    exp.hdr.first_chunk = txn.hdr.first_chunk;
    exp.hdr.last_chunk  = txn.hdr.last_chunk;
    exp.hdr.has_data    = !txn.hdr.has_data;
    exp.hdr.resp        = RESP_OKAY;
    for (int unsigned b = start; b <= start + txn.hdr.len_m1; b++) begin
      longint unsigned addr;
      addr = (txn.hdr.addr & ~64'hFF) + b;
      if (txn.hdr.has_data) ref_set(addr, txn.data[b/16][8*(b%16)+:8]);
      else exp.data[b/16][8*(b%16)+:8] = ref_byte(addr);
    end
    key           = key_of(txn.hdr.src, txn.hdr.tag);
    expected[key] = exp;
    req_open[txn.hdr.src]++;
    if (exp.wr) wr_open[txn.hdr.src]++;
  endfunction

  int unsigned stale_tag[NUM_SOURCES];

  function automatic int unsigned take_tag(input int unsigned src);
    take_tag = stale_tag[src];
    stale_tag[src]++;
  endfunction

  task automatic wait_placed();
    while (manual_beats.size() != 0 || manual_reset_open) @(posedge clk);
    @(posedge clk);
  endtask

  // local memory has nothing open and no request has been offered for a stretch
  task automatic wait_quiet(input int unsigned stretch);
    int unsigned calm;
    int unsigned start;
    calm  = 0;
    start = cycle;
    while (calm < stretch && cycle - start < timeout_cycles) begin
      @(posedge clk);
      if (m_arvalid || m_awvalid || m_wvalid || m_rvalid || m_bvalid || read_ids.size() != 0 ||
          aw_queue.size() != 0 || b_queue.size() != 0 || w_data_q.size() != 0)
        calm = 0;
      else calm++;
    end
  endtask

  // cycles until the store-busy output falls, failing past the bound
  task automatic wait_store_free(input int unsigned bound, input string what);
    int unsigned start;
    start = cycle;
    while (store_busy && cycle - start < timeout_cycles) @(posedge clk);
    $display("%s: store busy for %0d cycles, bound %0d", what, cycle - start, bound);
    if (cycle - start > bound)
      fail($sformatf(
           "%s: store busy for %0d cycles, over the bound of %0d", what, cycle - start, bound));
  endtask

  // Older-epoch requests across a link reset. The peer gets no response and no credit for any
  // of them, and the store must free within its bound whatever the admission limits.
  // every expected response given within the timeout
  task automatic wait_answered(input string what);
    int unsigned start;
    start = cycle;
    while (expected.size() != 0 && cycle - start < timeout_cycles) @(posedge clk);
    if (expected.size() != 0) fail($sformatf("%s never answered", what));
  endtask

  // a read and a write of src that must not reach local memory within 500 cycles
  task automatic probe_new_requests(input int unsigned src, input string filler);
    txn_t txn;
    probe_src    = src;
    probe_src_on = 1;
    txn          = plain_txn(src, take_tag(src), 0, region_of(src) + 256 * 24, 64);
    expect_plain(txn);
    queue_txn(txn, 0, 0, 0);
    txn = plain_txn(src, take_tag(src), 1, region_of(src) + 256 * 25, 64);
    expect_plain(txn);
    queue_txn(txn, 0, 0, 0);
    wait_placed();
    repeat (500) @(posedge clk);
    if (probe_src_cycle >= 0)
      fail($sformatf("a new request passed an admission limit filled by %s of the older link",
                     filler));
  endtask

  task automatic stale_run();
    int unsigned src;
    int unsigned queued;
    int unsigned excess_before;
    logic [ADMIT_W-1:0] saved_limit[NUM_SOURCES];

    gen_paused = 1;
    src        = sources[0];
    foreach (stale_tag[i]) stale_tag[i] = 0;

    if (stale_mode == 1) begin
      // issued writes whose data local memory does not take keep their granules
      hold_w = (stale_held_writes != 0);
      for (int unsigned n = 0; n < stale_held_writes; n++) begin
        txn_t txn;
        txn = plain_txn(sources[1], take_tag(sources[1]), 1, region_of(sources[1]) + 256 * n, 256);
        expect_plain(txn);
        queue_txn(txn, 0, 0, 0);
      end
      wait_placed();
      while (aw_taken < stale_held_writes) @(posedge clk);

      // requests queued behind admission limit 0, reads and writes taking turns
      for (int unsigned i = 0; i < stale_sources; i++) begin
        saved_limit[sources[i]] = admit_limit[sources[i]];
        admit_limit[sources[i]] = 8'd0;
      end
      queued = 0;
      for (int unsigned n = 0; n < stale_reads + stale_writes; n++) begin
        int unsigned from;
        longint unsigned addr;
        bit is_write;
        txn_t txn;
        from     = sources[n%stale_sources];
        addr     = region_of(from) + 256 * ((n / 4) % 64) + 64 * (n % 4);
        is_write = (n >= 2 * stale_reads) || (n < 2 * stale_writes && n % 2 == 1);
        txn      = plain_txn(from, take_tag(from), is_write, addr, 64);
        queue_txn(txn, $urandom_range(0, 2), 0, 0);
        queued++;
      end
      wait_placed();
      repeat (50) @(posedge clk);
      for (int unsigned i = 0; i < stale_sources; i++) begin
        if (!admit_stall[sources[i]])
          fail($sformatf("source %0d shows no admission stall", sources[i]));
      end

      queue_link_reset();
      wait_placed();
      if (stale_held_writes != 0) begin
        repeat (200) @(posedge clk);
        if (!store_busy) fail("store free while granules of the older epoch are still held");
        hold_w = 0;
      end
      wait_store_free(2 * queued + 16, "queued requests");
      repeat (200) @(posedge clk);
      if (old_epoch_pulses != 0)
        fail($sformatf("%0d credits returned for an older epoch", old_epoch_pulses));
      old_epoch_window = 0;
      for (int unsigned i = 0; i < stale_sources; i++) begin
        if (src_max_in_flight[sources[i]] != 0)
          fail($sformatf("blocked source %0d reached local memory", sources[i]));
        if (admit_stall[sources[i]])
          fail($sformatf("source %0d stalled with nothing queued", sources[i]));
      end

      // the hold counts restart at zero: three reads and a write against limits of 3 and 1
      excess_before           = excess_pulses;
      hold_limit[src].hdr     = HOLD_HDR_W'(3);
      hold_limit[src].granule = HOLD_GRANULE_W'(1);
      for (int unsigned n = 0; n < 4; n++) begin
        txn_t txn;
        txn = plain_txn(src, take_tag(src), n == 3, region_of(src) + 256 * (64 + n), 64);
        expect_plain(txn);
        queue_txn(txn, 0, 0, 0);
      end
      wait_placed();
      repeat (50) @(posedge clk);
      if (excess_pulses - excess_before != 1)
        fail($sformatf(
             "%0d hold events for the fourth header of a limit of 3, want 1",
             excess_pulses - excess_before
             ));
      excess_pulses           = excess_before;
      hold_limit[src].hdr     = HOLD_HDR_W'(HOLD_HDR_LIMIT);
      hold_limit[src].granule = HOLD_GRANULE_W'(HOLD_GRANULE_LIMIT);
      for (int unsigned i = 0; i < stale_sources; i++)
      admit_limit[sources[i]] = saved_limit[sources[i]];
    end

    if (stale_mode == 2) begin
      // reads and an atomic issued to local memory, which holds their data across the reset
      hold_r = 1;
      for (int unsigned n = 0; n < 3; n++) begin
        txn_t txn;
        txn = plain_txn(src, take_tag(src), 0, region_of(src) + 256 * n, 64);
        expect_plain(txn);
        queue_txn(txn, 0, 0, 0);
      end
      begin
        txn_t txn;
        txn = atomic_txn(src, take_tag(src), region_of(src) + 256 * 8 + 16);
        unknown_blocks.push_back(region_of(src) + 256 * 8);
        queue_txn(txn, 0, 0, 0);
      end
      wait_placed();
      while (ar_taken < 4) @(posedge clk);
      repeat (20) @(posedge clk);

      queue_link_reset();
      wait_placed();
      wait_store_free(16, "issued reads");
      repeat (2000) begin
        @(posedge clk);
        if (store_busy) fail("store busy while only issued reads of the older epoch are open");
      end
      hold_r = 0;
      wait_quiet(100);
      if (old_epoch_pulses != 0)
        fail($sformatf("%0d credits returned for an older epoch", old_epoch_pulses));
      old_epoch_window = 0;
    end

    if (stale_mode == 3) begin
      // a read a cycle ahead of the link reset and a write in the reset cycle itself
      txn_t read_txn;
      txn_t write_txn;
      int unsigned hdr_before;
      int unsigned data_before;
      read_txn  = plain_txn(sources[1], 21, 0, region_of(sources[1]) + 32, 96);
      write_txn = plain_txn(src, 0, 1, region_of(src) + 64, 64);
      queue_txn(read_txn, 0, 0, 0);
      queue_txn(write_txn, 1, 1, 0);
      wait_placed();
      wait_store_free(32, "request in the reset cycle");
      repeat (300) @(posedge clk);
      if (old_epoch_pulses != 0)
        fail($sformatf("%0d credits returned for an older epoch", old_epoch_pulses));
      old_epoch_window = 0;

      // the first new write takes the same tag and must be answered after it is executed
      hdr_before       = hdr_pulses;
      data_before      = data_pulses;
      write_txn        = plain_txn(src, 0, 1, region_of(src) + 4 * 256, 64);
      expect_plain(write_txn);
      queue_txn(write_txn, 0, 0, 0);
      wait_placed();
      wait_answered("the new write was");
      repeat (50) @(posedge clk);
      if (hdr_pulses - hdr_before != 1 || data_pulses - data_before != 1)
        fail($sformatf(
             "one write returned %0d header and %0d data credits",
             hdr_pulses - hdr_before,
             data_pulses - data_before
             ));

      // a write whose data runs past the reset cycle, so that the rest never arrives
      write_txn = plain_txn(src, 1, 1, region_of(src) + 8 * 256, 256);
      queue_txn(write_txn, 0, 1, 1);
      wait_placed();
      wait_store_free(32, "write cut at the reset cycle");
      repeat (300) @(posedge clk);
      if (old_epoch_pulses != 0)
        fail($sformatf("%0d credits returned for an older epoch", old_epoch_pulses));
      old_epoch_window = 0;
    end

    if (stale_mode == 4) begin
      // Requests issued under the older link are still open at local memory when new ones
      // arrive: reads that fill an admission limit, an atomic on one block and a write with a
      // slow B on another. The new requests must wait for each of them.
      txn_t txn;
      int unsigned reader;
      int unsigned other;
      int unsigned reads_before;
      int unsigned writes_before;
      logic [ADMIT_W-1:0] saved;
      longint unsigned atomic_block;
      longint unsigned write_block;
      reader       = sources[1];
      other        = sources[2];
      atomic_block = region_of(other) + 256 * 8;
      write_block  = region_of(src) + 256 * 8;
      saved        = admit_limit[reader];

      // the write is answered after the slow latency of the first source
      txn          = plain_txn(src, take_tag(src), 1, write_block, 64);
      expect_plain(txn);
      queue_txn(txn, 0, 0, 0);
      wait_placed();
      while (aw_taken < 1) @(posedge clk);
      repeat (50) @(posedge clk);

      // two reads that fill an admission limit of 2, and an atomic, held by local memory
      admit_limit[reader] = 8'd2;
      hold_r              = 1;
      for (int unsigned n = 0; n < 2; n++) begin
        txn = plain_txn(reader, take_tag(reader), 0, region_of(reader) + 256 * n, 64);
        queue_txn(txn, 0, 0, 0);
      end
      txn = atomic_txn(other, take_tag(other), atomic_block + 16);
      queue_txn(txn, 0, 0, 0);
      wait_placed();
      while (ar_taken < 3) @(posedge clk);
      repeat (20) @(posedge clk);
      if (probe_b_cycle >= 0) fail("the older write was answered before the link reset");

      queue_link_reset();
      wait_placed();
      wait_store_free(16, "issued requests");
      old_epoch_window = 0;
      // the two older reads still count against the limit of their source
      req_open[reader] += 2;

      reads_before  = reads_of[reader];
      writes_before = writes_of[other];
      probe_block   = write_block;

      txn           = plain_txn(reader, take_tag(reader), 0, region_of(reader) + 256 * 4, 64);
      expect_plain(txn);
      queue_txn(txn, 0, 0, 0);
      txn = plain_txn(other, take_tag(other), 1, atomic_block, 64);
      expect_plain(txn);
      queue_txn(txn, 0, 0, 0);
      txn = plain_txn(src, take_tag(src), 0, write_block, 64);
      expect_plain(txn);
      queue_txn(txn, 0, 0, 0);
      wait_placed();
      repeat (500) @(posedge clk);
      if (reads_of[reader] != reads_before)
        fail("a new read passed an admission limit filled by reads of the older link");
      if (writes_of[other] != writes_before)
        fail("a new write passed an atomic of the older link to its block");
      hold_r = 0;
      wait_answered("the new requests were");
      if (probe_ar_cycle < 0 || probe_b_cycle < 0 || probe_ar_cycle <= probe_b_cycle)
        fail($sformatf(
             "new read of the written block in cycle %0d, B of the older write in cycle %0d",
             probe_ar_cycle,
             probe_b_cycle
             ));
      req_open[reader] -= 2;
      admit_limit[reader] = saved;
    end

    if (stale_mode == 5) begin
      // Two writes issued under the older link fill an admission limit of 2, and local memory
      // holds their B across the link reset. No new request of the source may reach local
      // memory before the first of those B.
      txn_t txn;
      logic [ADMIT_W-1:0] saved;
      saved            = admit_limit[src];
      admit_limit[src] = 8'd2;
      hold_b           = 1;
      for (int unsigned n = 0; n < 2; n++) begin
        txn = plain_txn(src, take_tag(src), 1, region_of(src) + 256 * (16 + n), 128);
        expect_plain(txn);
        queue_txn(txn, 0, 0, 0);
      end
      wait_placed();
      while (aw_taken < 2 || store_busy) @(posedge clk);
      repeat (20) @(posedge clk);
      if (probe_b_cycle >= 0) fail("an older write was answered before the link reset");

      queue_link_reset();
      wait_placed();
      wait_store_free(16, "issued writes");
      req_open[src] += 2;

      probe_new_requests(src, "writes");
      hold_b = 0;
      wait_answered("the new requests were");
      $display("older write B in cycle %0d, first new request at local memory in cycle %0d",
               probe_b_cycle, probe_src_cycle);
      if (probe_b_cycle < 0 || probe_src_cycle < 0 || probe_src_cycle <= probe_b_cycle)
        fail($sformatf(
             "first new request in cycle %0d, B of the first older write in cycle %0d",
             probe_src_cycle,
             probe_b_cycle
             ));
      probe_src_on = 0;
      req_open[src] -= 2;
      admit_limit[src] = saved;
    end

    if (stale_mode == 6) begin
      // An atomic issued under the older link fills an admission limit of 1. Local memory holds
      // its exclusive read across the link reset and then the B of its exclusive write, and no
      // new request of the source may reach local memory before that B.
      txn_t txn;
      logic [ADMIT_W-1:0] saved;
      int unsigned writes_before;
      longint unsigned atomic_block;
      atomic_block     = region_of(src) + 256 * 16;
      saved            = admit_limit[src];
      admit_limit[src] = 8'd1;
      hold_r           = 1;
      hold_b           = 1;
      txn              = atomic_txn(src, take_tag(src), atomic_block + 40);
      unknown_blocks.push_back(atomic_block);
      queue_txn(txn, 0, 0, 0);
      wait_placed();
      while (ar_taken < 1) @(posedge clk);
      repeat (20) @(posedge clk);

      queue_link_reset();
      wait_placed();
      wait_store_free(16, "issued atomic");
      req_open[src] += 1;

      probe_new_requests(src, "an atomic");

      // the exclusive read returns, and the exclusive write waits for its B
      writes_before = aw_taken;
      hold_r        = 0;
      begin
        int unsigned start;
        start = cycle;
        while (aw_taken == writes_before && cycle - start < timeout_cycles) @(posedge clk);
        if (aw_taken == writes_before) fail("the older atomic never issued its write");
      end
      repeat (500) @(posedge clk);
      if (probe_src_cycle >= 0)
        fail("a new request passed an older atomic that had not completed its write");
      hold_b = 0;
      wait_answered("the new requests were");
      $display("older atomic B in cycle %0d, first new request at local memory in cycle %0d",
               probe_atomic_b_cycle, probe_src_cycle);
      if (probe_atomic_b_cycle < 0 || probe_src_cycle < 0 ||
          probe_src_cycle <= probe_atomic_b_cycle)
        fail($sformatf(
             "first new request in cycle %0d, B of the older atomic in cycle %0d",
             probe_src_cycle,
             probe_atomic_b_cycle
             ));
      probe_src_on = 0;
      req_open[src] -= 1;
      admit_limit[src] = saved;
    end

    // what the older epoch may have written is taken from memory once it has settled
    wait_quiet(100);
    adopt_unknown();
    // dropped writes never reach memory, and issued ones are all there
    check_memory();
    foreach (stale_tag[i]) if (stale_tag[i] != 0) tag_next[i] = stale_tag[i];
    gen_paused = 0;
  endtask

  longint unsigned alone_sum;
  int unsigned alone_count;

  initial begin
    int unsigned seed;
    int unsigned nsrc;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("n=%d", num_requests)) num_requests = 400;
    if (!$value$plusargs("lat=%d", mem_latency)) mem_latency = 20;
    if (!$value$plusargs("jitter=%d", mem_jitter)) mem_jitter = 30;
    if (!$value$plusargs("chans=%d", mem_channels)) mem_channels = 4;
    if (!$value$plusargs("chanstep=%d", channel_step)) channel_step = 30;
    if (!$value$plusargs("isolation=%d", isolation_mode)) isolation_mode = 0;
    if (!$value$plusargs("cap=%d", source_cap)) source_cap = 0;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("rspready=%d", rsp_ready_pct)) rsp_ready_pct = 70;
    if (!$value$plusargs("idle=%d", idle_pct)) idle_pct = 10;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 20;
    if (!$value$plusargs("interleave=%d", interleave)) interleave = 1;
    if (!$value$plusargs("excl=%d", excl_support)) excl_support = 1;
    if (!$value$plusargs("exfail=%d", excl_fail_pct)) excl_fail_pct = 0;
    if (!$value$plusargs("retry=%d", retry_limit)) retry_limit = 4;
    if (!$value$plusargs("blocks=%d", num_blocks)) num_blocks = 8;
    block_base = 0;
    if (!$value$plusargs("read=%d", pct_read)) pct_read = 40;
    if (!$value$plusargs("write=%d", pct_write)) pct_write = 35;
    if (!$value$plusargs("atomic=%d", pct_atomic)) pct_atomic = 25;
    if (!$value$plusargs("error=%d", pct_error)) pct_error = 0;
    if (!$value$plusargs("memerr=%d", pct_memerr)) pct_memerr = 0;
    if (!$value$plusargs("wrerr=%d", pct_wrerr)) pct_wrerr = 0;
    if (!$value$plusargs("admit=%d", admit_value)) admit_value = 0;
    if (!$value$plusargs("timeout=%d", timeout_cycles)) timeout_cycles = 200000;
    if (!$value$plusargs("bandwidth=%d", bandwidth_mode)) bandwidth_mode = 0;
    if (!$value$plusargs("shared=%d", shared_mode)) shared_mode = 0;
    if (!$value$plusargs("b2b=%d", b2b_mode)) b2b_mode = 0;
    if (!$value$plusargs("epoch=%d", epoch_mode)) epoch_mode = 0;
    if (!$value$plusargs("resets=%d", link_resets)) link_resets = 1;
    if (!$value$plusargs("block=%d", block_mode)) block_mode = 0;
    if (!$value$plusargs("rstmid=%d", reset_mode)) reset_mode = 0;
    if (!$value$plusargs("small=%d", small_mode)) small_mode = 0;
    if (!$value$plusargs("maxcycles=%d", max_cycles_x100)) max_cycles_x100 = 240;
    if (!$value$plusargs("broken=%d", broken_pct)) broken_pct = 0;
    if (!$value$plusargs("pool=%d", pool_mode)) pool_mode = 0;
    if (!$value$plusargs("held=%d", held_mode)) held_mode = 0;
    if (!$value$plusargs("heldwrites=%d", held_writes)) held_writes = 0;
    if (!$value$plusargs("window=%d", held_window)) held_window = 10000;
    if (!$value$plusargs("slowlat=%d", slow_lat)) slow_lat = 0;
    if (!$value$plusargs("stale=%d", stale_mode)) stale_mode = 0;
    if (!$value$plusargs("stalereads=%d", stale_reads)) stale_reads = 0;
    if (!$value$plusargs("stalewrites=%d", stale_writes)) stale_writes = 0;
    if (!$value$plusargs("stalesrcs=%d", stale_sources)) stale_sources = 1;
    if (!$value$plusargs("wheld=%d", stale_held_writes)) stale_held_writes = 0;
    if (!$value$plusargs("maskread=%d", mask_read_pct)) mask_read_pct = 0;
    hold_set = 0;
    if ($value$plusargs("holdhdr=%d", hold_hdr_value)) hold_set = 1;
    else hold_hdr_value = HOLD_HDR_LIMIT;
    if ($value$plusargs("holdgran=%d", hold_gran_value)) hold_set = 1;
    else hold_gran_value = HOLD_GRANULE_LIMIT;
    if (!$value$plusargs("sources=%d", nsrc)) nsrc = 5;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace=%h", trace_block)) trace_block = 0;
    void'($urandom(seed));
    if (pct_error != 0) begin
      pct_read   = (pct_read * (100 - pct_error)) / 100;
      pct_write  = (pct_write * (100 - pct_error)) / 100;
      pct_atomic = 100 - pct_error - pct_read - pct_write;
    end
    begin
      int unsigned pool[$];
      pool = '{0, 63, 17, 5, 42, 33, 9, 28};
      for (int unsigned i = 0; i < nsrc && i < MAX_SRC; i++) sources.push_back(pool[i]);
    end

    errors             = 0;
    cycle              = 0;
    rst_n              = 0;
    link_reset         = 0;
    epoch              = 8'd3;
    atomic_retry_limit = 4'(retry_limit);
    for (int unsigned s = 0; s < NUM_SOURCES; s++) admit_limit[s] = 8'd128;
    if (admit_value != 0) begin
      foreach (sources[i]) admit_limit[sources[i]] = 8'(i == 0 ? admit_value : admit_value + i);
    end
    if (block_mode) admit_limit[sources[0]] = 8'd0;
    for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
      hold_limit[s].granule = HOLD_GRANULE_W'(HOLD_GRANULE_LIMIT);
      hold_limit[s].hdr     = HOLD_HDR_W'(HOLD_HDR_LIMIT);
      req_limit[s]          = (source_cap != 0) ? source_cap : NUM_TAGS;
      wr_limit[s]           = 0;
      src_off[s]            = 0;
      writes_only[s]        = 0;
    end
    hold_limit[sources[0]].granule = HOLD_GRANULE_W'(hold_gran_value);
    hold_limit[sources[0]].hdr     = HOLD_HDR_W'(hold_hdr_value);
    if (pool_mode) begin
      // every source blocked and held to its share of the granules while the pool fills
      foreach (sources[i]) begin
        admit_limit[sources[i]] = 8'd0;
        wr_limit[sources[i]]    = IBC_GRANULES / sources.size();
      end
    end
    if (held_mode) begin
      // the first source is held behind slow memory at its own end-to-end limits, and the
      // limits of all sources sum to the pool and to the granules
      admit_limit[sources[0]] = 8'd1;
      req_limit[sources[0]]   = HELD_REQ;
      wr_limit[sources[0]]    = HELD_WR;
      writes_only[sources[0]] = held_writes;
      src_off[sources[0]]     = 1;
      for (int unsigned i = 1; i < sources.size(); i++) begin
        req_limit[sources[i]] = (IBC_HDR_ENTRIES - HELD_REQ) / (sources.size() - 1);
        wr_limit[sources[i]]  = (IBC_GRANULES - HELD_WR) / (sources.size() - 1);
      end
      foreach (sources[i]) begin
        hold_limit[sources[i]].granule = HOLD_GRANULE_W'(wr_limit[sources[i]]);
        hold_limit[sources[i]].hdr     = HOLD_HDR_W'(req_limit[sources[i]]);
      end
    end
    hdr_credits    = IBC_HDR_ENTRIES;
    data_credits   = IBC_GRANULES;
    next_req.valid = 0;
    src_turn       = 0;
    generated      = 0;
    shared_count   = longint'(num_requests);
    shared_init    = 0;
    for (int unsigned i = 0; i < 8; i++)
    shared_init |= longint'(ref_byte(SHARED_ADDR + i)) << (8 * i);
    foreach (tag_next[i]) tag_next[i] = $urandom_range(0, NUM_TAGS - 1);
    repeat (5) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);

    if (stale_mode != 0) stale_run();

    if (isolation_mode) begin
      // the fast source runs alone first, then beside a source that reads the slowest channel
      int unsigned both  [$];
      int unsigned total;
      both         = sources;
      total        = num_requests;
      sources      = '{both[0]};
      num_requests = total / 2;
      wait_idle(timeout_cycles);
      alone_sum   = latency_sum[both[0]];
      alone_count = latency_count[both[0]];
      foreach (latency_sum[i]) begin
        latency_sum[i]   = 0;
        latency_count[i] = 0;
      end
      sources      = both;
      src_turn     = 0;
      num_requests = total;
    end

    if (reset_mode) begin
      // reset in mid-traffic, where memory keeps what was written and all in flight is dropped
      while (generated < num_requests / 2) @(posedge clk);
      rst_n <= 0;
      @(posedge clk);
      $display("reset with %0d requests outstanding", expected.size());
      expected.delete();
      outstanding_reads.delete();
      open_items.delete();
      next_req.valid = 0;
      foreach (src_in_flight[i]) src_in_flight[i] = 0;
      recount_open();
      repeat (3) @(posedge clk);
      foreach (mem_words[word_addr]) ref_words[word_addr] = mem_words[word_addr];
      foreach (ref_words[word_addr]) ref_words[word_addr] = mem_get(word_addr);
      hdr_credits  = IBC_HDR_ENTRIES;
      data_credits = IBC_GRANULES;
      rst_n <= 1;
      @(posedge clk);
    end

    for (int unsigned round = 1; epoch_mode != 0 && round <= link_resets; round++) begin
      // link reset in mid-traffic, where older responses vanish, queued requests are dropped and
      // issued writes still finish
      while (generated < num_requests * round / (link_resets + 1) || open_items.size() == 0)
      @(posedge clk);
      gen_paused = 1;
      @(posedge clk);
      link_reset <= 1;
      epoch      <= epoch + 1;
      @(posedge clk);
      old_epoch_window = 1;
      $display("link reset with %0d requests outstanding, store busy %0d", expected.size(),
               store_busy);
      foreach (expected[key]) begin
        expected[key].old = 1;
        // a write still queued is dropped and an issued one completes, so either may be seen
        if (expected[key].wr) unknown_blocks.push_back(expected[key].hdr.addr & ~64'hFF);
      end
      if (open_block_valid && open_items.size() > 0) unknown_blocks.push_back(open_block & ~64'hFF);
      open_items.delete();
      if (next_req.valid) begin
        next_req.valid = 0;
        unknown_blocks.push_back(next_req.txn.hdr.addr & ~64'hFF);
        expected.delete(key_of(next_req.txn.hdr.src, next_req.txn.hdr.tag));
      end
      link_reset <= 0;
      begin
        int unsigned start;
        start = cycle;
        while (store_busy && cycle - start < timeout_cycles) @(posedge clk);
        if (store_busy) fail("store stays busy after the link reset");
      end
      old_epoch_window = 0;
      if (old_epoch_pulses != 0)
        fail($sformatf("%0d credits returned for an older epoch", old_epoch_pulses));
      begin
        int unsigned keys[$];
        foreach (expected[key]) if (expected[key].old) keys.push_back(key);
        foreach (keys[i]) expected.delete(keys[i]);
      end
      recount_open();
      outstanding_reads.delete();
      hdr_credits  = IBC_HDR_ENTRIES;
      data_credits = IBC_GRANULES;
      if (epoch_mode == 2) begin
        // New traffic starts while requests of the older link are still open at local memory,
        // once they have all passed the AR and AW channels, and it keeps off the blocks that
        // the older link used. Those are taken from memory at the end.
        int unsigned calm;
        block_base = round * num_blocks;
        calm       = 0;
        if (block_base + num_blocks > REGION_SIZE / BLOCK_BYTES)
          fail("too few blocks in a source region for fresh blocks after every link reset");
        while (calm < 16) begin
          @(posedge clk);
          calm = (m_arvalid || m_awvalid) ? 0 : calm + 1;
        end
      end else begin
        wait_quiet(100);
        adopt_unknown();
        repeat (20) @(posedge clk);
      end
      gen_paused = 0;
    end

    if (pool_mode) begin
      // every source is blocked until the peer has spent all header credits
      int unsigned start;
      int unsigned sent;
      start = cycle;
      while (hdr_credits != 0 && cycle - start < timeout_cycles) @(posedge clk);
      repeat (500) @(posedge clk);
      sent = generated - (next_req.valid ? 1 : 0);
      $display("pool: %0d headers held, %0d credits left, %0d responses", sent, hdr_credits,
               responses);
      if (hdr_credits != 0) fail("the header pool never filled");
      if (sent != IBC_HDR_ENTRIES) fail($sformatf("%0d headers sent into the pool", sent));
      if (hdr_pulses != 0 || responses != 0) fail("a request left the pool while all were blocked");
      foreach (sources[i]) begin
        if (src_max_in_flight[sources[i]] != 0) fail("a blocked source reached local memory");
      end
      // blocking, because Verilator keeps only the last nonblocking write of this loop
      foreach (sources[i]) admit_limit[sources[i]] = 8'd128;
    end

    if (held_mode) begin
      // throughput of the other sources without and with the held source sending at its limit
      real rate_alone[MAX_SRC];
      real rate_held[MAX_SRC];
      int unsigned held_min;
      int unsigned held_target;
      int unsigned start;
      int unsigned base[MAX_SRC];
      held_target = held_writes ? HELD_WR : HELD_REQ;
      repeat (2000) @(posedge clk);
      foreach (sources[i]) base[i] = rsp_count[sources[i]];
      repeat (held_window) @(posedge clk);
      foreach (sources[i]) rate_alone[i] = real'(rsp_count[sources[i]] - base[i]) / held_window;

      src_off[sources[0]] = 0;
      start               = cycle;
      while ((held_writes ? wr_open[sources[0]] : req_open[sources[0]]) < held_target &&
             cycle - start < timeout_cycles)
      @(posedge clk);
      if (cycle - start >= timeout_cycles) fail("the held source never reached its limit");
      repeat (2000) @(posedge clk);
      foreach (sources[i]) base[i] = rsp_count[sources[i]];
      held_min = held_target;
      repeat (held_window) begin
        @(posedge clk);
        if ((held_writes ? wr_open[sources[0]] : req_open[sources[0]]) < held_min)
          held_min = held_writes ? wr_open[sources[0]] : req_open[sources[0]];
      end
      foreach (sources[i]) rate_held[i] = real'(rsp_count[sources[i]] - base[i]) / held_window;

      $display("held: source %0d at %0d of %0d open (lowest in window), %0d done", sources[0],
               held_min, held_target, rsp_count[sources[0]]);
      if (held_min + 1 < held_target) fail("the held source fell below its limit in the window");
      for (int unsigned i = 1; i < sources.size(); i++) begin
        real ratio;
        ratio = (rate_alone[i] > 0.0) ? rate_held[i] / rate_alone[i] : 0.0;
        $display("held: source %0d %0.4f requests per cycle alone, %0.4f beside, ratio %0.3f",
                 sources[i], rate_alone[i], rate_held[i], ratio);
        if (rate_alone[i] == 0.0) fail("a streaming source completed nothing");
        if (ratio < 1.0 - HELD_TOLERANCE || ratio > 1.0 + HELD_TOLERANCE)
          fail($sformatf("source %0d throughput changed by a factor of %0.3f", sources[i], ratio));
      end

      // stop new requests and let the held source drain
      num_requests = generated;
      admit_limit[sources[0]] <= 8'd128;
    end

    if (block_mode) begin
      // a source at limit 0 is held while the others run, then drains when opened
      int unsigned start;
      start = cycle;
      while (generated < num_requests && cycle - start < timeout_cycles) @(posedge clk);
      repeat (3000) @(posedge clk);
      if (src_max_in_flight[sources[0]] != 0) fail("blocked source reached local memory");
      foreach (expected[key]) begin
        if (key / NUM_TAGS != sources[0]) fail("an open source was held behind a blocked one");
      end
      if (expected.size() == 0) fail("blocked source had no requests");
      if (hold_set && excess_pulses != want_excess)
        fail($sformatf("%0d hold events while blocked, want %0d", excess_pulses, want_excess));
      admit_limit[sources[0]] <= 8'd3;
    end

    wait_idle(timeout_cycles);
    repeat (200) @(posedge clk);
    if (expected.size() != 0) begin
      fail($sformatf("%0d requests never answered (watchdog)", expected.size()));
      foreach (expected[key]) begin
        $display("  missing src %0d tag %0d opcode %h addr %h", key / NUM_TAGS, key % NUM_TAGS,
                 expected[key].hdr.opcode, expected[key].hdr.addr);
        break;
      end
    end
    if (unknown_blocks.size() != 0) begin
      wait_quiet(100);
      adopt_unknown();
    end
    if (!shared_mode) check_memory();
    else begin
      longint unsigned final_value;
      final_value = 0;
      for (int unsigned i = 0; i < 8; i++)
      final_value |= longint'(mem_get((SHARED_ADDR >> 7)) [8*((SHARED_ADDR%128)+i)+:8]) << (8 * i);
      if (final_value != shared_init + shared_count)
        fail($sformatf("shared counter %h want %h", final_value, shared_init + shared_count));
    end
    if (store_busy) fail("store busy at the end");
    if (hdr_credits != IBC_HDR_ENTRIES)
      fail($sformatf("header credits %0d at the end", hdr_credits));
    if (data_credits != IBC_GRANULES) fail($sformatf("data credits %0d at the end", data_credits));
    if (excl_fail_pct >= 100 && excl_support) begin
      foreach (excl_writes[a]) begin
        if (excl_writes[a] % (retry_limit + 1) != 0)
          fail($sformatf("address %h saw %0d exclusive writes", a, excl_writes[a]));
      end
    end
    if (admit_value != 0) begin
      foreach (sources[i])
      $display(
          "source %0d limit %0d max in flight %0d",
          sources[i],
          admit_limit[sources[i]],
          src_max_in_flight[sources[i]]
      );
      if (src_max_in_flight[sources[0]] != admit_value) fail("admission limit never reached");
    end
    $display("hold excess events %0d, first source sent %0d", excess_pulses, src0_sent);
    if (hold_set && block_mode) begin
      $display("hold excess events predicted %0d", want_excess);
      if (want_excess == 0) fail("the hold limits were never passed");
      if (excess_pulses != want_excess)
        fail($sformatf("%0d hold excess events, want %0d", excess_pulses, want_excess));
    end else if (hold_set) begin
      if (excess_pulses == 0 || excess_pulses > src0_sent)
        fail($sformatf("%0d hold events for %0d requests of the source", excess_pulses, src0_sent));
    end else if (excess_pulses != 0) begin
      fail($sformatf("%0d hold excess events with every source within its limits", excess_pulses));
    end
    if (bandwidth_mode) begin
      int unsigned first_idx;
      int unsigned last_idx;
      real rate;
      first_idx = rsp_cycles.size() / 5;
      last_idx  = rsp_cycles.size() - rsp_cycles.size() / 5;
      rate      = real'(last_idx - first_idx) / real'(rsp_cycles[last_idx] - rsp_cycles[first_idx]);
      $display("bandwidth: %0.3f responses per cycle (%0.2f cycles each), max reads in flight %0d",
               rate, 1.0 / rate, max_reads_in_flight);
      if (1.0 / rate > real'(max_cycles_x100) / 100.0)
        fail(
            $sformatf(
            "bandwidth below one 256-byte response per %0.2f cycles", real'(max_cycles_x100) / 100.0
            ));
    end
    if (epoch_mode == 2) begin
      $display("link reset: %0d newer requests reached local memory beside older ones",
               overlap_issues);
      if (overlap_issues == 0)
        fail("no newer request reached local memory while an older one of its source was open");
    end
    if (isolation_mode) begin
      int unsigned fast;
      int unsigned slow;
      real alone;
      real beside;
      real slow_mean;
      fast = sources[0];
      slow = sources[1];
      if (alone_count == 0 || latency_count[fast] == 0 || latency_count[slow] == 0) begin
        fail("an isolation phase has no reads");
      end else begin
        alone     = real'(alone_sum) / real'(alone_count);
        beside    = real'(latency_sum[fast]) / real'(latency_count[fast]);
        slow_mean = real'(latency_sum[slow]) / real'(latency_count[slow]);
        $display("isolation: fast source alone %0.1f cycles over %0d reads", alone, alone_count);
        $display("isolation: fast source beside the slow one %0.1f cycles over %0d reads", beside,
                 latency_count[fast]);
        $display("isolation: slow source %0.1f cycles over %0d reads", slow_mean,
                 latency_count[slow]);
        // the slow source shares only one-per-cycle paths with the fast one and sends one
        // request in tens of cycles, so it may cost the fast source 10% and a few cycles
        if (beside > alone * 1.1 + 5.0)
          fail($sformatf(
               "fast source slowed from %0.1f to %0.1f cycles by the slow source", alone, beside));
        if (slow_mean < real'(channel_step * (mem_channels - 1)))
          fail("the slow source never waited on the slow channel");
      end
    end
    $display("reads %0d writes %0d atomics %0d errors %0d", kind_count[0], kind_count[1],
             kind_count[2], kind_count[3]);
    $display("reads returned out of issue order %0d, r beats interleaved %0d", reads_out_of_order,
             beats_interleaved);
    if (mem_channels > 1 && channel_step != 0 && max_reads_in_flight > 1 &&
        kind_count[0] >= 200 && reads_out_of_order == 0)
      fail("no read returned out of issue order");
    if (interleave && kind_count[0] >= 200 && beats_interleaved == 0)
      fail("no r beats of different ids interleaved");
    $display("requests %0d responses %0d decerr %0d slverr %0d broken %0d cycles %0d", generated,
             responses, decerr_pulses, slverr_pulses, broken_sent, cycle);
    $display(
        "error reports: decerr %0d, slverr %0d, %0d expected never seen; stall cycles of the first source %0d",
        reports_seen[0], reports_seen[1], report_expect.size(), stall_cycles[sources[0]]);
    if (!epoch_mode && !reset_mode && report_expect.size() != 0)
      fail($sformatf("%0d error reports never seen", report_expect.size()));
    if ((admit_value != 0 || block_mode) && stall_cycles[sources[0]] == 0)
      fail("the limited source never showed an admission stall");
    if (!epoch_mode && !reset_mode &&
        (decerr_pulses != want_decerr || slverr_pulses != want_slverr))
      fail($sformatf(
           "error events decerr %0d slverr %0d, want %0d and %0d",
           decerr_pulses,
           slverr_pulses,
           want_decerr,
           want_slverr
           ));
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  // watchdog
  initial begin
    int unsigned limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 400000;
    #(2 * limit);
    $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

endmodule
