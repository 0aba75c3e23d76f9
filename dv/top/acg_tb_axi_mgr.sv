module acg_tb_axi_mgr
  import acg_pkg::*;
  import acg_tb_pkg::*;
#(
    parameter int NODE = 0,
    parameter int ID_W = 8
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    output logic                  o_awvalid,
    input  logic                  i_awready,
    output logic [      ID_W-1:0] o_awid,
    output logic [    ADDR_W-1:0] o_awaddr,
    output logic [ AXI_LEN_W-1:0] o_awlen,
    output logic [AXI_SIZE_W-1:0] o_awsize,
    output logic [AXI_BURST_W-1:0] o_awburst,
    output logic [AXI_ATOP_W-1:0] o_awatop,
    output logic                  o_wvalid,
    input  logic                  i_wready,
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_STRB_W-1:0] o_wstrb,
    output logic                  o_wlast,
    input  logic                  i_bvalid,
    output logic                  o_bready,
    input  logic [      ID_W-1:0] i_bid,
    input  logic [AXI_RESP_W-1:0] i_bresp,
    output logic                  o_arvalid,
    input  logic                  i_arready,
    output logic [      ID_W-1:0] o_arid,
    output logic [    ADDR_W-1:0] o_araddr,
    output logic [ AXI_LEN_W-1:0] o_arlen,
    output logic [AXI_SIZE_W-1:0] o_arsize,
    output logic [AXI_BURST_W-1:0] o_arburst,
    input  logic                  i_rvalid,
    output logic                  o_rready,
    input  logic [      ID_W-1:0] i_rid,
    input  logic [AXI_DATA_W-1:0] i_rdata,
    input  logic [AXI_RESP_W-1:0] i_rresp,
    input  logic                  i_rlast
);

  localparam int unsigned ID_COUNT = 1 << ID_W;

  // knobs
  int unsigned valid_gap_pct;
  int unsigned rready_pct;
  int unsigned bready_pct;
  int unsigned max_outstanding;
  int unsigned id_pool;
  int unsigned mix_read;
  int unsigned mix_write;
  int unsigned mix_atomic;
  int unsigned mix_miss;
  int unsigned max_len;
  int unsigned short_only;
  longint unsigned remote_base;
  longint unsigned remote_span;
  longint unsigned atomic_base;
  int unsigned atomic_blocks;
  longint unsigned miss_base;

  // queues and bookkeeping
  acg_tb_txn ar_queue[$];
  acg_tb_txn aw_queue[$];
  acg_tb_txn w_queue[$];
  acg_tb_txn reads_open[ID_COUNT][$];
  acg_tb_txn writes_open[ID_COUNT][$];
  acg_tb_txn atomic_open[int unsigned];
  acg_tb_txn done_list[$];
  int unsigned id_users[ID_COUNT];
  int unsigned w_beat;
  int unsigned r_beat[ID_COUNT];
  int unsigned outstanding;
  int unsigned accepted_count;
  int unsigned completed_count;
  int unsigned uid_next;
  longint unsigned read_bytes;
  longint unsigned first_r_cycle;
  longint unsigned last_r_cycle;
  longint unsigned last_progress;
  int unsigned slverr_count;
  int unsigned decerr_count;
  int unsigned illegal_atomics;
  bit keep_done;
  bit hold;
  int piece_id;

  initial begin
    valid_gap_pct = 20;
    rready_pct = 80;
    bready_pct = 80;
    max_outstanding = 32;
    id_pool = 16;
    mix_read = 40;
    mix_write = 40;
    mix_atomic = 10;
    mix_miss = 10;
    max_len = 15;
    short_only = 0;
    remote_span = 64'h1_0000;
    atomic_blocks = 16;
    outstanding = 0;
    accepted_count = 0;
    completed_count = 0;
    uid_next = NODE * 32'h1000_0000;
    read_bytes = 0;
    first_r_cycle = NEVER;
    last_r_cycle = 0;
    keep_done = 0;
    hold = 0;
    last_progress = 0;
    slverr_count = 0;
    decerr_count = 0;
    illegal_atomics = 0;
    w_beat = 0;
    piece_id = -1;
    foreach (id_users[i]) id_users[i] = 0;
    foreach (r_beat[i]) r_beat[i] = 0;
  end

  // address channels
  wire ar_stall = o_arvalid && !i_arready;
  wire aw_stall = o_awvalid && !i_awready;
  wire w_stall = o_wvalid && !i_wready;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_arvalid <= 1'b0;
      o_awvalid <= 1'b0;
      o_wvalid  <= 1'b0;
      o_rready  <= 1'b0;
      o_bready  <= 1'b0;
      piece_id = -1;
    end else begin
      if (o_arvalid && i_arready) begin
        acg_tb_txn txn;
        txn = ar_queue.pop_front();
        txn.t_accept = cycle;
        model.accepted(txn);
        reads_open[txn.id].push_back(txn);
        accepted_count++;
      end
      if (!ar_stall) begin
        if (ar_queue.size() > 0 && !chance(valid_gap_pct)) begin
          o_arvalid <= 1'b1;
          o_arid    <= ID_W'(ar_queue[0].id);
          o_araddr  <= ADDR_W'(ar_queue[0].addr);
          o_arlen   <= AXI_LEN_W'(ar_queue[0].len);
          o_arsize  <= AXI_SIZE_W'(ar_queue[0].size);
          o_arburst <= AXI_BURST_W'(ar_queue[0].burst);
        end else begin
          o_arvalid <= 1'b0;
        end
      end

      if (o_awvalid && i_awready) begin
        acg_tb_txn txn;
        txn = aw_queue.pop_front();
        txn.t_accept = cycle;
        model.accepted(txn);
        writes_open[txn.id].push_back(txn);
        if (txn.kind == TXN_ATOMIC) atomic_open[txn.id] = txn;
        if (txn.kind == TXN_ATOMIC && !model.atomic_legal(txn)) illegal_atomics++;
        accepted_count++;
      end
      if (!aw_stall) begin
        if (aw_queue.size() > 0 && !chance(valid_gap_pct)) begin
          o_awvalid <= 1'b1;
          o_awid    <= ID_W'(aw_queue[0].id);
          o_awaddr  <= ADDR_W'(aw_queue[0].addr);
          o_awlen   <= AXI_LEN_W'(aw_queue[0].len);
          o_awsize  <= AXI_SIZE_W'(aw_queue[0].size);
          o_awburst <= AXI_BURST_W'(aw_queue[0].burst);
          o_awatop  <= aw_queue[0].atop;
        end else begin
          o_awvalid <= 1'b0;
        end
      end

      // write data follows address order
      if (o_wvalid && i_wready) begin
        if (w_beat == w_queue[0].len) begin
          void'(w_queue.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (!w_stall) begin
        if (w_queue.size() > 0 && w_queue[0].t_accept != NEVER && !chance(valid_gap_pct)) begin
          o_wvalid <= 1'b1;
          o_wdata  <= w_queue[0].wdata[w_beat];
          o_wstrb  <= w_queue[0].wstrb[w_beat];
          // a misplaced WLAST, when a test asks for one, leaves the beat count to AWLEN
          o_wlast  <= (w_queue[0].wlast_beat >= 0) ? w_beat == w_queue[0].wlast_beat :
              w_beat == w_queue[0].len;
        end else begin
          o_wvalid <= 1'b0;
        end
      end

      if (!o_rready && i_rvalid) cover_hit("subordinate_r_backpressure");
      if (!o_bready && i_bvalid) cover_hit("subordinate_b_backpressure");
      if (o_rready && i_rvalid) take_r();
      if (o_bready && i_bvalid) take_b();
      o_rready <= chance(rready_pct);
      o_bready <= chance(bready_pct);
    end
  end

  function automatic void finish(acg_tb_txn txn);
    bit slverr;
    slverr = txn.expects_b() && txn.bresp == RESP_SLVERR;
    foreach (txn.rresp[i]) if (txn.rresp[i] == RESP_SLVERR) slverr = 1;
    if (slverr) slverr_count++;
    if (txn.expects_b() ? txn.bresp == RESP_DECERR : txn.rresp.size() != 0 &&
        txn.rresp[0] == RESP_DECERR)
      decerr_count++;
    outstanding--;
    completed_count++;
    last_progress = cycle;
    id_users[txn.id]--;
    if (txn.kind == TXN_ATOMIC) begin
      atomic_open.delete(txn.id);
      atomic_busy.delete(txn.addr >> BLOCK_OFS_W);
    end
    if (keep_done) done_list.push_back(txn);
  endfunction

  function automatic void take_r();
    acg_tb_txn txn;
    if (atomic_open.exists(int'(i_rid)) && atomic_open[int'(i_rid)].expects_r()) begin
      txn = atomic_open[int'(i_rid)];
      if (txn.rdata.size() != 0) begin
        tb_error($sformatf("node %0d: second R for atomic id %0d", NODE, i_rid));
        return;
      end
    end else if (reads_open[i_rid].size() != 0) begin
      txn = reads_open[i_rid][0];
    end else begin
      tb_error($sformatf("node %0d: R beat for id %0d with no request outstanding", NODE, i_rid));
      return;
    end
    // a remote piece is returned whole before a beat of another ID
    if (piece_id >= 0 && piece_id != int'(i_rid))
      tb_error($sformatf("node %0d: R beat of id %0d inside a piece of id %0d", NODE, i_rid,
                         piece_id));
    piece_id = (txn.kind == TXN_READ && txn.dst >= 0 && !txn.axi_violation &&
                !piece_ends(txn, txn.rdata.size())) ? int'(i_rid) : -1;
    txn.rdata.push_back(i_rdata);
    txn.rresp.push_back(i_rresp);
    txn.rtime.push_back(cycle);
    read_bytes += (64'd1 << txn.size);
    if (first_r_cycle == NEVER) first_r_cycle = cycle;
    last_r_cycle = cycle;
    last_progress = cycle;
    if (txn.rdata.size() == txn.r_beats()) begin
      tb_check(i_rlast, $sformatf("%s: RLAST low on the last beat", txn.describe()));
      txn.t_done = cycle;
      if (txn.kind == TXN_READ) begin
        void'(reads_open[i_rid].pop_front());
        model.read_done(txn);
        finish(txn);
      end else begin
        model.read_done(txn);
        if (txn.got_b) finish(txn);
      end
    end else begin
      tb_check(!i_rlast, $sformatf("%s: RLAST on beat %0d of %0d", txn.describe(),
                                   txn.rdata.size() - 1, txn.r_beats()));
    end
  endfunction

  // pieces end at 256-byte blocks, at the wrap boundary and after every FIXED beat
  function automatic bit piece_ends(acg_tb_txn txn, int unsigned beat);
    longint unsigned here;
    longint unsigned next;
    if (beat >= txn.len || txn.burst == BURST_FIXED) return 1;
    here = beat_addr(txn.addr, txn.size, txn.len, txn.burst, beat);
    next = beat_addr(txn.addr, txn.size, txn.len, txn.burst, beat + 1);
    return next <= here || (next >> BLOCK_OFS_W) != (here >> BLOCK_OFS_W);
  endfunction

  function automatic void take_b();
    acg_tb_txn txn;
    if (writes_open[i_bid].size() == 0) begin
      tb_error($sformatf("node %0d: B for id %0d with no write outstanding", NODE, i_bid));
      return;
    end
    txn = writes_open[i_bid].pop_front();
    tb_check(w_queue.size() == 0 || w_queue[0] != txn,
             $sformatf("%s: B before the last W beat", txn.describe()));
    foreach (w_queue[i])
      tb_check(w_queue[i] != txn, $sformatf("%s: B before its W data", txn.describe()));
    txn.got_b = 1;
    txn.bresp = i_bresp;
    if (txn.t_done == NEVER || txn.kind == TXN_ATOMIC) txn.t_done = cycle;
    last_progress = cycle;
    model.write_done(txn);
    if (txn.kind != TXN_ATOMIC || !txn.expects_r() || txn.rdata.size() != 0) finish(txn);
  endfunction

  // issue one request, waiting while the outstanding limit is reached
  task automatic issue(acg_tb_txn txn);
    while (outstanding >= max_outstanding || !i_rst_n || hold) @(posedge i_clk);
    issue_now(txn);
  endtask

  // no wait, used while the node is held in reset
  function automatic void issue_now(acg_tb_txn txn);
    txn.uid = uid_next++;
    txn.node = NODE;
    txn.t_issue = cycle;
    outstanding++;
    id_users[txn.id]++;
    if (txn.kind == TXN_READ) begin
      ar_queue.push_back(txn);
    end else begin
      aw_queue.push_back(txn);
      w_queue.push_back(txn);
    end
    if (outstanding == 1) last_progress = cycle;
  endfunction

  task automatic wait_idle();
    while (outstanding != 0) @(posedge i_clk);
  endtask

  // requests open now may be cut off by a link fault
  function automatic void mark_may_fail();
    for (int id = 0; id < ID_COUNT; id++) begin
      foreach (reads_open[id][i]) reads_open[id][i].may_fail = 1;
      foreach (writes_open[id][i]) writes_open[id][i].may_fail = 1;
    end
  endfunction

  function automatic int unsigned open_writes();
    int unsigned count;
    count = 0;
    for (int id = 0; id < ID_COUNT; id++) count += writes_open[id].size();
    return count;
  endfunction

  // drop everything that a reset of the node has cancelled
  function automatic void reset_state();
    for (int id = 0; id < ID_COUNT; id++) begin
      foreach (reads_open[id][i]) model.abandon(reads_open[id][i]);
      foreach (writes_open[id][i]) model.abandon(writes_open[id][i]);
      reads_open[id] = {};
      writes_open[id] = {};
      id_users[id] = 0;
    end
    if (outstanding != 0) cover_hit("reset_with_open_requests");
    foreach (aw_queue[i]) model.abandon(aw_queue[i]);
    foreach (atomic_open[id]) atomic_busy.delete(atomic_open[id].addr >> BLOCK_OFS_W);
    foreach (aw_queue[i])
      if (aw_queue[i].kind == TXN_ATOMIC) atomic_busy.delete(aw_queue[i].addr >> BLOCK_OFS_W);
    atomic_open.delete();
    piece_id = -1;
    ar_queue = {};
    aw_queue = {};
    w_queue = {};
    w_beat = 0;
    outstanding = 0;
  endfunction

  // request builders
  function automatic acg_tb_txn make_read(int unsigned id, longint unsigned addr,
                                          int unsigned len, int unsigned size,
                                          int unsigned burst);
    acg_tb_txn txn;
    txn = new();
    txn.kind = TXN_READ;
    txn.id = id;
    txn.addr = addr;
    txn.len = len;
    txn.size = size;
    txn.burst = burst;
    txn.atop = '0;
    return txn;
  endfunction

  function automatic acg_tb_txn make_write(int unsigned id, longint unsigned addr,
                                           int unsigned len, int unsigned size,
                                           int unsigned burst, bit partial);
    acg_tb_txn txn;
    txn = make_read(id, addr, len, size, burst);
    txn.kind = TXN_WRITE;
    for (int beat = 0; beat <= len; beat++) begin
      beat_t data;
      strb_t strobe;
      int unsigned low;
      int unsigned high;
      longint unsigned line;
      for (int word = 0; word < AXI_DATA_W / 32; word++) data[word*32+:32] = $urandom;
      beat_lanes(addr, size, len, burst, beat, low, high, line);
      strobe = '0;
      for (int lane = low; lane <= high; lane++) strobe[lane] = partial ? chance(60) : 1'b1;
      // strobes outside the active lanes must be ignored
      if (partial && chance(30)) begin
        for (int lane = 0; lane < int'(LANE_BYTES); lane++)
          if (lane < int'(low) || lane > int'(high)) strobe[lane] = chance(50);
      end
      txn.wdata.push_back(data);
      txn.wstrb.push_back(strobe);
    end
    return txn;
  endfunction

  // operand in the addressed lanes, swap value in the other half for AtomicCompare
  function automatic acg_tb_txn make_atomic(int unsigned id, longint unsigned addr,
                                            int unsigned size, logic [AXI_ATOP_W-1:0] atop,
                                            logic [127:0] operand, logic [127:0] swap);
    acg_tb_txn txn;
    beat_t data;
    strb_t strobe;
    int unsigned total;
    int unsigned lane;
    txn = make_read(id, addr, 0, size, BURST_INCR);
    txn.kind = TXN_ATOMIC;
    txn.atop = atop;
    total = 1 << size;
    lane = int'(addr % LANE_BYTES);
    for (int word = 0; word < AXI_DATA_W / 32; word++) data[word*32+:32] = $urandom;
    strobe = '0;
    if (atop == ATOP_COMPARE) begin
      int unsigned half;
      int unsigned swap_lane;
      half = total / 2;
      swap_lane = (addr % total == 0) ? lane + half : lane - half;
      for (int unsigned i = 0; i < half; i++) begin
        data[(lane+i)*8+:8] = operand[i*8+:8];
        data[(swap_lane+i)*8+:8] = swap[i*8+:8];
        strobe[lane+i] = 1'b1;
        strobe[swap_lane+i] = 1'b1;
      end
    end else begin
      for (int unsigned i = 0; i < total; i++) begin
        data[(lane+i)*8+:8] = operand[i*8+:8];
        strobe[lane+i] = 1'b1;
      end
    end
    txn.wdata.push_back(data);
    txn.wstrb.push_back(strobe);
    return txn;
  endfunction

  // random burst inside one 4 KB page starting at base
  function automatic void random_burst(longint unsigned base, longint unsigned span,
                                       output longint unsigned addr, output int unsigned len,
                                       output int unsigned size, output int unsigned burst);
    int unsigned pick;
    longint unsigned bytes;
    pick = $urandom % 100;
    size = chance(55) ? 7 : rand_range(0, 6);
    bytes = 64'd1 << size;
    if (short_only != 0) begin
      burst = BURST_INCR;
      len = 0;
      addr = base + (($urandom % span) & ~(bytes - 1));
      return;
    end
    if (pick < 70) begin
      burst = BURST_INCR;
      len = chance(70) ? rand_range(0, 3) : rand_range(0, max_len);
      addr = base + ($urandom % span);
      if (chance(50)) addr = addr & ~(bytes - 1);
      // stay inside the 4 KB page
      while (((addr & 64'hFFF) & ~(bytes - 1)) + (len + 1) * bytes > 4096) begin
        if (len > 0) len = len / 2;
        else addr = addr & ~64'hFFF;
      end
    end else if (pick < 85) begin
      burst = BURST_WRAP;
      len = (1 << rand_range(1, 4)) - 1;
      addr = (base + ($urandom % span)) & ~(bytes - 1);
    end else begin
      burst = BURST_FIXED;
      len = rand_range(0, 15 < max_len ? 15 : max_len);
      addr = (base + ($urandom % span)) & ~(bytes - 1);
    end
  endfunction

  function automatic int unsigned pick_id();
    int unsigned id;
    for (int tries = 0; tries < 64; tries++) begin
      id = $urandom % id_pool;
      if (!atomic_open.exists(id) && !pending_atomic_id(id)) return id;
    end
    return id_pool;
  endfunction

  function automatic bit pending_atomic_id(int unsigned id);
    foreach (aw_queue[i]) if (aw_queue[i].kind == TXN_ATOMIC && aw_queue[i].id == id) return 1;
    return 0;
  endfunction

  // atomic id must not be shared with any outstanding request
  task automatic wait_free_id(output int unsigned id);
    forever begin
      for (int tries = 0; tries < 32; tries++) begin
        id = $urandom % id_pool;
        if (id_users[id] == 0) return;
      end
      @(posedge i_clk);
    end
  endtask

  task automatic random_atomic(longint unsigned base, int unsigned blocks);
    int unsigned id;
    longint unsigned block;
    longint unsigned addr;
    int unsigned size;
    int unsigned kind;
    logic [AXI_ATOP_W-1:0] atop;
    logic [127:0] operand;
    logic [127:0] swap;
    acg_tb_txn txn;
    kind = $urandom % 4;
    case (kind)
      0: begin
        atop = {ATOP_STORE, chance(25), 3'($urandom)};
        size = rand_range(0, 3);
      end
      1: begin
        atop = {ATOP_LOAD, chance(25), 3'($urandom)};
        size = rand_range(0, 3);
      end
      2: begin
        atop = ATOP_SWAP;
        size = rand_range(0, 3);
      end
      default: begin
        atop = ATOP_COMPARE;
        size = rand_range(1, 5);
      end
    endcase
    forever begin
      block = (base >> BLOCK_OFS_W) + ($urandom % blocks);
      if (!atomic_busy.exists(block)) break;
      @(posedge i_clk);
    end
    atomic_busy[block] = 1;
    if (atop == ATOP_COMPARE) begin
      int unsigned half;
      half = (1 << size) / 2;
      addr = (block << BLOCK_OFS_W) + (($urandom % BLOCK_BYTES) & ~(half - 1));
    end else begin
      addr = (block << BLOCK_OFS_W) + (($urandom % BLOCK_BYTES) & ~((1 << size) - 1));
    end
    operand = {$urandom, $urandom, $urandom, $urandom};
    swap = {$urandom, $urandom, $urandom, $urandom};
    // hit the compare value now and then
    if (atop == ATOP_COMPARE && chance(50)) begin
      for (int unsigned i = 0; i < 16; i++) operand[i*8+:8] = expected_now(addr + i);
    end
    wait_free_id(id);
    txn = make_atomic(id, addr, size, atop, operand, swap);
    issue(txn);
  endtask

  // best guess of a byte with nothing in flight, used only to steer compares
  function automatic byte unsigned expected_now(longint unsigned addr);
    byte_q_t allowed;
    allowed = model.candidates(addr, NEVER, NEVER, null);
    if (allowed.size() == 0) return 8'h00;
    return allowed[allowed.size()-1];
  endfunction

  task automatic random_traffic(int unsigned count);
    knobs_use(RANDOM_TRAFFIC_KNOBS);
    for (int unsigned n = 0; n < count; n++) begin
      int unsigned pick;
      int unsigned id;
      longint unsigned addr;
      int unsigned len;
      int unsigned size;
      int unsigned burst;
      acg_tb_txn txn;
      pick = $urandom % (mix_read + mix_write + mix_atomic + mix_miss);
      if (pick < mix_read + mix_write) begin
        random_burst(remote_base, remote_span, addr, len, size, burst);
      end else if (pick < mix_read + mix_write + mix_atomic) begin
        random_atomic(atomic_base, atomic_blocks);
        continue;
      end else begin
        random_burst(miss_base, 64'h1_0000, addr, len, size, burst);
      end
      id = pick_id();
      if (id >= id_pool) begin
        n--;
        @(posedge i_clk);
        continue;
      end
      if (pick < mix_read || (pick >= mix_read + mix_write + mix_atomic && chance(50)))
        txn = make_read(id, addr, len, size, burst);
      else txn = make_write(id, addr, len, size, burst, chance(50));
      issue(txn);
    end
  endtask

  // handshake rules, each channel against its own value one cycle earlier
  localparam int AR_BITS = ID_W + ADDR_W + AXI_LEN_W + AXI_SIZE_W + AXI_BURST_W;
  localparam int W_BITS = AXI_DATA_W + AXI_STRB_W + 1;
  localparam int R_BITS = ID_W + AXI_DATA_W + AXI_RESP_W + 1;

  wire [AR_BITS-1:0] ar_bits = {o_arid, o_araddr, o_arlen, o_arsize, o_arburst};
  wire [AR_BITS+AXI_ATOP_W-1:0] aw_bits = {
    o_awid, o_awaddr, o_awlen, o_awsize, o_awburst, o_awatop
  };
  wire [W_BITS-1:0] w_bits = {o_wdata, o_wstrb, o_wlast};
  wire [R_BITS-1:0] r_bits = {i_rid, i_rdata, i_rresp, i_rlast};
  wire [ID_W+AXI_RESP_W-1:0] b_bits = {i_bid, i_bresp};

  logic ar_wait_q;
  logic aw_wait_q;
  logic w_wait_q;
  logic r_wait_q;
  logic b_wait_q;
  logic [AR_BITS-1:0] ar_bits_q;
  logic [AR_BITS+AXI_ATOP_W-1:0] aw_bits_q;
  logic [W_BITS-1:0] w_bits_q;
  logic [R_BITS-1:0] r_bits_q;
  logic [ID_W+AXI_RESP_W-1:0] b_bits_q;

  always @(posedge i_clk) begin
    ar_wait_q <= o_arvalid && !i_arready;
    aw_wait_q <= o_awvalid && !i_awready;
    w_wait_q  <= o_wvalid && !i_wready;
    r_wait_q  <= i_rvalid && !o_rready;
    b_wait_q  <= i_bvalid && !o_bready;
    ar_bits_q <= ar_bits;
    aw_bits_q <= aw_bits;
    w_bits_q  <= w_bits;
    r_bits_q  <= r_bits;
    b_bits_q  <= b_bits;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_wait_q |-> o_arvalid && ar_bits == ar_bits_q);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_wait_q |-> o_awvalid && aw_bits == aw_bits_q);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_wait_q |-> o_wvalid && w_bits == w_bits_q);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_wait_q |-> i_rvalid && r_bits == r_bits_q)
  else tb_fault($sformatf("r_unstable_%0d", NODE),
                $sformatf("node %0d: R beat dropped or changed before RREADY", NODE));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_wait_q |-> i_bvalid && b_bits == b_bits_q)
  else tb_fault($sformatf("b_unstable_%0d", NODE),
                $sformatf("node %0d: B dropped or changed before BREADY", NODE));

endmodule
