  localparam longint unsigned HAZARD_OFFSET = 64'h30_0000;
  localparam longint unsigned ERROR_OFFSET = 64'h38_0000;
  localparam logic [AXI_ATOP_W-1:0] ATOP_LOAD_ADD = {ATOP_LOAD, 1'b0, AOP_ADD};

  // random traffic to close a test, from node A alone when node B has no subordinate port
  task automatic traffic_after(int unsigned count);
`ifdef ACG_TB_COMPLETER_B
    g_node[0].u_mgr.random_traffic(count);
`else
    traffic_both(count);
`endif
  endtask

  // node B's local memory has taken the AW of the request that the next one must wait for
  task automatic wait_write_issued(string what);
    longint unsigned start;
    start = cycle;
    while (g_node[1].u_mem.write_jobs.size() == 0) begin
      @(posedge clk);
      if (cycle - start > 5000) begin
        tb_error($sformatf("%s: no write reached node B's memory", what));
        return;
      end
    end
  endtask

  // request headers on a block that node B has received since a cycle
  function automatic int unsigned block_requests_at_b(longint unsigned block,
                                                      longint unsigned after);
    int unsigned count;
    count = 0;
    foreach (hdr_events[k])
      if (hdr_events[k].monitor == 3 && hdr_events[k].opcode < OP_READ_RESP &&
          hdr_events[k].cycle >= after && (64'(hdr_events[k].addr) >> 8) == (block >> 8))
        count++;
    return count;
  endfunction

  // Nothing may be read from the block while its earlier write waits for WREADY. The later
  // request must have reached node B by then, or the wait would prove nothing.
  task automatic release_writes(int unsigned reads_before, longint unsigned block,
                                longint unsigned sent, string what);
    repeat (plusarg_int("hold", 800)) @(posedge clk);
    tb_check(g_node[1].u_mem.reads_seen == reads_before,
             $sformatf("%s: %0d reads issued to local memory while the write was open", what,
                       g_node[1].u_mem.reads_seen - reads_before));
    tb_check(block_requests_at_b(block, sent) == 1,
             $sformatf("%s: %0d later requests had reached node B when the write was released",
                       what, block_requests_at_b(block, sent)));
    g_node[1].u_mem.hold_wready = 0;
    wait_idle(0, 20000);
  endtask

  function automatic logic [63:0] peek_b(longint unsigned addr);
    logic [63:0] value;
    for (int i = 0; i < 8; i++) value[i*8+:8] = memories[1].peek(addr + i);
    return value;
  endfunction

  // requests of one source to one block, each sent while the earlier one is still open at
  // node B's local memory
  task automatic test_hazard_same_block();
    int unsigned rounds;
    rounds = plusarg_int("rounds", 8);
    hdr_events = {};
    record_headers = 1;
    for (int unsigned round = 0; round < rounds; round++) begin
      longint unsigned block;
      longint unsigned operand_at;
      acg_tb_txn write;
      acg_tb_txn read;
      acg_tb_txn atomic;
      logic [63:0] operand;
      logic [63:0] old;
      logic [63:0] result;
      int unsigned reads_before;
      int unsigned latency_min;
      int unsigned latency_max;
      longint unsigned sent;
      string what;
      block = REMOTE_BASE[1] + HAZARD_OFFSET + 64'h100 * round;
      operand_at = block + 8 * ($urandom % 32);
      operand = {$urandom, $urandom};
      what = $sformatf("hazard round %0d", round);
      case (round % 4)
        0: begin
          // write then read
          g_node[1].u_mem.hold_wready = 1;
          write = g_node[0].u_mgr.make_write(1, block, 1, 7, BURST_INCR, 0);
          issue(0, write);
          wait_write_issued(what);
          reads_before = g_node[1].u_mem.reads_seen;
          read = g_node[0].u_mgr.make_read(2, block, 1, 7, BURST_INCR);
          sent = cycle;
          issue(0, read);
          release_writes(reads_before, block, sent, what);
          for (int beat = 0; beat < 2; beat++)
            tb_check(read.rdata.size() == 2 && read.rdata[beat] == write.wdata[beat],
                     $sformatf("%s: read beat %0d does not return the earlier write", what,
                               beat));
        end
        1: begin
          // atomic then read
          old = peek_b(operand_at);
          result = 64'(atomic_result(ATOP_LOAD_ADD, 8, 128'(old), 128'(operand), '0));
          g_node[1].u_mem.hold_wready = 1;
          atomic = g_node[0].u_mgr.make_atomic(40, operand_at, 3, ATOP_LOAD_ADD, 128'(operand),
                                               '0);
          issue(0, atomic);
          wait_write_issued(what);
          reads_before = g_node[1].u_mem.reads_seen;
          read = g_node[0].u_mgr.make_read(2, block, 1, 7, BURST_INCR);
          sent = cycle;
          issue(0, read);
          release_writes(reads_before, block, sent, what);
          tb_check(peek_b(operand_at) == result,
                   $sformatf("%s: memory %h after the atomic, expected %h", what,
                             peek_b(operand_at), result));
          tb_check(read.rdata.size() == 2 &&
                   read.rdata[(operand_at % 256) / 128][(operand_at % 128)*8+:64] == result,
                   $sformatf("%s: read does not return the atomic's result %h", what, result));
        end
        2: begin
          // write then atomic
          g_node[1].u_mem.hold_wready = 1;
          write = g_node[0].u_mgr.make_write(1, block, 1, 7, BURST_INCR, 0);
          issue(0, write);
          wait_write_issued(what);
          reads_before = g_node[1].u_mem.reads_seen;
          atomic = g_node[0].u_mgr.make_atomic(41, operand_at, 3, ATOP_LOAD_ADD, 128'(operand),
                                               '0);
          sent = cycle;
          issue(0, atomic);
          release_writes(reads_before, block, sent, what);
          old = write.wdata[(operand_at % 256) / 128][(operand_at % 128)*8+:64];
          result = 64'(atomic_result(ATOP_LOAD_ADD, 8, 128'(old), 128'(operand), '0));
          tb_check(atomic.rdata.size() == 1 &&
                   atomic.rdata[0][(operand_at % 128)*8+:64] == old,
                   $sformatf("%s: atomic did not see the earlier write %h", what, old));
          tb_check(peek_b(operand_at) == result,
                   $sformatf("%s: memory %h after the atomic, expected %h", what,
                             peek_b(operand_at), result));
        end
        default: begin
          // atomic then write, with a slow exclusive read so that the write arrives meanwhile
          old = peek_b(operand_at);
          latency_min = g_node[1].u_mem.latency_min;
          latency_max = g_node[1].u_mem.latency_max;
          g_node[1].u_mem.latency_min = 400;
          g_node[1].u_mem.latency_max = 400;
          reads_before = g_node[1].u_mem.reads_seen;
          atomic = g_node[0].u_mgr.make_atomic(42, operand_at, 3, ATOP_SWAP, 128'(operand), '0);
          issue(0, atomic);
          while (g_node[1].u_mem.reads_seen == reads_before) @(posedge clk);
          write = g_node[0].u_mgr.make_write(1, block, 1, 7, BURST_INCR, 0);
          issue(0, write);
          wait_idle(0, 20000);
          g_node[1].u_mem.latency_min = latency_min;
          g_node[1].u_mem.latency_max = latency_max;
          tb_check(atomic.rdata.size() == 1 &&
                   atomic.rdata[0][(operand_at % 128)*8+:64] == old,
                   $sformatf("%s: atomic returned %h, expected %h", what,
                             atomic.rdata.size() == 1 ?
                             atomic.rdata[0][(operand_at % 128)*8+:64] : 64'd0, old));
          for (int i = 0; i < 256; i++)
            tb_check(memories[1].peek(block + i) == write.wdata[i/128][(i%128)*8+:8],
                     $sformatf("%s: byte %0d of the block is not the later write's", what, i));
        end
      endcase
      $display("[%0d] %s done", cycle, what);
    end
    record_headers = 0;
  endtask

  // node B's local memory answers one block with SLVERR and the next with DECERR
  task automatic test_memory_errors();
    longint unsigned base;
    logic [AXI_RESP_W-1:0] status[4];
    acg_tb_txn reads[$];
    acg_tb_txn writes[$];
    acg_tb_txn txn;
    acg_tb_txn load;
    acg_tb_txn store;
    logic [63:0] original;
    int unsigned order[8];
    base = REMOTE_BASE[1] + ERROR_OFFSET;
    order = '{1, 0, 0, 2, 3, 1, 2, 3};
    status = '{RESP_OKAY, RESP_SLVERR, RESP_DECERR, RESP_OKAY};
    for (int block = 0; block < 4; block++) begin
      memory_error_t range;
      if (status[block] == RESP_OKAY) continue;
      range.low = base + 64'h100 * block;
      range.high = range.low + 64'hFF;
      range.resp = status[block];
      model.memory_errors[1].push_back(range);
    end
    // a status passed on from local memory is reported nowhere, so both logs start empty here
    for (int node = 0; node < 2; node++) memory_errors_unreported(node, "before the errors");

    // reads of each block, then one burst over all four
    for (int block = 0; block < 4; block++) begin
      txn = g_node[0].u_mgr.make_read(block, base + 64'h100 * block, 1, 7, BURST_INCR);
      reads.push_back(txn);
      issue(0, txn);
    end
    txn = g_node[0].u_mgr.make_read(4, base, 7, 7, BURST_INCR);
    reads.push_back(txn);
    issue(0, txn);
    wait_idle(0, 20000);
    foreach (reads[i]) begin
      tb_check(reads[i].rresp.size() == reads[i].len + 1, $sformatf("%s: beats missing",
                                                                   reads[i].describe()));
      for (int beat = 0; beat < reads[i].rresp.size(); beat++) begin
        int unsigned block;
        block = int'((beat_addr(reads[i].addr, 7, reads[i].len, BURST_INCR, beat) - base) >> 8);
        tb_check(reads[i].rresp[beat] == status[block],
                 $sformatf("%s beat %0d: RRESP %0d, block %0d answers %0d", reads[i].describe(),
                           beat, reads[i].rresp[beat], block, status[block]));
        if (status[block] != RESP_OKAY)
          tb_check(reads[i].rdata[beat] == '0,
                   $sformatf("%s beat %0d: error beat with data", reads[i].describe(), beat));
      end
    end

    // a burst over all four blocks, one over the first two and one on the last
    writes.push_back(g_node[0].u_mgr.make_write(5, base, 7, 7, BURST_INCR, 0));
    writes.push_back(g_node[0].u_mgr.make_write(6, base, 3, 7, BURST_INCR, 1));
    writes.push_back(g_node[0].u_mgr.make_write(7, base + 64'h300, 1, 7, BURST_INCR, 0));
    foreach (writes[i]) issue(0, writes[i]);
    wait_idle(0, 20000);
    tb_check(writes[0].bresp == RESP_DECERR,
             $sformatf("write over all blocks: BRESP %0d, expected DECERR", writes[0].bresp));
    tb_check(writes[1].bresp == RESP_SLVERR,
             $sformatf("write over the first two blocks: BRESP %0d, expected SLVERR",
                       writes[1].bresp));
    tb_check(writes[2].bresp == RESP_OKAY,
             $sformatf("write of the last block: BRESP %0d, expected OKAY", writes[2].bresp));

    // atomics on the failing blocks
    original = peek_b(base + 64'h110);
    load = g_node[0].u_mgr.make_atomic(40, base + 64'h110, 3, ATOP_LOAD_ADD, 128'h1234, '0);
    store = g_node[0].u_mgr.make_atomic(41, base + 64'h220, 2, {ATOP_STORE, 1'b0, AOP_SET},
                                        128'hFF, '0);
    issue(0, load);
    issue(0, store);
    wait_idle(0, 20000);
    tb_check(load.bresp == RESP_SLVERR && load.rresp.size() == 1 && load.rresp[0] == RESP_SLVERR,
             $sformatf("AtomicLoad on the SLVERR block: BRESP %0d RRESP %p", load.bresp,
                       load.rresp));
    tb_check(load.rdata.size() == 1 && load.rdata[0] == '0, "AtomicLoad error beat with data");
    tb_check(peek_b(base + 64'h110) == original, "AtomicLoad on the SLVERR block changed memory");
    tb_check(store.bresp == RESP_DECERR,
             $sformatf("AtomicStore on the DECERR block: BRESP %0d", store.bresp));

    // the blocks that answer OKAY keep their writes, and reads of them still work
    txn = g_node[0].u_mgr.make_read(8, base, 7, 7, BURST_INCR);
    issue(0, txn);
    wait_idle(0, 20000);
    tb_check(txn.rdata.size() == 8,
             $sformatf("read-back of the working blocks: %0d of 8 R beats", txn.rdata.size()));
    for (int beat = 0; beat < 2 && txn.rdata.size() == 8; beat++) begin
      logic [127:0] got;
      tb_check(txn.rresp[beat] == RESP_OKAY && txn.rresp[beat+6] == RESP_OKAY,
               "read-back of the working blocks not OKAY");
      for (int lane = 0; lane < int'(LANE_BYTES); lane++) begin
        if (writes[1].wstrb[beat][lane])
          tb_check(txn.rdata[beat][lane*8+:8] == writes[1].wdata[beat][lane*8+:8],
                   $sformatf("read-back beat %0d lane %0d misses the second write", beat, lane));
        tb_check(txn.rdata[beat+6][lane*8+:8] == writes[2].wdata[beat][lane*8+:8],
                 $sformatf("read-back beat %0d lane %0d misses the third write", beat + 6, lane));
      end
    end

    // one read ID and one write ID, with error and OKAY answers in both orders
    reads = {};
    writes = {};
    foreach (order[i]) begin
      txn = g_node[0].u_mgr.make_read(9, base + 64'h100 * order[i], 1, 7, BURST_INCR);
      reads.push_back(txn);
      issue(0, txn);
      txn = g_node[0].u_mgr.make_write(10, base + 64'h100 * order[i], 1, 7, BURST_INCR, 0);
      writes.push_back(txn);
      issue(0, txn);
    end
    wait_idle(0, 20000);
    foreach (order[i]) begin
      tb_check(reads[i].rresp.size() == 2 && reads[i].rresp[0] == status[order[i]] &&
               reads[i].rresp[1] == status[order[i]],
               $sformatf("read %0d of one ID: RRESP %p, block %0d answers %0d", i, reads[i].rresp,
                         order[i], status[order[i]]));
      tb_check(writes[i].bresp == status[order[i]],
               $sformatf("write %0d of one ID: BRESP %0d, block %0d answers %0d", i,
                         writes[i].bresp, order[i], status[order[i]]));
    end
    for (int node = 0; node < 2; node++) memory_errors_unreported(node, "memory_errors");
    traffic_after(plusarg_int("traffic", 100));
    model.memory_errors[1] = {};
  endtask

  // no DECERR or SLVERR log entry and no interrupt bit for a status that local memory gave
  task automatic memory_errors_unreported(int node, string what);
    log_must_be_empty(node, ERR_DECERR, what);
    log_must_be_empty(node, ERR_SLVERR, what);
    irq_must_be_clear(node, IRQ_DECERR, what);
    irq_must_be_clear(node, IRQ_SLVERR, what);
  endtask

  // a request limit of zero holds every request to node B, and nothing else
  task automatic test_dst_limit_zero();
    acg_tb_txn read;
    acg_tb_txn miss;
    int unsigned sent;
    apb_write(0, REG_DST_LIMIT + 12'(4 * node_ids[1]), {8'd0, 8'd128, 6'd0, 10'd0});
    hdr_events = {};
    record_headers = 1;
    read = g_node[0].u_mgr.make_read(1, REMOTE_BASE[1] + 64'h100, 1, 7, BURST_INCR);
    issue(0, read);
    repeat (20) @(posedge clk);
    miss = g_node[0].u_mgr.make_write(2, MISS_BASE, 0, 7, BURST_INCR, 0);
    issue(0, miss);
    repeat (plusarg_int("hold", 3000)) @(posedge clk);
    record_headers = 0;
    sent = requests_sent(NODE_A);
    tb_check(sent == 0, $sformatf("dst_limit_zero: %0d requests sent at a limit of zero", sent));
    tb_check(read.rresp.size() == 0, "dst_limit_zero: read answered at a limit of zero");
    tb_check(miss.got_b && miss.bresp == RESP_DECERR,
             "dst_limit_zero: a window miss on the AW channel waited behind the held read");

    // raising the limit lets the read go
    apb_write(0, REG_DST_LIMIT + 12'(4 * node_ids[1]), {8'd0, 8'd128, 6'd0, 10'd256});
    wait_idle(0, 20000);
    tb_check(read.rresp.size() == 2 && read.rresp[0] == RESP_OKAY && read.rresp[1] == RESP_OKAY,
             "dst_limit_zero: read not answered OKAY once the limit was raised");
    traffic_after(plusarg_int("traffic", 100));
  endtask

  `ACG_TB_TEST(test_name == "dst_limit_zero", {"hold traffic ", RANDOM_TRAFFIC_KNOBS},
               test_dst_limit_zero();)
  `ACG_TB_TEST(test_name == "hazard_same_block", "rounds hold",
               test_hazard_same_block();)
  `ACG_TB_TEST(test_name == "memory_errors", {"traffic ", RANDOM_TRAFFIC_KNOBS},
               test_memory_errors();)
