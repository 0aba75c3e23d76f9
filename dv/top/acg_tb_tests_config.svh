  `define ACG_TB_ON_NODE(NODE, STMT) \
    if ((NODE) == 0) g_node[0].STMT; \
    else g_node[1].STMT;
  `define ACG_TB_NODE_VALUE(NODE, EXPR) ((NODE) == 0 ? g_node[0].EXPR : g_node[1].EXPR)

  localparam logic [31:0] ADMIT_LIMIT_RESET = 32'd128;
  localparam logic [31:0] DST_LIMIT_RESET = {8'd0, 8'd128, 6'd0, 10'd256};
  localparam longint unsigned COMPARE_OFFSET = 64'h50_0000;
  localparam longint unsigned STAND_IN_OFFSET = 64'h60_0000;
  localparam int unsigned STAND_IN_SOURCE = 17;
  // REPLAY_TIMEOUT at reset, and a margin for the cycles in which a flit is taken
  localparam int unsigned QUIET_CYCLES = 1024;
  localparam int unsigned QUIET_SLACK = 64;

  // a transaction header field at the bit positions of the interface specification
  function automatic int unsigned header_field(logic [SLOT_W-1:0] header, int unsigned lsb,
                                               int unsigned width);
    return int'((header >> lsb) & ((128'd1 << width) - 1));
  endfunction

  task automatic config_test_end();
