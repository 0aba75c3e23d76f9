  localparam logic [11:0] REG_GRANT_RSP_DATA = 12'h01C;
  localparam int unsigned RECOVERY_CTRL_INTERVAL = 64;
  // a link layer pipeline of a few cycles on each side of the interval
  localparam int unsigned RECOVERY_PIPELINE = 32;
  localparam int unsigned RECOVERY_INIT_WAIT = 5000;
  // quiet time of the reset node (REPLAY_TIMEOUT at reset) and a few init round trips
  localparam longint unsigned RECOVERY_LINK_LIMIT = 6000;
  localparam int unsigned RECOVERY_EPOCH_LSB = 76;
  localparam int unsigned RECOVERY_RSP_GRANT = 2;

  // opcodes of the interface specification
  localparam logic [3:0] SPEC_OP_READ = 4'h0;
  localparam logic [3:0] SPEC_OP_WRITE = 4'h1;
  localparam logic [3:0] SPEC_OP_ATOMIC_STORE = 4'h2;
  localparam logic [3:0] SPEC_OP_READ_RESP = 4'h8;
  localparam logic [3:0] SPEC_OP_WRITE_RESP = 4'h9;
  localparam logic [3:0] SPEC_OP_ATOMIC_RESP = 4'hA;

  // transaction header of the interface specification
  function automatic logic [SLOT_W-1:0] spec_request_header(
      int unsigned opcode, int unsigned src, int unsigned dst, int unsigned tag,
      longint unsigned addr, int unsigned bytes, bit has_data);
    logic [SLOT_W-1:0] header;
    int unsigned first_chunk;
    int unsigned last_chunk;
    first_chunk = (addr % 256) / 16;
    last_chunk = (addr % 256 + bytes - 1) / 16;
    header = '0;
    header[0] = VC_REQ;
    header[4:1] = 4'(opcode);
    header[10:5] = 6'(src);
    header[16:11] = 6'(dst);
    header[25:17] = 9'(tag);
    header[76:29] = 48'(addr);
    header[84:77] = 8'(bytes - 1);
    header[88:85] = 4'(first_chunk);
    header[92:89] = 4'(last_chunk);
    header[93] = has_data;
    return header;
  endfunction

  // response opcode that answers a request opcode
  function automatic logic [3:0] answer_opcode(logic [3:0] opcode);
    if (opcode == SPEC_OP_READ) return SPEC_OP_READ_RESP;
    if (opcode == SPEC_OP_WRITE || opcode == SPEC_OP_ATOMIC_STORE) return SPEC_OP_WRITE_RESP;
    return SPEC_OP_ATOMIC_RESP;
  endfunction

  // init flits around a peer reset, at node B's ports
  bit recovery_watch;
  longint unsigned recovery_peer_init;
  longint unsigned recovery_b_inits[$];
  bit recovery_credit_error;

  initial begin
    recovery_watch = 0;
    recovery_peer_init = NEVER;
    recovery_credit_error = 0;
  end

  always @(posedge clk) begin
    if (recovery_watch) begin
      if (recovery_peer_init == NEVER && g_node[1].rx_valid && !g_node[1].rx_last &&
          g_node[1].rx_data[1:0] == FLIT_INIT &&
          g_node[1].rx_data[RECOVERY_EPOCH_LSB+:EPOCH_W] == '0)
        recovery_peer_init = cycle;
      if (g_node[1].tx_valid && g_node[1].tx_ready && !g_node[1].tx_last &&
          g_node[1].tx_data[1:0] == FLIT_INIT)
        recovery_b_inits.push_back(cycle);
    end
  end

  // node B returns no request credit that node A has not used in the same session
  always @(posedge clk) begin
    // node A has used nothing in a session while it has sent only init flits
    if (recovery_watch && !recovery_credit_error && rst_n[0] && rst_n[1] &&
        g_node[0].u_mon_rx.grant_known &&
        (g_node[0].u_mon_tx.session == g_node[0].u_mon_rx.session ||
         g_node[0].u_mon_tx.session == '0)) begin
      for (int c = CR_REQ_HDR; c <= CR_REQ_DATA; c++) begin
        logic [CREDIT_W-1:0] in_use;
        in_use = CREDIT_W'(g_node[0].u_mon_tx.used[c]) - g_node[0].u_mon_rx.returned[c];
        if (in_use >= (1 << (CREDIT_W - 1)) && !recovery_credit_error) begin
          recovery_credit_error = 1;
          tb_error($sformatf("node B returned %0d credits of pool %0d in this session, %0d used",
                             g_node[0].u_mon_rx.returned[c], c, g_node[0].u_mon_tx.used[c]));
        end
      end
    end
  end

  function automatic longint unsigned first_b_init(longint unsigned after);
    foreach (recovery_b_inits[i]) if (recovery_b_inits[i] >= after) return recovery_b_inits[i];
    return NEVER;
  endfunction

  // node A alone is reset between two of its flits and programmed again
  task automatic recovery_peer_reset(output longint unsigned reset_cycle);
    pause_poll(0);
    g_node[0].u_mgr.hold = 1;
    recovery_peer_init = NEVER;
    recovery_b_inits = {};
    recovery_watch = 1;
    while (g_node[0].tx_valid || g_node[0].u_mon_tx.have_first) @(posedge clk);
    reset_cycle = cycle;
    recovery_start_responses(reset_cycle);
    $display("[%0d] reset of node A alone", cycle);
    fork
      hold_reset(1, 0, 16);
      begin
        repeat (4) @(posedge clk);
        g_node[0].u_mgr.reset_state();
      end
    join
    program_node(0);
    resume_poll(0);
  endtask

  // node B answers the peer's init flit of epoch 0 with init flits every CTRL_INTERVAL
  task automatic recovery_check_init(longint unsigned reset_cycle, string what);
    longint unsigned limit;
    longint unsigned first;
    limit = RECOVERY_CTRL_INTERVAL + RECOVERY_PIPELINE;
    while (recovery_peer_init == NEVER && cycle < reset_cycle + 2000) @(posedge clk);
    if (recovery_peer_init == NEVER) begin
      tb_error($sformatf("%s: no init flit of epoch 0 from node A reached node B", what));
      return;
    end
    while (first_b_init(recovery_peer_init) == NEVER &&
           cycle < recovery_peer_init + RECOVERY_INIT_WAIT)
      @(posedge clk);
    first = first_b_init(recovery_peer_init);
    if (first == NEVER) begin
      $display("FIGURE %s first init flit of node B: none within %0d cycles of node A's", what,
               RECOVERY_INIT_WAIT);
      tb_error($sformatf("%s: no init flit from node B within %0d cycles of node A's, limit %0d",
                         what, RECOVERY_INIT_WAIT, limit));
      return;
    end
    $display("FIGURE %s first init flit of node B %0d cycles after node A's (limit %0d)", what,
             first - recovery_peer_init, limit);
    tb_check(first - recovery_peer_init <= limit,
             $sformatf("%s: node B's first init flit %0d cycles after node A's, limit %0d", what,
                       first - recovery_peer_init, limit));
  endtask

  // the gaps between node B's init flits until it is up
  function automatic void recovery_check_gaps(string what);
    longint unsigned previous;
    longint unsigned widest;
    int unsigned count;
    if (recovery_peer_init == NEVER) return;
    previous = NEVER;
    widest = 0;
    count = 0;
    foreach (recovery_b_inits[i]) begin
      if (recovery_b_inits[i] < recovery_peer_init) continue;
      if (previous != NEVER && recovery_b_inits[i] - previous > widest)
        widest = recovery_b_inits[i] - previous;
      previous = recovery_b_inits[i];
      count++;
    end
    $display("FIGURE %s init flits of node B %0d, widest gap %0d cycles", what, count, widest);
    tb_check(widest <= RECOVERY_CTRL_INTERVAL + RECOVERY_PIPELINE,
             $sformatf("%s: node B left %0d cycles between init flits, limit %0d", what, widest,
                       RECOVERY_CTRL_INTERVAL + RECOVERY_PIPELINE));
  endfunction

  // init flits and link up within their bounds; a link still down gets the test's release
  task automatic recovery_relink(longint unsigned reset_cycle, int unsigned rises_a,
                                 int unsigned rises_b, string what, output bit in_time);
    fork
      recovery_check_init(reset_cycle, what);
      wait_relink(rises_a, rises_b, RECOVERY_LINK_LIMIT, what);
    join
    in_time = link_rises[0] > rises_a && link_rises[1] > rises_b && link_seen_up[0] &&
        link_seen_up[1];
    if (in_time) begin
      $display("FIGURE %s link up on both nodes %0d cycles after the reset", what,
               cycle - reset_cycle);
      // the wait above starts once node A is programmed, so the bound is checked from the reset
      tb_check(cycle - reset_cycle <= RECOVERY_LINK_LIMIT,
               $sformatf("%s: link up on both nodes %0d cycles after the reset, limit %0d", what,
                         cycle - reset_cycle, RECOVERY_LINK_LIMIT));
    end
  endtask

  // every response that node B sends once it is down answers, once, a request that node A sent
  // after its reset; checked as the headers are seen
  bit recovery_responses_on;
  longint unsigned recovery_reset_cycle;
  int unsigned recovery_seen;
  int unsigned recovery_answered;
  int unsigned recovery_stale;
  hdr_event_t recovery_requests[$];

  initial recovery_responses_on = 0;

  function automatic void recovery_take_header(hdr_event_t seen);
    longint unsigned down;
    int match;
    if (seen.monitor == 0 && seen.opcode < SPEC_OP_READ_RESP &&
        seen.cycle > recovery_reset_cycle) begin
      recovery_requests.push_back(seen);
      return;
    end
    down = first_b_init(recovery_peer_init);
    if (seen.monitor != 1 || seen.opcode < SPEC_OP_READ_RESP || down == NEVER || seen.cycle < down)
      return;
    match = -1;
    foreach (recovery_requests[r]) begin
      if (recovery_requests[r].tag == seen.tag && recovery_requests[r].addr == seen.addr &&
          answer_opcode(recovery_requests[r].opcode) == seen.opcode) begin
        match = r;
        break;
      end
    end
    if (match < 0) begin
      recovery_stale++;
      tb_error($sformatf("node B sent response opcode %h tag %0d address %h at %0d, %s",
                         seen.opcode, seen.tag, seen.addr, seen.cycle,
                         "which answers no request of node A since its reset"));
    end else begin
      recovery_answered++;
      recovery_requests.delete(match);
    end
  endfunction

  always @(posedge clk)
    if (recovery_responses_on)
      while (recovery_seen < hdr_events.size()) recovery_take_header(hdr_events[recovery_seen++]);

  function automatic void recovery_start_responses(longint unsigned reset_cycle);
    recovery_reset_cycle = reset_cycle;
    recovery_seen = hdr_events.size();
    recovery_answered = 0;
    recovery_stale = 0;
    recovery_requests = {};
    recovery_responses_on = 1;
  endfunction

  function automatic void recovery_check_responses(string what);
    while (recovery_seen < hdr_events.size()) recovery_take_header(hdr_events[recovery_seen++]);
    recovery_responses_on = 0;
    $display("FIGURE %s node B responses after the reset: %0d to new requests, %0d to none", what,
             recovery_answered, recovery_stale);
    tb_check(recovery_requests.size() == 0,
             $sformatf("%s: %0d requests of node A since its reset have no response on the link",
                       what, recovery_requests.size()));
    tb_check(recovery_answered != 0, $sformatf("%s: no request answered after the reset", what));
  endfunction

  // requests of the new session: reads of the old blocks, writes of new ones, read back
  task automatic recovery_new_requests(longint unsigned old_base, longint unsigned new_base,
                                       int unsigned count);
    for (int i = 0; i < int'(count); i++) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_read(i, old_base + 64'h100 * i, 0, 6, BURST_INCR);
      issue(0, txn);
      txn = g_node[0].u_mgr.make_write(8 + i, new_base + 64'h100 * i, 0, 6, BURST_INCR, i % 2);
      issue(0, txn);
    end
    wait_idle(0, 20000);
    for (int i = 0; i < int'(count); i++) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_read(16 + i, new_base + 64'h100 * i, 0, 6, BURST_INCR);
      issue(0, txn);
    end
    wait_idle(0, 20000);
  endtask

  // requests of the peer wait in node B behind an admission limit of zero when the peer is
  // reset, first four reads and then four writes; node B must come up again by itself
  task automatic test_peer_reset_admit_zero();
    int unsigned source;
    source = node_ids[0];
    apb_write(1, REG_CTRL_INTERVAL, RECOVERY_CTRL_INTERVAL);
    watch_links();
    hdr_events = {};
    record_headers = 1;
    for (int round = 0; round < 2; round++) begin
      string what;
      bit writes;
      int unsigned rises[2];
      int unsigned arrived;
      int unsigned reads_before;
      int unsigned writes_before;
      longint unsigned base;
      longint unsigned start;
      longint unsigned reset_cycle;
      bit in_time;
      acg_tb_txn held[$];
      writes = round == 1;
      what = writes ? "admit_zero writes" : "admit_zero reads";
      base = REMOTE_BASE[1] + 64'h4_0000 + 64'h1_0000 * round;
      apb_write(1, REG_ADMIT_LIMIT + 12'(4 * source), 0);
      reads_before = g_node[1].u_mem.reads_seen;
      writes_before = g_node[1].u_mem.writes_seen;
      for (int i = 0; i < 4; i++) begin
        acg_tb_txn txn;
        if (writes) txn = g_node[0].u_mgr.make_write(i, base + 64'h100 * i, 0, 6, BURST_INCR, 0);
        else txn = g_node[0].u_mgr.make_read(i, base + 64'h100 * i, 0, 6, BURST_INCR);
        held.push_back(txn);
        issue(0, txn);
      end

      // the four requests reach node B and wait there
      start = cycle;
      do begin
        @(posedge clk);
        arrived = 0;
        foreach (hdr_events[k])
          if (hdr_events[k].monitor == 3 && hdr_events[k].opcode < SPEC_OP_READ_RESP &&
              hdr_events[k].addr >= ADDR_W'(base) && hdr_events[k].addr < ADDR_W'(base + 64'h400))
            arrived++;
      end while (arrived < 4 && cycle - start < 3000);
      repeat (500) @(posedge clk);
      tb_check(arrived == 4, $sformatf("%s: %0d of 4 requests reached node B", what, arrived));
      tb_check(g_node[1].u_mem.reads_seen == reads_before &&
               g_node[1].u_mem.writes_seen == writes_before,
               $sformatf("%s: a request passed an admission limit of zero", what));
      foreach (held[i])
        tb_check(held[i].t_done == NEVER, $sformatf("%s: %s answered at an admission limit of zero",
                                                    what, held[i].describe()));

      rises[0] = link_rises[0];
      rises[1] = link_rises[1];
      recovery_peer_reset(reset_cycle);
      recovery_relink(reset_cycle, rises[0], rises[1], what, in_time);
      if (!in_time) begin
        // raising the limit lets a design that waits on the held requests come up
        apb_write(1, REG_ADMIT_LIMIT + 12'(4 * source), 128);
        wait_relink(rises[0], rises[1], 40000, {what, " after the limit was raised"});
      end
      recovery_check_gaps(what);
      tb_check(link_rises[0] - rises[0] == 1 && link_rises[1] - rises[1] == 1,
               $sformatf("%s: link came up %0d times on node A and %0d on node B", what,
                         link_rises[0] - rises[0], link_rises[1] - rises[1]));
      expect_irq(1, 32'd1 << IRQ_PEER_RESET, what);
      apb_write(1, REG_ADMIT_LIMIT + 12'(4 * source), 128);
      g_node[0].u_mgr.hold = 0;

      // the new session is served, and nothing of the old one comes back
      recovery_new_requests(base, base + 64'h8000, 4);
      repeat (1000) @(posedge clk);
      // requests still queued at the link reset are dropped there, so only the twelve new
      // ones reach local memory
      $display("FIGURE %s old requests that reached node B's memory: %0d reads, %0d writes", what,
               int'(g_node[1].u_mem.reads_seen - reads_before) - 8,
               int'(g_node[1].u_mem.writes_seen - writes_before) - 4);
      tb_check(g_node[1].u_mem.reads_seen - reads_before == 8 &&
               g_node[1].u_mem.writes_seen - writes_before == 4,
               $sformatf("%s: a request queued at the link reset reached node B's memory", what));
      recovery_check_responses(what);
      hdr_events = {};
    end
    record_headers = 0;
    recovery_watch = 0;
    stop_watching();
  endtask

  // reads of the peer wait on node B's local memory when the peer is reset; their answers come
  // only after the link is up again and are discarded
  task automatic test_peer_reset_held_reads();
    string what;
    int unsigned rises[2];
    int unsigned held_before;
    longint unsigned base;
    longint unsigned start;
    longint unsigned reset_cycle;
    bit in_time;
    what = "held_reads";
    base = REMOTE_BASE[1] + 64'h5_0000;
    apb_write(1, REG_CTRL_INTERVAL, RECOVERY_CTRL_INTERVAL);
    watch_links();
    hdr_events = {};
    record_headers = 1;
    held_before = g_node[1].u_mem.held_reads;
    g_node[1].u_mem.hold_low = base;
    g_node[1].u_mem.hold_high = base + 64'h2FF;
    g_node[1].u_mem.hold_range = 1;
    for (int i = 0; i < 3; i++) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_read(i, base + 64'h100 * i, 1, 7, BURST_INCR);
      issue(0, txn);
    end
    start = cycle;
    while (g_node[1].u_mem.held_reads - held_before < 3 && cycle - start < 3000) @(posedge clk);
    tb_check(g_node[1].u_mem.held_reads - held_before == 3,
             $sformatf("%s: %0d of 3 reads reached node B's memory", what,
                       g_node[1].u_mem.held_reads - held_before));
    repeat (200) @(posedge clk);

    rises[0] = link_rises[0];
    rises[1] = link_rises[1];
    recovery_peer_reset(reset_cycle);
    recovery_relink(reset_cycle, rises[0], rises[1], what, in_time);
    if (!in_time) begin
      // local memory answers, which lets a design that waits on the reads come up
      g_node[1].u_mem.hold_range = 0;
      wait_relink(rises[0], rises[1], 40000, {what, " after the memory answered"});
    end
    recovery_check_gaps(what);
    tb_check(link_rises[0] - rises[0] == 1 && link_rises[1] - rises[1] == 1,
             $sformatf("%s: link came up %0d times on node A and %0d on node B", what,
                       link_rises[0] - rises[0], link_rises[1] - rises[1]));

    // the old reads are answered by local memory now, in the new session
    repeat (500) @(posedge clk);
    g_node[1].u_mem.hold_range = 0;
    start = cycle;
    while (g_node[1].u_mem.open_reads != 0 && cycle - start < 3000) @(posedge clk);
    tb_check(g_node[1].u_mem.open_reads == 0,
             $sformatf("%s: node B's memory still has %0d reads open", what,
                       g_node[1].u_mem.open_reads));
    repeat (1000) @(posedge clk);
    g_node[1].u_mem.hold_low = NEVER;
    g_node[1].u_mem.hold_high = 0;
    expect_irq(1, 32'd1 << IRQ_PEER_RESET, what);
    g_node[0].u_mgr.hold = 0;
    recovery_new_requests(base, base + 64'h8000, 3);
    repeat (1000) @(posedge clk);
    recovery_check_responses(what);
    record_headers = 0;
    recovery_watch = 0;
    stop_watching();
  endtask

  // the peer's last payload flit carries a read in beat 0 and a write in beat 1, and its init
  // flit of epoch 0 follows directly behind; nothing of the two may be answered or credited
  // once the link is up again
  task automatic test_peer_reset_last_flit();
    string what;
    int unsigned rises[2];
    int unsigned other;
    longint unsigned read_addr;
    longint unsigned write_addr;
    longint unsigned reset_cycle;
    bit in_time;
    int unsigned crafted_seen;
    acg_tb_txn write;
    knobs_set_by_test(test_label, "mem_lat_min mem_lat_max");
    what = "last_flit";
    other = (node_ids[0] + 63) % 64;
    read_addr = REMOTE_BASE[1] + 64'h61_0000;
    write_addr = REMOTE_BASE[1] + 64'h60_0000;
    g_node[1].u_mem.latency_min = 20;
    g_node[1].u_mem.latency_max = 40;
    apb_write(1, REG_CTRL_INTERVAL, RECOVERY_CTRL_INTERVAL);
    watch_links();

    // node A has sent payload flits, so the made-up flit takes its next sequence number
    recovery_new_requests(REMOTE_BASE[1] + 64'h62_0000, REMOTE_BASE[1] + 64'h63_0000, 2);
    repeat (300) @(posedge clk);
    hdr_events = {};
    record_headers = 1;

    // a 96-byte read of another source in beat 0, and a 64-byte write with tag 0 in beat 1
    write = g_node[0].u_mgr.make_write(0, write_addr, 0, 6, BURST_INCR, 0);
    write.uid = g_node[0].u_mgr.uid_next++;
    write.node = 0;
    write.t_issue = cycle;
    write.t_accept = cycle;
    model.accepted(write);
    foreach (g_node[1].u_chan.craft_kinds[i]) begin
      g_node[1].u_chan.craft_kinds[i] = SLOT_EMPTY;
      g_node[1].u_chan.craft_slots[i] = '0;
    end
    g_node[1].u_chan.craft_kinds[0] = SLOT_HEADER;
    g_node[1].u_chan.craft_slots[0] = spec_request_header(SPEC_OP_READ, other, node_ids[1], 1,
                                                          read_addr, 96, 0);
    g_node[1].u_chan.craft_kinds[PAY_SLOTS] = SLOT_HEADER;
    g_node[1].u_chan.craft_slots[PAY_SLOTS] =
        spec_request_header(SPEC_OP_WRITE, node_ids[0], node_ids[1], 0, write_addr, 64, 1);
    for (int chunk = 0; chunk < 4; chunk++) begin
      g_node[1].u_chan.craft_kinds[PAY_SLOTS+1+chunk] = SLOT_DATA;
      g_node[1].u_chan.craft_slots[PAY_SLOTS+1+chunk] = write.wdata[0][chunk*SLOT_W+:SLOT_W];
    end
    g_node[1].u_mon_rx.alt_src_id = other;
    g_node[1].u_chan.craft_armed = 1;

    rises[0] = link_rises[0];
    rises[1] = link_rises[1];
    recovery_peer_reset(reset_cycle);
    // the write may or may not have been executed at node B
    model.abandon(write);
    recovery_relink(reset_cycle, rises[0], rises[1], what, in_time);
    tb_check(g_node[1].u_chan.crafted_count == 1, $sformatf(
             "%s: the made-up flit was sent %0d times", what, g_node[1].u_chan.crafted_count));
    // node B's receive monitor takes headers only from good flits in sequence order, so both
    // requests of the made-up flit must be among them
    crafted_seen = 0;
    foreach (hdr_events[k])
      if (hdr_events[k].monitor == 3 &&
          ((hdr_events[k].opcode == SPEC_OP_READ && hdr_events[k].addr == ADDR_W'(read_addr)) ||
           (hdr_events[k].opcode == SPEC_OP_WRITE && hdr_events[k].addr == ADDR_W'(write_addr))))
        crafted_seen++;
    tb_check(crafted_seen == 2,
             $sformatf("%s: %0d of the two requests of the made-up flit reached node B in sequence",
                       what, crafted_seen));
    if (!in_time) wait_relink(rises[0], rises[1], 40000, what);
    tb_check(link_rises[0] - rises[0] == 1 && link_rises[1] - rises[1] == 1,
             $sformatf("%s: link came up %0d times on node A and %0d on node B", what,
                       link_rises[0] - rises[0], link_rises[1] - rises[1]));

    // node B's first flits of the new session, then a new write that may take tag 0 again
    repeat (1500) @(posedge clk);
    expect_irq(1, 32'd1 << IRQ_PEER_RESET, what);
    g_node[0].u_mgr.hold = 0;
    begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_write(0, REMOTE_BASE[1] + 64'h64_0000, 0, 6, BURST_INCR, 0);
      issue(0, txn);
      wait_idle(0, 20000);
      txn = g_node[0].u_mgr.make_read(1, REMOTE_BASE[1] + 64'h64_0000, 0, 6, BURST_INCR);
      issue(0, txn);
      txn = g_node[0].u_mgr.make_read(2, write_addr, 0, 6, BURST_INCR);
      issue(0, txn);
      txn = g_node[0].u_mgr.make_read(3, read_addr, 0, 7, BURST_INCR);
      issue(0, txn);
      wait_idle(0, 20000);
    end
    repeat (1000) @(posedge clk);
    recovery_check_responses(what);
    g_node[1].u_mon_rx.alt_src_id = -1;
    record_headers = 0;
    recovery_watch = 0;
    stop_watching();
  endtask

  // node A grants two response-data credits while four pieces of one ID are in flight, and
  // node B's memory answers the third and fourth first
  task automatic test_rsp_data_grant_small();
    string what;
    longint unsigned base;
    longint unsigned released;
    int unsigned early;
    acg_tb_txn reads[$];
    knobs_set_by_test(test_label, "mem_lat_min mem_lat_max");
    what = "rsp_data_grant";

    // a grant is taken while the link is down, so both nodes start again
    hold_reset(1, 1, 16);
    g_node[0].u_mgr.reset_state();
    g_node[1].u_mgr.reset_state();
    apb_write(0, REG_GRANT_RSP_DATA, RECOVERY_RSP_GRANT);
    bring_up();
    tb_check(g_node[0].u_mon_tx.grant_known &&
             g_node[0].u_mon_tx.grant[CR_RSP_DATA] == CREDIT_W'(RECOVERY_RSP_GRANT),
             $sformatf("%s: node A advertised %0d response data granules, written %0d", what,
                       g_node[0].u_mon_tx.grant[CR_RSP_DATA], RECOVERY_RSP_GRANT));
    g_node[1].u_mem.latency_min = 10;
    g_node[1].u_mem.latency_max = 60;
    hdr_events = {};
    record_headers = 1;

    base = REMOTE_BASE[1] + 64'h7_0000;
    g_node[1].u_mem.hold_low = base;
    g_node[1].u_mem.hold_high = base + 64'h1FF;
    g_node[1].u_mem.hold_range = 1;
    for (int i = 0; i < 4; i++) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_read(5, base + 64'h100 * i, 1, 7, BURST_INCR);
      reads.push_back(txn);
      issue(0, txn);
    end
    repeat (3000) @(posedge clk);
    early = 0;
    foreach (hdr_events[k])
      if (hdr_events[k].monitor == 1 && hdr_events[k].opcode == SPEC_OP_READ_RESP) early++;
    $display("FIGURE %s responses sent by node B while the first two blocks were held: %0d", what,
             early);
    // the two reads behind the held ones take both response-data credits, so the held reads
    // can only follow on credits that node A returns before their R beats can leave
    tb_check(early == 2,
             $sformatf("%s: node B sent %0d responses while the first two blocks were held, expected the other two",
                       what, early));
    g_node[1].u_mem.hold_range = 0;
    released = cycle;
    wait_idle(0, 10000);
    foreach (reads[i])
      tb_check(reads[i].rresp.size() == 2,
               $sformatf("%s: %s has %0d of 2 R beats %0d cycles after the memory answered", what,
                         reads[i].describe(), reads[i].rresp.size(), cycle - released));
    if (outstanding_of(0) == 0) begin
      longint unsigned last;
      last = 0;
      foreach (reads[i]) if (reads[i].t_done > last) last = reads[i].t_done;
      $display("FIGURE %s four reads done %0d cycles after the memory answered", what,
               last - released);
    end
    g_node[1].u_mem.hold_low = NEVER;
    g_node[1].u_mem.hold_high = 0;

    if (outstanding_of(0) != 0) begin
      record_headers = 0;
      return;
    end

    // bursts of four pieces on two IDs, completed by local memory in any order
    g_node[1].u_mem.latency_min = 10;
    g_node[1].u_mem.latency_max = 400;
    for (int i = 0; i < 24; i++) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_read(i % 2, REMOTE_BASE[1] + 64'h7_1000 + 64'h400 * i, 7, 7,
                                      BURST_INCR);
      issue(0, txn);
    end
    wait_idle(0, 40000);
    record_headers = 0;
  endtask

  // a read request header of node A arrives at node B with has_mask and its two mask slots
  task automatic test_read_has_mask();
    string what;
    what = "read_has_mask";
    for (int round = 0; round < 3; round++) begin
      acg_tb_txn txn;
      longint unsigned addr;
      int unsigned len;
      int unsigned size;
      int unsigned done_before;
      addr = REMOTE_BASE[1] + 64'h6_0000 + 64'h100 * round + (round == 1 ? 64'h40 : 64'h0);
      len = round == 0 ? 1 : 0;
      size = round == 1 ? 6 : 7;
      wait_idle(0, 20000);
      repeat (200) @(posedge clk);
      done_before = g_node[1].u_chan.mask_reads_done;
      g_node[1].u_chan.mask_read_addr = ADDR_W'(addr);
      g_node[1].u_chan.mask_read_armed = 1;
      txn = g_node[0].u_mgr.make_read(round, addr, len, size, BURST_INCR);
      // a flag that does not fit the opcode is answered with SLVERR
      txn.must_fail = 1;
      issue(0, txn);
      wait_idle(0, 20000);
      g_node[1].u_chan.mask_read_armed = 0;
      tb_check(g_node[1].u_chan.mask_reads_done == done_before + 1,
               $sformatf("%s round %0d: the read header was not given has_mask", what, round));
      tb_check(txn.rresp.size() == len + 1,
               $sformatf("%s round %0d: %0d of %0d R beats", what, round, txn.rresp.size(),
                         len + 1));
    end
    expect_irq(1, 32'd1 << IRQ_SLVERR, what);
    traffic_after(plusarg_int("traffic", 100));
  endtask

  // node B's manager port as its local memory sees it, by 256-byte block
  typedef enum int {
    LOCAL_AR,
    LOCAL_R_LAST,
    LOCAL_AW,
    LOCAL_B
  } local_kind_e;

  typedef struct {
    longint unsigned cycle;
    local_kind_e kind;
    int unsigned id;
    longint unsigned block;
  } local_event_t;

  localparam int unsigned LOCAL_IDS = 1 << M_ID_W;
  localparam int unsigned LOCAL_READ_LAST = MID_READ_BASE + IBC_IRT_ENTRIES - 1;
  localparam int unsigned LOCAL_ATOMIC_LAST = MID_ATOMIC_BASE + ATOMIC_POOL - 1;
  localparam int unsigned LOCAL_WAIT = 3000;

  bit local_watch;
  local_event_t local_events[$];
  longint unsigned local_write_blocks[LOCAL_IDS][$];
  longint unsigned local_read_blocks[LOCAL_IDS];
  int unsigned local_reads_open_max;

  initial begin
    local_watch = 0;
    local_reads_open_max = 0;
  end

  function automatic void local_log(local_kind_e kind, int unsigned id, longint unsigned block);
    local_event_t seen;
    seen.cycle = cycle;
    seen.kind = kind;
    seen.id = id;
    seen.block = block;
    local_events.push_back(seen);
  endfunction

  always @(posedge clk) begin
    if (local_watch && rst_n[1]) begin
      if (g_node[1].m_arvalid && g_node[1].m_arready) begin
        local_read_blocks[g_node[1].m_arid] = 64'(g_node[1].m_araddr) >> BLOCK_OFS_W;
        local_log(LOCAL_AR, g_node[1].m_arid, 64'(g_node[1].m_araddr) >> BLOCK_OFS_W);
      end
      if (g_node[1].m_rvalid && g_node[1].m_rready && g_node[1].m_rlast)
        local_log(LOCAL_R_LAST, g_node[1].m_rid, local_read_blocks[g_node[1].m_rid]);
      if (g_node[1].m_awvalid && g_node[1].m_awready) begin
        local_write_blocks[g_node[1].m_awid].push_back(64'(g_node[1].m_awaddr) >> BLOCK_OFS_W);
        local_log(LOCAL_AW, g_node[1].m_awid, 64'(g_node[1].m_awaddr) >> BLOCK_OFS_W);
      end
      if (g_node[1].m_bvalid && g_node[1].m_bready &&
          local_write_blocks[g_node[1].m_bid].size() != 0)
        local_log(LOCAL_B, g_node[1].m_bid, local_write_blocks[g_node[1].m_bid].pop_front());
      if (g_node[1].u_mem.open_reads > local_reads_open_max)
        local_reads_open_max = g_node[1].u_mem.open_reads;
    end
  end

  function automatic void local_start();
    local_events = {};
    foreach (local_write_blocks[id]) local_write_blocks[id] = {};
    local_reads_open_max = g_node[1].u_mem.open_reads;
    local_watch = 1;
  endfunction

  // first handshake of a kind on a block at or after a cycle, by an ID in a range
  function automatic longint unsigned local_first(local_kind_e kind, longint unsigned block,
                                                  int unsigned id_low, int unsigned id_high,
                                                  longint unsigned after);
    foreach (local_events[i])
      if (local_events[i].kind == kind && local_events[i].block == block &&
          local_events[i].id >= id_low && local_events[i].id <= id_high &&
          local_events[i].cycle >= after)
        return local_events[i].cycle;
    return NEVER;
  endfunction

  task automatic local_wait(local_kind_e kind, longint unsigned block, int unsigned id_low,
                            int unsigned id_high, longint unsigned after, string what,
                            output longint unsigned seen);
    longint unsigned start;
    start = cycle;
    seen = local_first(kind, block, id_low, id_high, after);
    while (seen == NEVER && cycle - start < LOCAL_WAIT) begin
      @(posedge clk);
      seen = local_first(kind, block, id_low, id_high, after);
    end
    if (seen == NEVER)
      tb_error($sformatf("%s: no %s on block %h at node B's memory within %0d cycles", what,
                         kind.name(), block << BLOCK_OFS_W, LOCAL_WAIT));
  endtask

  task automatic local_wait_writes(int unsigned count, string what);
    longint unsigned start;
    start = cycle;
    while (g_node[1].u_mem.writes_seen < count && cycle - start < LOCAL_WAIT) @(posedge clk);
    tb_check(g_node[1].u_mem.writes_seen >= count,
             $sformatf("%s: the write data did not reach node B's memory", what));
  endtask

  // request headers of node A that reached node B after a cycle, inside an address range
  function automatic int unsigned requests_at_b(longint unsigned low, longint unsigned high,
                                                longint unsigned after);
    int unsigned count;
    count = 0;
    foreach (hdr_events[k])
      if (hdr_events[k].monitor == 3 && hdr_events[k].opcode < SPEC_OP_READ_RESP &&
          hdr_events[k].cycle > after && hdr_events[k].addr >= ADDR_W'(low) &&
          hdr_events[k].addr <= ADDR_W'(high))
        count++;
    return count;
  endfunction

  task automatic wait_requests_at_b(longint unsigned low, longint unsigned high,
                                    longint unsigned after, int unsigned count, string what);
    longint unsigned start;
    start = cycle;
    while (requests_at_b(low, high, after) < count && cycle - start < LOCAL_WAIT) @(posedge clk);
    tb_check(requests_at_b(low, high, after) == count,
             $sformatf("%s: %0d of %0d requests reached node B", what,
                       requests_at_b(low, high, after), count));
  endtask

  // node A reset alone while node B's memory holds a request of the old session. A link that
  // is not up in time is let go by the memory's answer, so that the test can go on.
  task automatic old_session_relink(string what, output longint unsigned reset_cycle);
    int unsigned rises[2];
    bit in_time;
    rises[0] = link_rises[0];
    rises[1] = link_rises[1];
    recovery_peer_reset(reset_cycle);
    recovery_relink(reset_cycle, rises[0], rises[1], what, in_time);
    if (!in_time) begin
      g_node[1].u_mem.hold_range = 0;
      wait_relink(rises[0], rises[1], 40000, {what, " after the memory answered"});
    end
    recovery_check_gaps(what);
    tb_check(link_rises[0] - rises[0] == 1 && link_rises[1] - rises[1] == 1,
             $sformatf("%s: link came up %0d times on node A and %0d on node B", what,
                       link_rises[0] - rises[0], link_rises[1] - rises[1]));
    expect_irq(1, 32'd1 << IRQ_PEER_RESET, what);
    g_node[0].u_mgr.hold = 0;
  endtask

  // the new request's AR or AW at node B's memory, from a cycle on
  function automatic longint unsigned fresh_at_memory(bit read, longint unsigned block,
                                                      int unsigned write_id,
                                                      longint unsigned after);
    if (read) return local_first(LOCAL_AR, block, MID_READ_BASE, LOCAL_READ_LAST, after);
    return local_first(LOCAL_AW, block, write_id, write_id, after);
  endfunction

  localparam longint unsigned OLD_ORDER_OFFSET = 64'h65_0000;
  localparam longint unsigned OLD_ADMIT_OFFSET = 64'h66_0000;
  localparam int unsigned OLD_LATENCY = 40;
  localparam int unsigned OLD_HOLD = 400;
  localparam int unsigned OLD_ADMIT_LIMIT = 4;

  // a write or atomic of node A still open at node B's memory when node A is reset; the next
  // request of node A to its block must not reach the memory before the old one is answered
  task automatic test_peer_reset_block_order();
    int unsigned write_id;
    knobs_set_by_test(test_label, "mem_lat_min mem_lat_max");
    write_id = MID_WRITE_BASE + node_ids[0];
    g_node[1].u_mem.latency_min = OLD_LATENCY;
    g_node[1].u_mem.latency_max = OLD_LATENCY;
    apb_write(1, REG_CTRL_INTERVAL, RECOVERY_CTRL_INTERVAL);
    watch_links();
    local_start();
    for (int round = 0; round < 3; round++) begin
      string what;
      longint unsigned addr;
      longint unsigned block;
      longint unsigned reset_cycle;
      longint unsigned seen;
      longint unsigned old_request;
      longint unsigned old_answer;
      longint unsigned new_request;
      int unsigned writes_before;
      int unsigned mismatches;
      bit new_is_read;
      string new_kind;
      acg_tb_txn old;
      acg_tb_txn fresh;
      addr = REMOTE_BASE[1] + OLD_ORDER_OFFSET + 64'h1000 * round;
      block = addr >> BLOCK_OFS_W;
      new_is_read = round == 2;
      hdr_events = {};
      record_headers = 1;
      g_node[1].u_mem.hold_low = NEVER;
      g_node[1].u_mem.hold_high = 0;
      g_node[1].u_mem.hold_range = 1;
      writes_before = g_node[1].u_mem.writes_seen;

      // the old request, held at node B's memory
      case (round)
        0: begin
          what = "atomic held at its B";
          old = g_node[0].u_mgr.make_atomic(40, addr + 8 * ($urandom % 32), 3, ATOP_LOAD_ADD,
                                            {64'd0, $urandom | 32'h1, $urandom}, '0);
          issue(0, old);
          local_wait(LOCAL_AR, block, MID_ATOMIC_BASE, LOCAL_ATOMIC_LAST, 0, what, seen);
          // the exclusive read is answered, and the B of the write after it is held
          g_node[1].u_mem.hold_low = addr;
          g_node[1].u_mem.hold_high = addr + 64'hFF;
          local_wait_writes(writes_before + 1, what);
          old_request = local_first(LOCAL_AW, block, MID_ATOMIC_BASE, LOCAL_ATOMIC_LAST, 0);
        end
        1: begin
          what = "atomic held at its exclusive read";
          g_node[1].u_mem.hold_low = addr;
          g_node[1].u_mem.hold_high = addr + 64'hFF;
          old = g_node[0].u_mgr.make_atomic(41, addr + 8 * ($urandom % 32), 3, ATOP_LOAD_ADD,
                                            {64'd0, $urandom | 32'h1, $urandom}, '0);
          issue(0, old);
          local_wait(LOCAL_AR, block, MID_ATOMIC_BASE, LOCAL_ATOMIC_LAST, 0, what, seen);
          old_request = seen;
        end
        default: begin
          what = "write held at its B";
          g_node[1].u_mem.hold_low = addr;
          g_node[1].u_mem.hold_high = addr + 64'hFF;
          old = g_node[0].u_mgr.make_write(1, addr, 1, 7, BURST_INCR, 0);
          issue(0, old);
          local_wait_writes(writes_before + 1, what);
          old_request = local_first(LOCAL_AW, block, write_id, write_id, 0);
        end
      endcase
      repeat (200) @(posedge clk);
      tb_check(old_request != NEVER, $sformatf("%s: the old request is not at node B's memory",
                                               what));
      tb_check(local_first(LOCAL_B, block, 0, LOCAL_IDS - 1, 0) == NEVER &&
               (round != 1 || local_first(LOCAL_R_LAST, block, 0, LOCAL_IDS - 1, 0) == NEVER),
               $sformatf("%s: node B's memory answered the old request before the reset", what));

      old_session_relink(what, reset_cycle);

      // the new request of the same source to the same block waits for the old one
      if (new_is_read) begin
        new_kind = "read";
        fresh = g_node[0].u_mgr.make_read(3, addr, 1, 7, BURST_INCR);
      end else begin
        new_kind = "write";
        fresh = g_node[0].u_mgr.make_write(2, addr, 1, 7, BURST_INCR, 0);
      end
      issue(0, fresh);
      wait_requests_at_b(addr, addr + 64'hFF, reset_cycle, 1, what);
      repeat (OLD_HOLD) @(posedge clk);
      seen = fresh_at_memory(new_is_read, block, write_id, reset_cycle);
      tb_check(seen == NEVER, $sformatf("%s: the new %s reached node B's memory at %0d, %s", what,
                                        new_kind, seen, "while the old request was held"));

      // the memory answers the old request, and the new one follows
      g_node[1].u_mem.hold_range = 0;
      if (new_is_read)
        local_wait(LOCAL_B, block, write_id, write_id, reset_cycle, what, old_answer);
      else
        local_wait(LOCAL_B, block, MID_ATOMIC_BASE, LOCAL_ATOMIC_LAST, reset_cycle, what,
                   old_answer);
      wait_idle(0, 20000);
      new_request = fresh_at_memory(new_is_read, block, write_id, reset_cycle);
      $display("FIGURE block_order %s: old request %0d, reset %0d, old answer %0d, new %s %0d",
               what, old_request, reset_cycle, old_answer, new_kind, new_request);
      tb_check(new_request != NEVER,
               $sformatf("%s: the new %s never reached node B's memory", what, new_kind));
      tb_check(old_answer == NEVER || new_request == NEVER || new_request > old_answer,
               $sformatf("%s: the new %s reached node B's memory at %0d, %s %0d", what, new_kind,
                         new_request, "before the old answer at", old_answer));
      if (round == 1)
        tb_check(local_first(LOCAL_AW, block, MID_ATOMIC_BASE, LOCAL_ATOMIC_LAST, reset_cycle) !=
                 NEVER, $sformatf("%s: the old atomic did not write after the reset", what));

      // a write that followed the old atomic holds the whole block
      if (!new_is_read) begin
        mismatches = 0;
        for (int i = 0; i < 256; i++)
          if (memories[1].peek(addr + i) != fresh.wdata[i/128][(i%128)*8+:8]) mismatches++;
        tb_check(mismatches == 0, $sformatf("%s: %0d bytes of the block are not the new write's",
                                            what, mismatches));
      end else begin
        fresh = g_node[0].u_mgr.make_write(2, addr, 1, 7, BURST_INCR, 0);
        issue(0, fresh);
        wait_idle(0, 20000);
      end
      repeat (500) @(posedge clk);
      recovery_check_responses(what);
      record_headers = 0;
      recovery_watch = 0;
    end
    local_watch = 0;
    g_node[1].u_mem.hold_low = NEVER;
    g_node[1].u_mem.hold_high = 0;
    stop_watching();
  endtask

  // reads of node A open at node B's memory when node A is reset keep their place in its
  // admission count, so no new read of node A reaches the memory while the limit is full
  task automatic test_peer_reset_admit_count();
    string what;
    int unsigned source;
    int unsigned reads_before;
    int unsigned issued_early;
    int unsigned open_before;
    longint unsigned base;
    longint unsigned reset_cycle;
    knobs_set_by_test(test_label, "mem_lat_min mem_lat_max");
    what = "admit_count";
    source = node_ids[0];
    base = REMOTE_BASE[1] + OLD_ADMIT_OFFSET;
    g_node[1].u_mem.latency_min = OLD_LATENCY;
    g_node[1].u_mem.latency_max = OLD_LATENCY;
    apb_write(1, REG_CTRL_INTERVAL, RECOVERY_CTRL_INTERVAL);
    apb_write(1, REG_ADMIT_LIMIT + 12'(4 * source), OLD_ADMIT_LIMIT);
    watch_links();
    hdr_events = {};
    record_headers = 1;
    local_start();
    g_node[1].u_mem.hold_low = base;
    g_node[1].u_mem.hold_high = base + 64'hFFF;
    g_node[1].u_mem.hold_range = 1;
    reads_before = g_node[1].u_mem.reads_seen;

    // the limit fills at node B's memory, and two more reads wait for admission
    for (int i = 0; i < int'(OLD_ADMIT_LIMIT) + 2; i++) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_read(i, base + 64'h100 * i, 1, 7, BURST_INCR);
      issue(0, txn);
    end
    wait_requests_at_b(base, base + 64'h7FF, 0, OLD_ADMIT_LIMIT + 2, what);
    repeat (OLD_HOLD) @(posedge clk);
    open_before = g_node[1].u_mem.open_reads;
    tb_check(open_before == OLD_ADMIT_LIMIT &&
             g_node[1].u_mem.reads_seen - reads_before == OLD_ADMIT_LIMIT,
             $sformatf("%s: %0d reads open at node B's memory before the reset, limit %0d", what,
                       open_before, OLD_ADMIT_LIMIT));

    old_session_relink(what, reset_cycle);

    // new reads of the same source while the old ones are still held
    for (int i = 0; i < int'(OLD_ADMIT_LIMIT); i++) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_read(i, base + 64'h800 + 64'h100 * i, 1, 7, BURST_INCR);
      issue(0, txn);
    end
    wait_requests_at_b(base + 64'h800, base + 64'hFFF, reset_cycle, OLD_ADMIT_LIMIT, what);
    repeat (OLD_HOLD) @(posedge clk);
    issued_early = g_node[1].u_mem.reads_seen - reads_before - OLD_ADMIT_LIMIT;
    $display("FIGURE admit_count source %0d limit %0d: %0d reads open, %0d new ones issued %s",
             source, OLD_ADMIT_LIMIT, g_node[1].u_mem.open_reads, issued_early,
             "while they were held");
    tb_check(g_node[1].u_mem.open_reads == OLD_ADMIT_LIMIT + issued_early,
             $sformatf("%s: %0d reads open at node B's memory, %0d expected", what,
                       g_node[1].u_mem.open_reads, OLD_ADMIT_LIMIT + issued_early));
    tb_check(issued_early == 0,
             $sformatf("%s: %0d new reads issued past ADMIT_LIMIT %0d while %0d old ones were open",
                       what, issued_early, OLD_ADMIT_LIMIT, open_before));

    // the old reads are answered, then the new ones are issued within the limit
    g_node[1].u_mem.hold_range = 0;
    wait_idle(0, 20000);
    repeat (500) @(posedge clk);
    local_watch = 0;
    $display("FIGURE admit_count reads open at node B's memory: at most %0d, %0d issued in all",
             local_reads_open_max, g_node[1].u_mem.reads_seen - reads_before);
    tb_check(local_reads_open_max <= OLD_ADMIT_LIMIT,
             $sformatf("%s: %0d reads open at node B's memory, ADMIT_LIMIT %0d", what,
                       local_reads_open_max, OLD_ADMIT_LIMIT));
    tb_check(g_node[1].u_mem.reads_seen - reads_before == 2 * OLD_ADMIT_LIMIT,
             $sformatf("%s: %0d reads reached node B's memory, %0d expected", what,
                       g_node[1].u_mem.reads_seen - reads_before, 2 * OLD_ADMIT_LIMIT));
    recovery_check_responses(what);
    apb_write(1, REG_ADMIT_LIMIT + 12'(4 * source), 128);
    g_node[1].u_mem.hold_low = NEVER;
    g_node[1].u_mem.hold_high = 0;
    record_headers = 0;
    recovery_watch = 0;
    stop_watching();
  endtask

  localparam longint unsigned OLD_WRITE_ADMIT_OFFSET = 64'h67_0000;

  // most requests of one source open at node B's memory at once, from the handshakes logged:
  // a write from its AW to its B, a read from its AR to its last R beat, and an atomic from its
  // exclusive AR to the B of its write. Answers of a cycle count before its new requests.
  function automatic int unsigned local_open_max(int unsigned write_id);
    int open;
    int most;
    int unsigned first;
    open = 0;
    most = 0;
    first = 0;
    while (first < local_events.size()) begin
      int unsigned last;
      last = first;
      while (last + 1 < local_events.size() &&
             local_events[last+1].cycle == local_events[first].cycle)
        last++;
      for (int pass = 0; pass < 2; pass++) begin
        for (int unsigned i = first; i <= last; i++) begin
          local_event_t seen;
          bit is_read;
          bit is_atomic;
          bit is_write;
          seen = local_events[i];
          is_read = seen.id >= MID_READ_BASE && seen.id <= LOCAL_READ_LAST;
          is_atomic = seen.id >= MID_ATOMIC_BASE && seen.id <= LOCAL_ATOMIC_LAST;
          is_write = seen.id == write_id;
          if (pass == 0 && ((seen.kind == LOCAL_R_LAST && is_read) ||
                            (seen.kind == LOCAL_B && (is_write || is_atomic))))
            open--;
          if (pass == 1 && ((seen.kind == LOCAL_AR && (is_read || is_atomic)) ||
                            (seen.kind == LOCAL_AW && is_write)))
            open++;
        end
        if (open > most) most = open;
      end
      first = last + 1;
    end
    return most < 0 ? 0 : most;
  endfunction

  // AR and AW handshakes at node B's memory on the blocks of an address range, after a cycle
  function automatic int unsigned local_requests(longint unsigned low, longint unsigned high,
                                                 longint unsigned after);
    int unsigned count;
    count = 0;
    foreach (local_events[i])
      if ((local_events[i].kind == LOCAL_AR || local_events[i].kind == LOCAL_AW) &&
          local_events[i].cycle > after && local_events[i].block >= (low >> BLOCK_OFS_W) &&
          local_events[i].block <= (high >> BLOCK_OFS_W))
        count++;
    return count;
  endfunction

  // writes of node A open at node B's memory when node A is reset keep their place in its
  // admission count, and so do atomics in a second round; no new request of node A reaches
  // the memory while the limit is full of them
  task automatic test_peer_reset_admit_writes();
    int unsigned source;
    int unsigned write_id;
    knobs_set_by_test(test_label, "mem_lat_min mem_lat_max");
    source = node_ids[0];
    write_id = MID_WRITE_BASE + source;
    g_node[1].u_mem.latency_min = OLD_LATENCY;
    g_node[1].u_mem.latency_max = OLD_LATENCY;
    apb_write(1, REG_CTRL_INTERVAL, RECOVERY_CTRL_INTERVAL);
    apb_write(1, REG_ADMIT_LIMIT + 12'(4 * source), OLD_ADMIT_LIMIT);
    watch_links();
    for (int round = 0; round < 2; round++) begin
      string what;
      bit atomics;
      longint unsigned base;
      longint unsigned reset_cycle;
      int unsigned writes_before;
      int unsigned reads_before;
      int unsigned exclusive_before;
      int unsigned held;
      int unsigned answered;
      int unsigned issued_early;
      int unsigned open_most;
      int unsigned new_same_kind;
      int unsigned new_reads;
      atomics = round == 1;
      what = atomics ? "admit_atomics" : "admit_writes";
      base = REMOTE_BASE[1] + OLD_WRITE_ADMIT_OFFSET + 64'h1_0000 * round;
      hdr_events = {};
      record_headers = 1;
      local_start();
      g_node[1].u_mem.hold_low = base;
      g_node[1].u_mem.hold_high = base + 64'hFFF;
      g_node[1].u_mem.hold_range = 1;
      writes_before = g_node[1].u_mem.writes_seen;
      reads_before = g_node[1].u_mem.reads_seen;
      exclusive_before = g_node[1].u_mem.exclusive_reads;

      // the limit fills at node B's memory, and two more wait for admission; a write is held
      // at its B, an atomic at the data of its exclusive read
      for (int i = 0; i < int'(OLD_ADMIT_LIMIT) + 2; i++) begin
        acg_tb_txn txn;
        if (atomics)
          txn = g_node[0].u_mgr.make_atomic(40 + i, base + 64'h100 * i + 8 * ($urandom % 32), 3,
                                            ATOP_LOAD_ADD, {64'd0, $urandom, $urandom}, '0);
        else txn = g_node[0].u_mgr.make_write(i, base + 64'h100 * i, 1, 7, BURST_INCR, 0);
        issue(0, txn);
      end
      wait_requests_at_b(base, base + 64'h7FF, 0, OLD_ADMIT_LIMIT + 2, what);
      repeat (OLD_HOLD) @(posedge clk);
      held = atomics ? g_node[1].u_mem.exclusive_reads - exclusive_before :
          g_node[1].u_mem.writes_seen - writes_before;
      tb_check(held == OLD_ADMIT_LIMIT && local_open_max(write_id) == OLD_ADMIT_LIMIT,
               $sformatf("%s: %0d requests held at node B's memory before the reset, limit %0d",
                         what, held, OLD_ADMIT_LIMIT));
      answered = 0;
      foreach (local_events[i])
        if (local_events[i].kind == LOCAL_B || local_events[i].kind == LOCAL_R_LAST) answered++;
      tb_check(answered == 0,
               $sformatf("%s: node B's memory answered %0d old requests before the reset", what,
                         answered));

      old_session_relink(what, reset_cycle);

      // new requests of the same source, of the same kind and reads, while the old ones are held
      new_same_kind = 0;
      new_reads = 0;
      for (int i = 0; i < int'(OLD_ADMIT_LIMIT); i++) begin
        acg_tb_txn txn;
        longint unsigned addr;
        addr = base + 64'h800 + 64'h100 * i;
        if (i % 2 == 1) begin
          txn = g_node[0].u_mgr.make_read(16 + i, addr, 1, 7, BURST_INCR);
          new_reads++;
        end else if (atomics) begin
          txn = g_node[0].u_mgr.make_atomic(50 + i, addr + 8 * ($urandom % 32), 3, ATOP_LOAD_ADD,
                                            {64'd0, $urandom, $urandom}, '0);
          new_same_kind++;
        end else begin
          txn = g_node[0].u_mgr.make_write(8 + i, addr, 1, 7, BURST_INCR, 0);
          new_same_kind++;
        end
        issue(0, txn);
      end
      wait_requests_at_b(base + 64'h800, base + 64'hFFF, reset_cycle, OLD_ADMIT_LIMIT, what);
      repeat (OLD_HOLD) @(posedge clk);
      issued_early = local_requests(base + 64'h800, base + 64'hFFF, reset_cycle);
      $display("FIGURE %s source %0d limit %0d: %0d old requests held, %0d new ones issued %s",
               what, source, OLD_ADMIT_LIMIT, held, issued_early, "while they were held");
      tb_check(issued_early == 0,
               $sformatf("%s: %0d new requests issued past ADMIT_LIMIT %0d while %0d old ones %s",
                         what, issued_early, OLD_ADMIT_LIMIT, held, "were open"));

      // the old requests are answered, then the new ones are issued within the limit
      g_node[1].u_mem.hold_range = 0;
      wait_idle(0, 20000);
      repeat (500) @(posedge clk);
      local_watch = 0;
      open_most = local_open_max(write_id);
      $display("FIGURE %s requests of source %0d open at node B's memory: at most %0d", what,
               source, open_most);
      tb_check(open_most <= OLD_ADMIT_LIMIT,
               $sformatf("%s: %0d requests of source %0d open at node B's memory, %s %0d", what,
                         open_most, source, "ADMIT_LIMIT", OLD_ADMIT_LIMIT));
      if (atomics)
        tb_check(g_node[1].u_mem.exclusive_reads - exclusive_before ==
                     OLD_ADMIT_LIMIT + new_same_kind,
                 $sformatf("%s: %0d exclusive reads at node B's memory, %0d expected", what,
                           g_node[1].u_mem.exclusive_reads - exclusive_before,
                           OLD_ADMIT_LIMIT + new_same_kind));
      tb_check(g_node[1].u_mem.writes_seen - writes_before == OLD_ADMIT_LIMIT + new_same_kind,
               $sformatf("%s: %0d writes reached node B's memory, %0d expected", what,
                         g_node[1].u_mem.writes_seen - writes_before,
                         OLD_ADMIT_LIMIT + new_same_kind));
      tb_check(g_node[1].u_mem.reads_seen - reads_before -
                   (g_node[1].u_mem.exclusive_reads - exclusive_before) == new_reads,
               $sformatf("%s: %0d plain reads reached node B's memory, %0d expected", what,
                         g_node[1].u_mem.reads_seen - reads_before -
                         (g_node[1].u_mem.exclusive_reads - exclusive_before), new_reads));
      recovery_check_responses(what);
      record_headers = 0;
      recovery_watch = 0;
    end
    apb_write(1, REG_ADMIT_LIMIT + 12'(4 * source), 128);
    g_node[1].u_mem.hold_low = NEVER;
    g_node[1].u_mem.hold_high = 0;
    stop_watching();
  endtask

  `ACG_TB_TEST(test_name == "peer_reset_admit_zero", "",
               test_peer_reset_admit_zero();)
  `ACG_TB_TEST(test_name == "peer_reset_held_reads", "",
               test_peer_reset_held_reads();)
  `ACG_TB_TEST(test_name == "peer_reset_last_flit", "",
               test_peer_reset_last_flit();)
  `ACG_TB_TEST(test_name == "rsp_data_grant_small", "",
               test_rsp_data_grant_small();)
  `ACG_TB_TEST(test_name == "read_has_mask", {"traffic ", RANDOM_TRAFFIC_KNOBS},
               test_read_has_mask();)
  `ACG_TB_TEST(test_name == "peer_reset_block_order", "",
               test_peer_reset_block_order();)
  `ACG_TB_TEST(test_name == "peer_reset_admit_count", "",
               test_peer_reset_admit_count();)
  `ACG_TB_TEST(test_name == "peer_reset_admit_writes", "",
               test_peer_reset_admit_writes();)