`ifdef ACG_TB_COMPLETER_B
    completer_test_end();
`endif
  endtask

  // AtomicCompare at the upper half of its window, sent as AXI5 wants it (WRAP, one beat)
  task automatic compare_upper_case(int unsigned size, longint unsigned addr, bit hit,
                                    output acg_tb_txn txn);
    int unsigned total;
    int unsigned half;
    int unsigned lane;
    int unsigned requests;
    longint unsigned window;
    logic [127:0] mask;
    logic [127:0] compare;
    logic [127:0] swap;
    logic [127:0] original;
    logic [127:0] other_original;
    logic [127:0] old;
    logic [127:0] final_value;
    logic [127:0] other_final;
    total = 1 << size;
    half = total / 2;
    window = addr - half;
    mask = half >= 16 ? '1 : (128'd1 << (8 * half)) - 1;
    original = '0;
    other_original = '0;
    for (int unsigned i = 0; i < half; i++) begin
      original[i*8+:8] = memories[1].peek(addr + i);
      other_original[i*8+:8] = memories[1].peek(window + i);
    end
    compare = hit ? original : ~original & mask;
    swap = {$urandom, $urandom, $urandom, $urandom} & mask;
    hdr_events = {};
    txn = g_node[0].u_mgr.make_atomic(24 + size, addr, size, ATOP_COMPARE, compare, swap);
    txn.burst = BURST_WRAP;
    issue(0, txn);
    wait_idle(0, 20000);
    $display("[%0d] compare_upper: %0d-byte compare at %h, compare value %s, BRESP %0d, %0d R beats",
             cycle, total, addr, hit ? "equal" : "differs", txn.bresp, txn.rresp.size());

    // B and one R beat, OKAY, with the original value of the addressed half
    tb_check(txn.got_b && txn.bresp == RESP_OKAY,
             $sformatf("compare_upper: %s answered BRESP %0d, expected OKAY", txn.describe(),
                       txn.bresp));
    tb_check(txn.rresp.size() == 1 && txn.rresp[0] == RESP_OKAY,
             $sformatf("compare_upper: %s answered %0d R beats, expected one with OKAY",
                       txn.describe(), txn.rresp.size()));
    if (txn.rdata.size() != 0) begin
      lane = int'(addr % LANE_BYTES);
      old = '0;
      for (int unsigned i = 0; i < half; i++) old[i*8+:8] = txn.rdata[0][(lane+i)*8+:8];
      tb_check(old == original,
               $sformatf("compare_upper: %s returned %h, the addressed half held %h",
                         txn.describe(), old, original));
    end

    // executed at node B: the addressed half swapped on a match, the other half untouched
    final_value = '0;
    other_final = '0;
    for (int unsigned i = 0; i < half; i++) begin
      final_value[i*8+:8] = memories[1].peek(addr + i);
      other_final[i*8+:8] = memories[1].peek(window + i);
    end
    tb_check(final_value == (hit ? swap : original),
             $sformatf("compare_upper: %s left %h in the addressed half, expected %h",
                       txn.describe(), final_value, hit ? swap : original));
    tb_check(other_final == other_original,
             $sformatf("compare_upper: %s changed the other half from %h to %h", txn.describe(),
                       other_original, other_final));

    // one AtomicCompare request on the link with the chunks of its window
    requests = requests_sent(NODE_A);
    foreach (hdr_events[k]) begin
      logic [SLOT_W-1:0] header;
      if (hdr_events[k].monitor != 0 || hdr_events[k].opcode >= OP_READ_RESP) continue;
      header = hdr_events[k].header;
      tb_check(hdr_events[k].opcode == OP_ATOMIC_COMPARE && hdr_events[k].addr == ADDR_W'(addr),
               $sformatf("compare_upper: request opcode %h address %h, expected %h at %h",
                         hdr_events[k].opcode, hdr_events[k].addr, OP_ATOMIC_COMPARE, addr));
      tb_check(header_field(header, 85, 4) == (window % BLOCK_BYTES) / 16 &&
               header_field(header, 89, 4) == (window % BLOCK_BYTES + total - 1) / 16 &&
               header_field(header, 93, 1) == 1,
               $sformatf("compare_upper: request chunks %0d to %0d, data %0d, for the window at %h",
                         header_field(header, 85, 4), header_field(header, 89, 4),
                         header_field(header, 93, 1), window));
      tb_check(header_field(header, 95, 3) == size && header_field(header, 98, 6) == ATOP_COMPARE,
               $sformatf("compare_upper: request size %0d atop %h, expected %0d %h",
                         header_field(header, 95, 3), header_field(header, 98, 6), size,
                         ATOP_COMPARE));
    end
    tb_check(requests == 1, $sformatf("compare_upper: %0d requests sent for %s, expected one",
                                      requests, txn.describe()));
  endtask

  task automatic test_compare_upper();
    int unsigned rounds;
    int unsigned requests;
    longint unsigned blocks[$];
    acg_tb_txn txn;
    acg_tb_txn first_lower;
    rounds = plusarg_int("rounds", 4);
    record_headers = 1;

    // the reported case first: compare value at window offset 0x208, swap value at 0x200
    compare_upper_case(4, REMOTE_BASE[1] + 64'h208, 1, txn);
    blocks.push_back(REMOTE_BASE[1] + 64'h200);
    log_must_be_empty(0, ERR_AXI_PROTOCOL, "compare_upper at 0x208");
    for (int unsigned size = 1; size <= 5; size++) begin
      for (int unsigned round = 0; round < rounds; round++) begin
        longint unsigned block;
        longint unsigned window;
        int unsigned total;
        total = 1 << size;
        block = REMOTE_BASE[1] + COMPARE_OFFSET + 64'h100 * (rounds * size + round);
        window = block + (($urandom % BLOCK_BYTES) & ~(total - 1));
        compare_upper_case(size, window + total / 2, round % 2 == 0, txn);
        blocks.push_back(block);
      end
    end
    irq_must_be_clear(0, IRQ_AXI_PROTOCOL, "compare_upper");
    log_must_be_empty(0, ERR_AXI_PROTOCOL, "compare_upper");

    // a WRAP compare addressed to the lower half breaks the AXI5 rule, which wants INCR there
    hdr_events = {};
    for (int unsigned size = 1; size <= 5; size++) begin
      longint unsigned addr;
      addr = REMOTE_BASE[1] + COMPARE_OFFSET + 64'h8000 + 64'h100 * size + 64'h40;
      txn = g_node[0].u_mgr.make_atomic(40 + size, addr, size, ATOP_COMPARE, 128'h1, 128'h2);
      txn.burst = BURST_WRAP;
      if (size == 1) first_lower = txn;
      issue(0, txn);
      wait_idle(0, 20000);
      tb_check(txn.got_b && txn.bresp == RESP_SLVERR,
               $sformatf("compare_upper: %s at the lower half answered BRESP %0d, expected SLVERR",
                         txn.describe(), txn.bresp));
    end
    quiet(50);
    requests = requests_sent(NODE_A);
    tb_check(requests == 0,
             $sformatf("compare_upper: %0d requests sent for WRAP compares at the lower half",
                       requests));
    check_log(0, ERR_AXI_PROTOCOL, 5, 0, CAUSE_AXI_ATOMIC, AXI_RECORD_MASK,
              axi_record(first_lower), "compare_upper lower half");
    check_irq_source(0, IRQ_AXI_PROTOCOL, "compare_upper lower half");
    record_headers = 0;

    // every block read back through the link
    foreach (blocks[i]) begin
      txn = g_node[0].u_mgr.make_read(i % 16, blocks[i], 1, 7, BURST_INCR);
      issue(0, txn);
    end
    wait_idle(0, 20000);
  endtask

  // Both nodes start again, node B with one grant written before its link is enabled. A value
  // above the register's range stores the top of the range, which is the pool's size and the
  // reset value, and that is what node B's init flits must carry.
  task automatic relink_with_grant(int pool, logic [31:0] value);
    logic [31:0] unused;
    logic [31:0] readback;
    logic [31:0] held;
    bit refused;
    bit error;
    held = value > GRANT_RESET[pool] ? GRANT_RESET[pool] : value;
    hold_reset(1, 1, 16);
    g_node[0].u_mgr.reset_state();
    g_node[1].u_mgr.reset_state();
    apb_access(1, 1'b1, REG_GRANT[pool], value, unused, refused);
    apb_access(1, 1'b0, REG_GRANT[pool], '0, readback, error);
    $display("[%0d] node B GRANT pool %0d written %0d, PSLVERR %0d, reads %0d", cycle, pool, value,
             refused, readback);
    tb_check(!refused && !error && readback == held,
             $sformatf("node B GRANT pool %0d written %0d with the link disabled: PSLVERR %0d, reads %0d, expected %0d",
                       pool, value, refused, readback, held));
    bring_up();
    tb_check(g_node[1].u_mon_tx.grant_known && g_node[1].u_mon_tx.grant[pool] == CREDIT_W'(held),
             $sformatf("node B advertised %0d for GRANT pool %0d, expected %0d",
                       g_node[1].u_mon_tx.grant[pool], pool, held));
    $display("FIGURE grant node B advertised to node A req_hdr %0d req_data %0d rsp_hdr %0d rsp_data %0d, kept back for the second source %0d",
             g_node[0].u_mon_rx.grant[CR_REQ_HDR] + g_node[0].u_chan.grant_kept[CR_REQ_HDR],
             g_node[0].u_mon_rx.grant[CR_REQ_DATA], g_node[0].u_mon_rx.grant[CR_RSP_HDR],
             g_node[0].u_mon_rx.grant[CR_RSP_DATA], g_node[0].u_chan.grant_kept[CR_REQ_HDR]);
  endtask

  // a 256-byte read of the second source, into node B's error range, so that its response
  // is one header slot
  function automatic void queue_stand_in_read(int unsigned index);
    injection_t item;
    logic [SLOT_W-1:0] header;
    header = '0;
    header[0] = VC_REQ;
    header[4:1] = OP_READ;
    header[10:5] = 6'(STAND_IN_SOURCE);
    header[16:11] = 6'(node_ids[1]);
    header[25:17] = 9'(index);
    header[76:29] = 48'(REMOTE_BASE[1] + STAND_IN_OFFSET + 64'h100 * index);
    header[84:77] = 8'd255;
    header[92:89] = 4'd15;
    item.header = header;
    item.chunks = 0;
    foreach (item.data[k]) item.data[k] = '0;
    g_node[1].u_chan.inject_queue.push_back(item);
  endfunction

  // node B's header grant above its 512 entries, shared by node A and a second source that
  // the channel stands in for; both wait at an admission limit of zero
  task automatic test_grant_headers();
    int unsigned kept;
    int unsigned own_reads;
    int unsigned carriers;
    int unsigned memory_reads;
    int unsigned accepted;
    int unsigned sent;
    int unsigned room;
    int unsigned tag_uses[NUM_TAGS];
    longint unsigned start;
    memory_error_t range;
    acg_tb_txn own[$];
    own_reads = plusarg_int("reads", 256);
    g_node[0].u_chan.grant_share[CR_REQ_HDR] = plusarg_int("share", 444);
    relink_with_grant(CR_REQ_HDR, plusarg_int("grant", 1000));
    kept = g_node[0].u_chan.grant_kept[CR_REQ_HDR];
    tb_check(kept != 0 && kept < NUM_TAGS,
             $sformatf("grant_headers: %0d header credits kept for the second source", kept));

    // the second source reads where node B's memory answers SLVERR, and the channel takes its
    // responses out of node B's flits and returns their credits
    range.low = REMOTE_BASE[1] + STAND_IN_OFFSET;
    range.high = range.low + 64'h100 * NUM_TAGS - 1;
    range.resp = RESP_SLVERR;
    model.memory_errors[1].push_back(range);
    g_node[1].u_mon_rx.src_id = -1;
    g_node[1].u_mon_tx.dst_id = -1;
    g_node[0].u_chan.remove_dst = STAND_IN_SOURCE;
    apb_write(1, REG_ADMIT_LIMIT + 12'(4 * STAND_IN_SOURCE), 0);
    memory_reads = g_node[1].u_mem.reads_seen;
    accepted = g_node[0].u_mgr.accepted_count;
    for (int unsigned i = 0; i < kept; i++) queue_stand_in_read(i);

    // node A's own reads, answered at once, carry the second source's requests
    start = cycle;
    carriers = 0;
    while (g_node[1].u_chan.inject_queue.size() != 0 && cycle - start < 100000) begin
      acg_tb_txn txn;
      single_read(0, carriers % 16, REMOTE_BASE[1] + 64'h100 * (carriers % 256), 0, txn);
      carriers++;
      quiet(24);
    end
    wait_idle(0, 40000);
    tb_check(g_node[1].u_chan.inject_queue.size() == 0,
             $sformatf("grant_headers: %0d requests of the second source never sent",
                       g_node[1].u_chan.inject_queue.size()));
    $display("[%0d] grant_headers: %0d requests of source %0d wait at node B, carried by %0d reads of node A",
             cycle, g_node[1].u_chan.injected_count, STAND_IN_SOURCE, carriers);
    quiet(500);

    // node A's source held too, and node A reads up to its own limits
    apb_write(1, REG_ADMIT_LIMIT + 12'(4 * node_ids[0]), 0);
    hdr_events = {};
    record_headers = 1;
    for (int unsigned i = 0; i < own_reads; i++) begin
      acg_tb_txn txn;
      single_read(0, i % 16, REMOTE_BASE[1] + 64'h1_0000 + 64'h100 * i, 0, txn);
      own.push_back(txn);
    end
    quiet(plusarg_int("hold", 3000));
    record_headers = 0;
    $display("[%0d] grant_headers: node A has %0d reads open, both sources held", cycle,
             outstanding_of(0));

    // with nothing issued at node B, node A sends what is left of the stored grant
    sent = 0;
    foreach (hdr_events[k])
      if (hdr_events[k].monitor == 0 && hdr_events[k].opcode == SPEC_OP_READ) sent++;
    room = GRANT_RESET[CR_REQ_HDR] - kept;
    $display("FIGURE grant_headers reads of node A sent while both sources were held %0d, room %0d",
             sent, room);
    tb_check(sent == (own_reads < room ? own_reads : room),
             $sformatf("grant_headers: node A sent %0d of %0d reads while both sources were held, header credits left %0d",
                       sent, own_reads, room));

    // both sources released
    apb_write(1, REG_ADMIT_LIMIT + 12'(4 * node_ids[0]), ADMIT_LIMIT_RESET);
    apb_write(1, REG_ADMIT_LIMIT + 12'(4 * STAND_IN_SOURCE), ADMIT_LIMIT_RESET);
    wait_idle(0, 60000);
    start = cycle;
    while (g_node[0].u_chan.removed_count < kept && cycle - start < 40000) @(posedge clk);
    quiet(500);

    // every read of both sources answered once, and node B's memory read for each exactly once
    foreach (own[i])
      tb_check(own[i].t_done != NEVER,
               $sformatf("grant_headers: %s never answered", own[i].describe()));
    foreach (tag_uses[t]) tag_uses[t] = 0;
    foreach (g_node[0].u_chan.removed_headers[i]) begin
      logic [SLOT_W-1:0] header;
      header = g_node[0].u_chan.removed_headers[i];
      tb_check(header_field(header, 1, 4) == OP_READ_RESP &&
               header_field(header, 104, 2) == RESP_SLVERR &&
               header_field(header, 5, 6) == node_ids[1] && header_field(header, 17, 9) < kept,
               $sformatf("grant_headers: response %h to source %0d", header, STAND_IN_SOURCE));
      tag_uses[header_field(header, 17, 9)]++;
    end
    foreach (tag_uses[t])
      tb_check(t >= kept || tag_uses[t] == 1,
               $sformatf("grant_headers: request %0d of the second source answered %0d times", t,
                         tag_uses[t]));
    tb_check(g_node[0].u_chan.removed_count == kept && g_node[0].u_chan.removed_with_data == 0,
             $sformatf("grant_headers: %0d responses to the second source, %0d with data, expected %0d",
                       g_node[0].u_chan.removed_count, g_node[0].u_chan.removed_with_data, kept));
    $display("FIGURE grant_headers node B memory reads %0d: node A %0d, second source %0d",
             g_node[1].u_mem.reads_seen - memory_reads,
             g_node[0].u_mgr.accepted_count - accepted, kept);
    tb_check(g_node[1].u_mem.reads_seen - memory_reads ==
                 g_node[0].u_mgr.accepted_count - accepted + kept,
             $sformatf("grant_headers: node B's memory took %0d reads for %0d requests",
                       g_node[1].u_mem.reads_seen - memory_reads,
                       g_node[0].u_mgr.accepted_count - accepted + kept));
    irq_must_be_clear(1, IRQ_CREDIT_OVERFLOW, "grant_headers");
    irq_must_be_clear(1, IRQ_HOLD_EXCESS, "grant_headers");
    log_must_be_empty(1, ERR_CREDIT_OVERFLOW, "grant_headers");

    g_node[0].u_chan.remove_dst = -1;
    g_node[1].u_mon_rx.src_id = node_ids[0];
    g_node[1].u_mon_tx.dst_id = node_ids[0];
    g_node[0].u_mgr.random_traffic(plusarg_int("traffic", 60));
  endtask

  // node B's data grant above its 128 granules, with node A's writes waiting at node B
  task automatic test_grant_granules();
    int unsigned writes;
    int unsigned memory_writes;
    int unsigned headers;
    acg_tb_txn sent[$];
    writes = plusarg_int("writes", 180);
    relink_with_grant(CR_REQ_DATA, plusarg_int("grant", 200));

    // node A's own write limit toward node B lies above the writes, so only credit holds it
    apb_write(0, REG_DST_LIMIT + 12'(4 * node_ids[1]), {8'd0, 8'd255, 6'd0, 10'd256});
    apb_write(1, REG_ADMIT_LIMIT + 12'(4 * node_ids[0]), 0);
    memory_writes = g_node[1].u_mem.writes_seen;
    hdr_events = {};
    record_headers = 1;
    for (int unsigned i = 0; i < writes; i++) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_write(i % 16, REMOTE_BASE[1] + 64'h100 * i + 64'h40 * (i % 4), 0,
                                       6, BURST_INCR, i % 3 == 0);
      sent.push_back(txn);
      issue(0, txn);
    end
    quiet(plusarg_int("hold", 3000));
    record_headers = 0;

    // no granule is freed while the source is held, so the stored grant bounds what is sent
    headers = 0;
    foreach (hdr_events[k])
      if (hdr_events[k].monitor == 0 && hdr_events[k].opcode == SPEC_OP_WRITE) headers++;
    $display("FIGURE grant_granules writes of node A sent while its source was held %0d, grant %0d",
             headers, GRANT_RESET[CR_REQ_DATA]);
    tb_check(headers == (writes < GRANT_RESET[CR_REQ_DATA] ? writes : GRANT_RESET[CR_REQ_DATA]),
             $sformatf("grant_granules: node A sent %0d of %0d writes while its source was held, grant %0d",
                       headers, writes, GRANT_RESET[CR_REQ_DATA]));
    $display("[%0d] grant_granules: node A has %0d writes open, its source held at node B", cycle,
             outstanding_of(0));
    apb_write(1, REG_ADMIT_LIMIT + 12'(4 * node_ids[0]), ADMIT_LIMIT_RESET);
    wait_idle(0, 60000);

    foreach (sent[i])
      tb_check(sent[i].got_b && sent[i].bresp == RESP_OKAY,
               $sformatf("grant_granules: %s answered %0d", sent[i].describe(), sent[i].bresp));
    $display("FIGURE grant_granules node B memory writes %0d for %0d requests",
             g_node[1].u_mem.writes_seen - memory_writes, writes);
    tb_check(g_node[1].u_mem.writes_seen - memory_writes == writes,
             $sformatf("grant_granules: node B's memory took %0d writes for %0d requests",
                       g_node[1].u_mem.writes_seen - memory_writes, writes));
    irq_must_be_clear(1, IRQ_CREDIT_OVERFLOW, "grant_granules");
    irq_must_be_clear(1, IRQ_HOLD_EXCESS, "grant_granules");
    log_must_be_empty(1, ERR_CREDIT_OVERFLOW, "grant_granules");

    // the data each write left, read back through the link
    foreach (sent[i]) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_read(i % 16, sent[i].addr, 0, 6, BURST_INCR);
      issue(0, txn);
    end
    wait_idle(0, 40000);
    apb_write(0, REG_DST_LIMIT + 12'(4 * node_ids[1]), DST_LIMIT_RESET);
    g_node[0].u_mgr.random_traffic(plusarg_int("traffic", 60));
  endtask

  localparam longint unsigned MEET_OFFSET = 64'h69_0000;
  localparam longint unsigned MEET_CARRIER_OFFSET = 64'h69_8000;
  localparam int unsigned MEET_ROUNDS = 4;
  localparam int unsigned MEET_WAIT = 1000;
  // the second source writes chunks 4 to 7 of the block, node A bytes 0x60 to 0xBF
  localparam int unsigned MEET_STAND_IN_FIRST = 4;
  localparam int unsigned MEET_STAND_IN_CHUNKS = 4;
  localparam int unsigned MEET_A_FIRST = 'h60;
  localparam int unsigned MEET_A_LAST = 'hBF;
  localparam int unsigned MEET_S_FIRST = 16 * MEET_STAND_IN_FIRST;
  localparam int unsigned MEET_S_LAST = 16 * (MEET_STAND_IN_FIRST + MEET_STAND_IN_CHUNKS) - 1;
  localparam int unsigned MEET_SHARED = MEET_S_LAST + 1 - MEET_A_FIRST;

  // a write of the second source into node B's memory, with its data
  function automatic injection_t stand_in_write_item(longint unsigned block, int unsigned tag,
                                                     output byte_q_t values);
    injection_t item;
    logic [SLOT_W-1:0] header;
    values = {};
    header = '0;
    header[0] = VC_REQ;
    header[4:1] = OP_WRITE;
    header[10:5] = 6'(STAND_IN_SOURCE);
    header[16:11] = 6'(node_ids[1]);
    header[25:17] = 9'(tag);
    header[76:29] = 48'(block + MEET_S_FIRST);
    header[84:77] = 8'(16 * MEET_STAND_IN_CHUNKS - 1);
    header[88:85] = 4'(MEET_STAND_IN_FIRST);
    header[92:89] = 4'(MEET_STAND_IN_FIRST + MEET_STAND_IN_CHUNKS - 1);
    header[93] = 1'b1;
    item.header = header;
    item.chunks = MEET_STAND_IN_CHUNKS;
    foreach (item.data[k]) item.data[k] = '0;
    for (int unsigned k = 0; k < MEET_STAND_IN_CHUNKS; k++) begin
      for (int unsigned i = 0; i < 16; i++) begin
        byte unsigned value;
        value = 8'($urandom);
        item.data[k][i*8+:8] = value;
        values.push_back(value);
      end
    end
    return item;
  endfunction

  // the channel writes the queued requests into node A's next fresh payload flits; node A's
  // reads carry them when it has nothing else to send
  task automatic stand_in_send(injection_t item, output longint unsigned sent);
    longint unsigned start;
    int unsigned carriers;
    g_node[1].u_chan.inject_queue.push_back(item);
    start = cycle;
    carriers = 0;
    while (g_node[1].u_chan.inject_queue.size() != 0 && cycle - start < 20000) begin
      @(posedge clk);
      if (cycle - start > 200 && (cycle - start) % 40 == 0) begin
        acg_tb_txn txn;
        single_read(0, 12 + carriers % 4, REMOTE_BASE[1] + MEET_CARRIER_OFFSET +
                    64'h100 * (carriers % 64), 0, txn);
        carriers++;
      end
    end
    sent = cycle;
    tb_check(g_node[1].u_chan.inject_queue.size() == 0,
             "two_source_writes: the write of the second source was never sent");
  endtask

  // AW handshakes at node B's memory on one block by one AXI ID
  function automatic int unsigned meet_aws(longint unsigned block, int unsigned id);
    int unsigned count;
    count = 0;
    foreach (local_events[i])
      if (local_events[i].kind == LOCAL_AW && local_events[i].block == block >> BLOCK_OFS_W &&
          local_events[i].id == id)
        count++;
    return count;
  endfunction

  // node A and a second source (node 17, which the channel stands in for) write overlapping
  // bytes of one block of node B. They meet while node B's memory holds WREADY low, with either
  // request sent first or both in one flit, and once with no hold
  task automatic test_two_source_writes();
    int unsigned write_id_a;
    int unsigned write_id_s;
    int unsigned outcomes[2];
    write_id_a = MID_WRITE_BASE + node_ids[0];
    write_id_s = MID_WRITE_BASE + STAND_IN_SOURCE;
    outcomes = '{0, 0};
    g_node[1].u_mon_rx.alt_src_id = STAND_IN_SOURCE;
    g_node[1].u_mon_tx.dst_id = -1;
    g_node[0].u_chan.remove_dst = STAND_IN_SOURCE;
    g_node[1].u_mem.peer_id = -1;
    for (int unsigned round = 0; round < MEET_ROUNDS; round++) begin
      string what;
      longint unsigned block;
      longint unsigned sent;
      longint unsigned answered;
      longint unsigned start;
      int unsigned removed_before;
      int unsigned mismatches;
      int unsigned overlap_a;
      int unsigned overlap_s;
      bit hold;
      byte unsigned previous[BLOCK_BYTES];
      byte_q_t values;
      injection_t item;
      acg_tb_txn write;
      acg_tb_txn read;
      what = $sformatf("two_source_writes round %0d", round);
      block = REMOTE_BASE[1] + MEET_OFFSET + 64'h100 * round;
      for (int i = 0; i < BLOCK_BYTES; i++) previous[i] = memories[1].peek(block + i);
      removed_before = g_node[0].u_chan.removed_count;
      local_start();
      hold = round != MEET_ROUNDS - 1;
      g_node[1].u_mem.hold_wready = hold;
      item = stand_in_write_item(block, 200 + round, values);
      write = g_node[0].u_mgr.make_write(1, block + MEET_A_FIRST,
                                         (MEET_A_LAST - MEET_A_FIRST + 1) / 32 - 1, 5, BURST_INCR,
                                         0);

      // round 1 sends node A's write first, round 2 the second source's, the others both at once
      case (round)
        1: begin
          issue(0, write);
          start = cycle;
          while (meet_aws(block, write_id_a) == 0 && cycle - start < MEET_WAIT) @(posedge clk);
          stand_in_send(item, sent);
        end
        2: begin
          stand_in_send(item, sent);
          start = cycle;
          while (meet_aws(block, write_id_s) == 0 && cycle - start < MEET_WAIT) @(posedge clk);
          issue(0, write);
        end
        default: begin
          issue(0, write);
          stand_in_send(item, sent);
        end
      endcase

      // both at node B's memory, unless the completer holds one back, then WREADY rises
      start = cycle;
      while ((meet_aws(block, write_id_a) == 0 || meet_aws(block, write_id_s) == 0) &&
             cycle - start < MEET_WAIT)
        @(posedge clk);
      $display("[%0d] %s: AW of node A %0d, AW of source %0d %0d, WREADY held %0d", cycle, what,
               local_first(LOCAL_AW, block >> BLOCK_OFS_W, write_id_a, write_id_a, 0),
               STAND_IN_SOURCE,
               local_first(LOCAL_AW, block >> BLOCK_OFS_W, write_id_s, write_id_s, 0), hold);
      g_node[1].u_mem.hold_wready = 0;
      wait_idle(0, 20000);
      start = cycle;
      while (g_node[0].u_chan.removed_count == removed_before && cycle - start < 20000)
        @(posedge clk);
      answered = cycle;
      quiet(200);

      // each write answered once with OKAY, and issued once on the AWID of its source
      tb_check(write.got_b && write.bresp == RESP_OKAY,
               $sformatf("%s: node A's write answered %0d with BRESP %0d", what, write.got_b,
                         write.bresp));
      tb_check(g_node[0].u_chan.removed_count == removed_before + 1,
               $sformatf("%s: %0d responses to source %0d, expected one", what,
                         g_node[0].u_chan.removed_count - removed_before, STAND_IN_SOURCE));
      if (g_node[0].u_chan.removed_count > removed_before) begin
        logic [SLOT_W-1:0] header;
        header = g_node[0].u_chan.removed_headers[removed_before];
        tb_check(header_field(header, 0, 1) == VC_RSP &&
                 header_field(header, 1, 4) == OP_WRITE_RESP &&
                 header_field(header, 5, 6) == node_ids[1] &&
                 header_field(header, 11, 6) == STAND_IN_SOURCE &&
                 header_field(header, 17, 9) == 200 + round &&
                 header_field(header, 104, 2) == RESP_OKAY,
                 $sformatf("%s: response %h to source %0d", what, header, STAND_IN_SOURCE));
      end
      tb_check(g_node[0].u_chan.removed_with_data == 0,
               $sformatf("%s: a response to source %0d carried data", what, STAND_IN_SOURCE));
      tb_check(meet_aws(block, write_id_a) == 1 && meet_aws(block, write_id_s) == 1,
               $sformatf("%s: %0d AWs with AWID %h and %0d with AWID %h at node B's memory", what,
                         meet_aws(block, write_id_a), write_id_a, meet_aws(block, write_id_s),
                         write_id_s));

      // the block holds the two writes in one of the two orders
      mismatches = 0;
      overlap_a = 0;
      overlap_s = 0;
      for (int i = 0; i < BLOCK_BYTES; i++) begin
        byte unsigned got;
        byte unsigned from_a;
        byte unsigned from_s;
        bit in_a;
        bit in_s;
        got = memories[1].peek(block + i);
        in_a = i >= MEET_A_FIRST && i <= MEET_A_LAST;
        in_s = i >= MEET_S_FIRST && i <= MEET_S_LAST;
        from_a = in_a ? write.wdata[(i - MEET_A_FIRST) / 32][(i % LANE_BYTES)*8+:8] : 8'd0;
        from_s = in_s ? values[i-MEET_S_FIRST] : 8'd0;
        if (in_a && in_s) begin
          if (got == from_a) overlap_a++;
          if (got == from_s) overlap_s++;
        end else if (in_a) begin
          if (got != from_a) mismatches++;
        end else if (in_s) begin
          if (got != from_s) mismatches++;
        end else if (got != previous[i]) begin
          mismatches++;
        end
      end
      tb_check(mismatches == 0,
               $sformatf("%s: %0d bytes that only one write covers are not that write's", what,
                         mismatches));
      tb_check(overlap_a == MEET_SHARED || overlap_s == MEET_SHARED,
               $sformatf("%s: the shared bytes hold %0d of node A's and %0d of source %0d's, %s",
                         what, overlap_a, overlap_s, STAND_IN_SOURCE, "not one write's"));
      if (overlap_a == MEET_SHARED) begin
        outcomes[0]++;
        cover_hit("two_sources_node_a_last");
      end else begin
        outcomes[1]++;
        cover_hit("two_sources_stand_in_last");
      end
      $display("FIGURE two_source_writes round %0d: WREADY held %0d, %0s written last", round, hold,
               overlap_a == MEET_SHARED ? "node A's write" : "the second source's write");

      // the reference model takes the second source's write, and node A reads the block back
      model.stand_in_write(1, block + MEET_S_FIRST, values, sent, answered);
      read = g_node[0].u_mgr.make_read(2, block, 1, 7, BURST_INCR);
      issue(0, read);
      wait_idle(0, 20000);
      mismatches = 0;
      for (int i = 0; i < BLOCK_BYTES && read.rdata.size() == 2; i++)
        if (read.rdata[i/LANE_BYTES][(i%LANE_BYTES)*8+:8] != memories[1].peek(block + i))
          mismatches++;
      tb_check(read.rdata.size() == 2 && mismatches == 0,
               $sformatf("%s: the read-back differs from node B's memory in %0d bytes", what,
                         mismatches));
    end
    $display("FIGURE two_source_writes: node A's write last in %0d rounds, %s %0d", outcomes[0],
             "the second source's in", outcomes[1]);
    local_watch = 0;
    g_node[1].u_mem.peer_id = node_ids[0];
    g_node[0].u_chan.remove_dst = -1;
    g_node[1].u_mon_tx.dst_id = node_ids[0];
    g_node[1].u_mon_rx.alt_src_id = -1;
    g_node[0].u_mgr.random_traffic(plusarg_int("traffic", 60));
  endtask

  // each lane request for a new lane count must follow a flit with pm.quiesced and that mask,
  // taken whole by the PCS since the last acknowledge
  bit handshake_watch;
  int unsigned handshake_checks;
  int unsigned handshake_early;
  pm_fields_t handshake_pm[2];
  bit handshake_open[2];
  bit quiesced_taken[2];
  logic [LANES-1:0] quiesced_mask[2];
  logic handshake_req_q[2];

  initial begin
    handshake_watch = 0;
    handshake_checks = 0;
    handshake_early = 0;
    for (int n = 0; n < 2; n++) begin
      handshake_open[n] = 0;
      quiesced_taken[n] = 0;
      quiesced_mask[n] = '0;
      handshake_req_q[n] = 1'b0;
    end
  end

  task automatic handshake_step(int n, logic beat, logic last, logic [SLOT_W-1:0] header_bits,
                                logic req, logic [LANES-1:0] mask, logic ack,
                                logic [LANES-1:0] lanes);
    link_hdr_t link;
    // the request is judged before the beat of the same edge, which it must not precede
    if (handshake_watch && req && !handshake_req_q[n] && mask != lanes && mask != '0 &&
        lanes != '0) begin
      handshake_checks++;
      if (!quiesced_taken[n] || quiesced_mask[n] != mask) begin
        handshake_early++;
        tb_fault($sformatf("handshake_early_%0d", n),
                 $sformatf("node %0d requested lanes %b before a flit with pm.quiesced and that mask was taken whole",
                           n, mask));
      end
    end
    handshake_req_q[n] = req;
    if (ack) quiesced_taken[n] = 0;
    if (beat && !last) begin
      link = link_hdr_t'(header_bits);
      handshake_open[n] = link.kind != FLIT_INIT;
      handshake_pm[n] = link.pm;
    end else if (beat && last && handshake_open[n]) begin
      handshake_open[n] = 0;
      if (handshake_pm[n].quiesced) begin
        quiesced_taken[n] = 1;
        quiesced_mask[n] = handshake_pm[n].mask;
      end
    end
  endtask

  always @(posedge clk) begin
    handshake_step(0, g_node[0].tx_beat, g_node[0].tx_last, g_node[0].tx_data[SLOT_W-1:0],
                   g_node[0].pcs_req, g_node[0].pcs_lane_mask, g_node[0].pcs_ack,
                   g_node[0].pcs_lanes);
    handshake_step(1, g_node[1].tx_beat, g_node[1].tx_last, g_node[1].tx_data[SLOT_W-1:0],
                   g_node[1].pcs_req, g_node[1].pcs_lane_mask, g_node[1].pcs_ack,
                   g_node[1].pcs_lanes);
  end

  // a few requests each way, answered at the width the link has
  task automatic interval_traffic();
    for (int n = 0; n < 2; n++) begin
      for (int i = 0; i < 4; i++) begin
        acg_tb_txn txn;
        longint unsigned addr;
        addr = REMOTE_BASE[1-n] + 64'h100 * ($urandom % 256);
        if (i % 2 == 0) single_read(n, i, addr, 0, txn);
        else single_write(n, i, addr, 0, txn);
      end
    end
    wait_idle(0, 20000);
    wait_idle(1, 20000);
  endtask

  task automatic interval_change(int initiator, width_e width, string what, output bit done);
    longint unsigned took;
    width_change(initiator, width, pm_ctrl(0, 0, 1, width), 0, 3 * WIDTH_CHANGE_LIMIT, took);
    $display("FIGURE ctrl_interval %s to %s started by node %s: %0d cycles (target at most %0d)",
             what, width_name(width), initiator == 0 ? "A" : "B", figure(took),
             WIDTH_CHANGE_LIMIT);
    done = took != NEVER;
    if (!done)
      for (int n = 0; n < 2; n++)
        $display("[%0d] node %s: lane request %b mask %b, last power fields sent target %0d agree %0d quiesced %0d mask %b, %0d control flits sent",
                 cycle, n == 0 ? "A" : "B", `ACG_TB_NODE_VALUE(n, pcs_req),
                 `ACG_TB_NODE_VALUE(n, pcs_lane_mask), pm_sent[n].target, pm_sent[n].agree,
                 pm_sent[n].quiesced, pm_sent[n].mask,
                 `ACG_TB_NODE_VALUE(n, u_mon_tx.flits_control));
    tb_check(took != NEVER && took <= WIDTH_CHANGE_LIMIT,
             $sformatf("ctrl_interval %s: change to %s took %0d cycles, target %0d", what,
                       width_name(width), figure(took), WIDTH_CHANGE_LIMIT));
  endtask

  // one change to the narrow width and back on a quiet link, with the intervals given
  task automatic interval_round(int unsigned interval_a, int unsigned interval_b, int initiator,
                                width_e narrow, output bit done);
    string what;
    what = $sformatf("with CTRL_INTERVAL %0d on node A and %0d on node B", interval_a, interval_b);
    fork
      apb_write(0, REG_CTRL_INTERVAL, interval_a);
      apb_write(1, REG_CTRL_INTERVAL, interval_b);
    join
    quiet(500);
    interval_change(initiator, narrow, what, done);
    if (!done) return;
    interval_traffic();
    interval_change(initiator, WIDTH_X4, what, done);
    if (!done) return;
    interval_traffic();
    set_pm(pm_ctrl(0, 0, 0, WIDTH_X4), pm_ctrl(0, 0, 0, WIDTH_X4));
  endtask

  // width changes on a quiet link with short repeat intervals, and a nak at those intervals
  task automatic test_ctrl_interval();
    int unsigned intervals_a[$];
    int unsigned intervals_b[$];
    int initiators[$];
    width_e widths[$];
    int unsigned replays[2];
    bit done;
    set_pm(pm_ctrl(0, 0, 0, WIDTH_X4), pm_ctrl(0, 0, 0, WIDTH_X4));
    quiet(1000);
    // the reset interval first, then the short ones, node B starting once and both short once
    intervals_a = '{64, 2, 0, 1, 3, 2, 7, 2};
    intervals_b = '{64, 64, 64, 64, 64, 64, 64, 2};
    initiators = '{0, 0, 0, 0, 0, 1, 0, 0};
    widths = '{WIDTH_X2, WIDTH_X2, WIDTH_X2, WIDTH_X2, WIDTH_X2, WIDTH_X2, WIDTH_X1, WIDTH_X2};
    handshake_watch = 1;
    foreach (intervals_a[i]) begin
      interval_round(intervals_a[i], intervals_b[i], initiators[i], widths[i], done);
      if (!done) break;
    end
    handshake_watch = 0;
    $display("FIGURE ctrl_interval lane requests checked against the quiesced flit %0d, early %0d",
             handshake_checks, handshake_early);
    tb_check(handshake_checks != 0, "ctrl_interval: no lane request was checked");
    if (!done) return;

    // one flit lost each way under traffic, repaired by a nak at the short intervals
    replays[0] = g_node[0].u_chan.replay_runs;
    replays[1] = g_node[1].u_chan.replay_runs;
    fork
      traffic_both(plusarg_int("traffic", 200));
      begin
        quiet(1000);
        g_node[1].u_chan.add_drop(g_node[1].u_chan.seq_newest + 12'd4, 0, 1);
        g_node[0].u_chan.add_drop(g_node[0].u_chan.seq_newest + 12'd4, 0, 1);
      end
    join
    wait_idle(0, 40000);
    wait_idle(1, 40000);
    tb_check(g_node[1].u_chan.directives_left() == 0 && g_node[0].u_chan.directives_left() == 0,
             "ctrl_interval: an aimed drop never met its flit");
    tb_check(g_node[0].u_chan.replay_runs > replays[0] && g_node[1].u_chan.replay_runs > replays[1],
             "ctrl_interval: a lost flit was not replayed");
    set_both(REG_CTRL_INTERVAL, CTRL_INTERVAL_RESET);
  endtask

  // init flits that a node sends before it has taken a good flit after its quiet time
  longint unsigned epoch_release[2];
  int unsigned epoch_good_base[2];
  bit epoch_heard[2];
  int unsigned epoch_inits[2];
  int unsigned epoch_stale[2];
  int unsigned epoch_mark[2];
  logic [EPOCH_W-1:0] epoch_stale_own[2];
  logic [EPOCH_W-1:0] epoch_stale_peer[2];
  longint unsigned epoch_stale_cycle[2];

  initial begin
    for (int n = 0; n < 2; n++) begin
      epoch_release[n] = NEVER;
      epoch_good_base[n] = 0;
      epoch_heard[n] = 0;
      epoch_inits[n] = 0;
      epoch_stale[n] = 0;
      epoch_mark[n] = 0;
    end
  end

  task automatic epoch_step(int n, logic rst, logic beat0, logic [SLOT_W-1:0] header_bits,
                            int unsigned good);
    link_hdr_t link;
    if (!rst) begin
      epoch_release[n] = NEVER;
      epoch_heard[n] = 0;
      epoch_good_base[n] = good;
      return;
    end
    if (epoch_release[n] == NEVER) epoch_release[n] = cycle;
    if (good != epoch_good_base[n]) begin
      epoch_good_base[n] = good;
      if (cycle + QUIET_SLACK >= epoch_release[n] + QUIET_CYCLES) epoch_heard[n] = 1;
    end
    if (!beat0 || epoch_heard[n]) return;
    link = link_hdr_t'(header_bits);
    if (link.kind != FLIT_INIT) return;
    epoch_inits[n]++;
    if (link.epoch != '0 || link.peer_epoch != '0) begin
      if (epoch_stale[n] == epoch_mark[n]) begin
        epoch_stale_own[n] = link.epoch;
        epoch_stale_peer[n] = link.peer_epoch;
        epoch_stale_cycle[n] = cycle;
      end
      epoch_stale[n]++;
    end
  endtask

  always @(posedge clk) begin
    epoch_step(0, rst_n[0], g_node[0].tx_beat && !g_node[0].tx_last, g_node[0].tx_data[SLOT_W-1:0],
               g_node[0].u_mon_rx.crc_good);
    epoch_step(1, rst_n[1], g_node[1].tx_beat && !g_node[1].tx_last, g_node[1].tx_data[SLOT_W-1:0],
               g_node[1].u_mon_rx.crc_good);
  end

  task automatic epoch_check(int n, int unsigned inits_before, int unsigned stale_before,
                             string what);
    $display("FIGURE init_epoch node %s %s: %0d init flits before a good flit was taken, %0d with a nonzero epoch",
             n == 0 ? "A" : "B", what, epoch_inits[n] - inits_before,
             epoch_stale[n] - stale_before);
    tb_check(epoch_inits[n] != inits_before,
             $sformatf("init_epoch: node %0d sent no init flit %s", n, what));
    tb_check(epoch_stale[n] == stale_before,
             $sformatf("init_epoch: node %0d sent %0d init flits %s with a nonzero epoch, the first at %0d with epoch %0d peer_epoch %0d",
                       n, epoch_stale[n] - stale_before, what, epoch_stale_cycle[n],
                       epoch_stale_own[n], epoch_stale_peer[n]));
  endtask

  task automatic epoch_phase(int n, output int unsigned inits, output int unsigned stale);
    inits = epoch_inits[n];
    stale = epoch_stale[n];
    epoch_mark[n] = stale;
  endtask

  task automatic epoch_reset_a();
    model.clear_windows(0);
    g_node[0].u_mgr.reset_state();
    hold_reset(1, 0, 16);
    program_node(0);
  endtask

  // init flits carry epoch and peer_epoch 0 until a good flit has been taken after the quiet
  // time: after power-up, after a reset with nothing received, with only damaged flits
  // received, and after a reset that follows an init flit of the peer
  task automatic test_init_epoch();
    int unsigned inits;
    int unsigned stale;
    int unsigned damaged;
    int unsigned peer_inits;
    longint unsigned start;
    bit caught;
    epoch_check(0, 0, 0, "after power-up");
    epoch_check(1, 0, 0, "after power-up");

    // a session of traffic leaves node B's link headers in node A's receiver
    traffic_both(plusarg_int("traffic", 60));
    wait_idle(0, 40000);
    wait_idle(1, 40000);
    quiet(1000);

    // node A is reset while nothing from node B reaches it
    g_node[0].u_chan.blackout = 1;
    quiet(400);
    epoch_phase(0, inits, stale);
    epoch_reset_a();
    quiet(plusarg_int("silence", 3000));
    epoch_check(0, inits, stale, "after a reset with no flit received");

    // then every flit from node B, now init flits of a new epoch, arrives with a bad CRC
    epoch_phase(0, inits, stale);
    damaged = g_node[0].u_mon_rx.crc_bad;
    g_node[0].u_chan.flip_pct = 100;
    g_node[0].u_chan.blackout = 0;
    quiet(plusarg_int("silence", 3000));
    g_node[0].u_chan.flip_pct = 0;
    epoch_check(0, inits, stale, "while every flit received was damaged");
    tb_check(g_node[0].u_mon_rx.crc_bad != damaged, "init_epoch: no damaged flit reached node A");
    fork
      wait_link_up(0, 40000);
      wait_link_up(1, 40000);
    join
    expect_irq(0, 32'd1 << IRQ_CRC_ERROR, "init_epoch");
    expect_irq(1, 32'd1 << IRQ_PEER_RESET, "init_epoch");

    // node B takes the link down by its replay limit while nothing reaches node A, and node A
    // is reset as the first of node B's new init flits reaches it
    irq_allowed[0] = LINK_FAULT_SIDE_EFFECTS;
    irq_allowed[1] = LINK_FAULT_SIDE_EFFECTS;
    apb_write(1, REG_REPLAY_LIMIT, 2);
    g_node[0].u_chan.blackout = 1;
    fault_begin(0);
    fault_begin(1);
    peer_inits = g_node[1].u_mon_tx.flits_init;
    for (int i = 0; i < 4; i++) begin
      acg_tb_txn txn;
      single_read(1, i, REMOTE_BASE[0] + 64'h100 * i, 1, txn);
    end
    start = cycle;
    while (g_node[1].u_mon_tx.flits_init == peer_inits && cycle - start < 40000) @(posedge clk);
    tb_check(g_node[1].u_mon_tx.flits_init != peer_inits,
             "init_epoch: node B never took the link down");
    g_node[0].u_chan.blackout = 0;
    caught = 0;
    start = cycle;
    while (!caught && cycle - start < 2000) begin
      link_hdr_t link;
      @(posedge clk);
      link = link_hdr_t'(g_node[0].rx_data[SLOT_W-1:0]);
      caught = g_node[0].rx_valid && !g_node[0].rx_last && link.kind == FLIT_INIT &&
          link.epoch != '0;
    end
    g_node[0].u_chan.blackout = 1;
    tb_check(caught, "init_epoch: no init flit of node B reached node A");
    $display("[%0d] init_epoch: node A takes an init flit of node B and is reset", cycle);
    epoch_phase(0, inits, stale);
    epoch_reset_a();
    quiet(plusarg_int("silence", 3000));
    epoch_check(0, inits, stale, "after a reset that followed an init flit of node B");

    // the link comes up once flits reach node A again
    g_node[0].u_chan.blackout = 0;
    fork
      wait_link_up(0, 40000);
      wait_link_up(1, 40000);
    join
    wait_idle(1, 40000);
    fault_end(0);
    fault_end(1);
    apb_write(1, REG_REPLAY_LIMIT, 16);
    expect_irq(1, (32'd1 << IRQ_REPLAY_LIMIT) | (32'd1 << IRQ_LINK_DOWN), "init_epoch");
    traffic_both(plusarg_int("traffic", 60));
  endtask

  `ACG_TB_TEST(test_name == "grant_headers",
               {"grant share reads hold traffic ", RANDOM_TRAFFIC_KNOBS},
               test_grant_headers(); config_test_end();)
  `ACG_TB_TEST(test_name == "grant_granules",
               {"grant writes hold traffic ", RANDOM_TRAFFIC_KNOBS},
               test_grant_granules(); config_test_end();)
  `ACG_TB_TEST(test_name == "two_source_writes", {"traffic ", RANDOM_TRAFFIC_KNOBS},
               test_two_source_writes(); config_test_end();)
`ifndef ACG_TB_COMPLETER_B
  `ACG_TB_TEST(test_name == "compare_upper", "rounds",
               test_compare_upper();)
  `ACG_TB_TEST(test_name == "ctrl_interval", {"traffic ", RANDOM_TRAFFIC_KNOBS},
               test_ctrl_interval(); power_test_end();)
  `ACG_TB_TEST(test_name == "init_epoch", {"traffic silence ", RANDOM_TRAFFIC_KNOBS},
               test_init_epoch();)
`endif

  `undef ACG_TB_ON_NODE
  `undef ACG_TB_NODE_VALUE
