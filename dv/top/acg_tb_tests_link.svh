  `define ACG_TB_ON_NODE(NODE, STMT) \
    if ((NODE) == 0) g_node[0].STMT; \
    else g_node[1].STMT;
  `define ACG_TB_NODE_VALUE(NODE, EXPR) ((NODE) == 0 ? g_node[0].EXPR : g_node[1].EXPR)

  // link state read from STATUS on both nodes
  int unsigned link_rises[2];
  int unsigned link_falls[2];
  bit link_seen_up[2];
  bit link_poll_hold[2];
  bit link_watching;

  task automatic poll_link(int node);
    logic [31:0] status;
    bit error;
    while (link_watching) begin
      if (!link_poll_hold[node]) begin
        apb_access(node, 1'b0, REG_STATUS, '0, status, error);
        if (status[0] && !link_seen_up[node]) link_rises[node]++;
        if (!status[0] && link_seen_up[node]) link_falls[node]++;
        link_seen_up[node] = status[0];
      end
      repeat (8) @(posedge clk);
    end
  endtask

  task automatic watch_links();
    link_watching = 1;
    for (int node = 0; node < 2; node++) begin
      link_rises[node] = 0;
      link_falls[node] = 0;
      link_seen_up[node] = 1;
      link_poll_hold[node] = 0;
    end
    fork
      poll_link(0);
      poll_link(1);
    join_none
  endtask

  task automatic stop_watching();
    link_watching = 0;
    repeat (16) @(posedge clk);
  endtask

  // the poller leaves the APB port of a node free, for an access in a chosen cycle
  task automatic pause_poll(int node);
    link_poll_hold[node] = 1;
    repeat (2) @(posedge clk);
    while (`ACG_TB_NODE_VALUE(node, u_apb.busy)) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic resume_poll(int node);
    link_poll_hold[node] = 0;
  endtask

  // both nodes seen to come up again after the given counts of rises
  task automatic wait_relink(int unsigned rises_a, int unsigned rises_b, longint unsigned limit,
                             string what);
    longint unsigned start;
    start = cycle;
    while (!(link_rises[0] > rises_a && link_rises[1] > rises_b && link_seen_up[0] &&
             link_seen_up[1])) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        tb_error($sformatf("%s: link not down and up again within %0d cycles (rises %0d %0d)",
                           what, limit, link_rises[0], link_rises[1]));
        return;
      end
    end
    $display("[%0d] %s: link up again on both nodes", cycle, what);
  endtask

  // requests open or accepted from now on may end in SLVERR
  task automatic fault_begin(int node);
    fault_window[node] = 1;
    `ACG_TB_ON_NODE(node, u_mgr.mark_may_fail())
  endtask

  task automatic fault_end(int node);
    fault_window[node] = 0;
  endtask

  // required error events, which are then cleared
  task automatic expect_irq(int node, logic [31:0] required, string what);
    logic [31:0] status;
    bit error;
    apb_access(node, 1'b0, REG_IRQ_STATUS, '0, status, error);
    $display("[%0d] %s: node %0d IRQ_STATUS %h", cycle, what, node, status);
    tb_check(!error && (status & required) == required,
             $sformatf("%s: node %0d IRQ_STATUS %h, expected bits %h set", what, node, status,
                       required));
    if (status != 0) apb_write(node, REG_IRQ_STATUS, status);
  endtask

  task automatic set_both(logic [11:0] addr, logic [31:0] value);
    fork
      apb_write(0, addr, value);
      apb_write(1, addr, value);
    join
  endtask

  // channel knobs that the common configuration does not set
  task automatic link_knobs();
    `define ACG_TB_LINK_KNOBS(N) \
      g_node[N].u_chan.init_drop_pct = plusarg_int("init_drop", 0); \
      g_node[N].u_chan.init_dup_pct = plusarg_int("init_dup", 0); \
      g_node[N].u_chan.field_pct = plusarg_int("field", 0); \
      g_node[N].u_chan.credit_loss_pct = plusarg_int("credit_loss", 0); \
      g_node[N].u_chan.credit_loss_payload = plusarg_int("credit_loss_payload", 0) != 0;
    `ACG_TB_LINK_KNOBS(0)
    `ACG_TB_LINK_KNOBS(1)
    `undef ACG_TB_LINK_KNOBS
  endtask

  function automatic void report_channels();
    for (int into = 0; into < 2; into++) begin
      string name;
      name = into == 0 ? "A" : "B";
      $display("FIGURE channel_into_%s flits %0d dropped %0d duplicated %0d fec %0d flipped %0d",
               name, `ACG_TB_NODE_VALUE(into, u_chan.flits_in),
               `ACG_TB_NODE_VALUE(into, u_chan.flits_dropped),
               `ACG_TB_NODE_VALUE(into, u_chan.flits_duplicated),
               `ACG_TB_NODE_VALUE(into, u_chan.flits_fec),
               `ACG_TB_NODE_VALUE(into, u_chan.flits_flipped));
      $display("FIGURE channel_into_%s flips link header %0d slot map %0d txn header %0d crc %0d",
               name, `ACG_TB_NODE_VALUE(into, u_chan.field_flips[0]),
               `ACG_TB_NODE_VALUE(into, u_chan.field_flips[1]),
               `ACG_TB_NODE_VALUE(into, u_chan.field_flips[2]),
               `ACG_TB_NODE_VALUE(into, u_chan.field_flips[3]));
      $display("FIGURE channel_into_%s malformed %0d truncated %0d init %0d dropped %0d dup %0d",
               name, `ACG_TB_NODE_VALUE(into, u_chan.malformed_count),
               `ACG_TB_NODE_VALUE(into, u_chan.flits_truncated),
               `ACG_TB_NODE_VALUE(into, u_chan.init_in),
               `ACG_TB_NODE_VALUE(into, u_chan.init_dropped),
               `ACG_TB_NODE_VALUE(into, u_chan.init_duplicated));
      $display("FIGURE sender_into_%s fresh %0d replayed %0d replay_runs %0d replay_wraps %0d",
               name, `ACG_TB_NODE_VALUE(into, u_chan.fresh_flits),
               `ACG_TB_NODE_VALUE(into, u_chan.replayed_flits),
               `ACG_TB_NODE_VALUE(into, u_chan.replay_runs),
               `ACG_TB_NODE_VALUE(into, u_chan.replay_wraps));
      $display("FIGURE sender_into_%s nak_changes %0d credit_changes %0d, receiver crc_bad %0d",
               name, `ACG_TB_NODE_VALUE(into, u_chan.nak_changes),
               `ACG_TB_NODE_VALUE(into, u_chan.credit_changes),
               `ACG_TB_NODE_VALUE(into, u_mon_rx.crc_bad));
    end
  endfunction

  // both nodes start again from reset with new request credit grants
  task automatic relink_with_grants(int unsigned headers, int unsigned granules);
    hold_reset(1, 1, 16);
    g_node[0].u_mgr.reset_state();
    g_node[1].u_mgr.reset_state();
    set_both(REG_GRANT_REQ_HDR, headers);
    set_both(REG_GRANT_REQ_DATA, granules);
    bring_up();
  endtask

  // sequence numbers wrap while a replay runs, in both directions
  task automatic test_seq_wrap();
    int unsigned target;
    target = (1 << SEQ_W) + plusarg_int("past_wrap", 400);
    // node A loses fresh flit 4090 and, during the replay, flit 4094 once more
    g_node[1].u_chan.add_drop(12'd4090, 0, 1);
    g_node[1].u_chan.add_replay_drop(12'd4094, 1);
    // node B's flit 4093 arrives with a bad CRC
    g_node[0].u_chan.add_corrupt(12'd4093, 0, 1);
    fork
      for (int unsigned i = 0; g_node[1].u_chan.fresh_flits < target; i++) begin
        acg_tb_txn txn;
        longint unsigned addr;
        addr = REMOTE_BASE[1] + 64'h100 * (i % 256);
        if (i % 2 == 0) txn = g_node[0].u_mgr.make_write(i % 8, addr, 1, 7, BURST_INCR, 0);
        else txn = g_node[0].u_mgr.make_read(8 + i % 8, addr, 1, 7, BURST_INCR);
        issue(0, txn);
      end
      for (int unsigned i = 0; g_node[0].u_chan.fresh_flits < target; i++) begin
        acg_tb_txn txn;
        txn = g_node[1].u_mgr.make_read(i % 8, REMOTE_BASE[0] + 64'h100 * (i % 256), 1, 7,
                                        BURST_INCR);
        issue(1, txn);
      end
    join
    wait_idle(0, 40000);
    wait_idle(1, 40000);
    report_channels();
    tb_check(g_node[1].u_chan.directives_left() == 0 && g_node[0].u_chan.directives_left() == 0,
             "seq_wrap: an aimed drop or corruption never met its flit");
    tb_check(g_node[1].u_chan.replay_wraps != 0,
             "seq_wrap: no replay of node A crossed sequence 4095 to 0");
    tb_check(g_node[0].u_chan.replay_wraps != 0,
             "seq_wrap: no replay of node B crossed sequence 4095 to 0");
    tb_check(g_node[1].u_chan.replay_runs >= 2, "seq_wrap: node A did not restart its replay");
  endtask

  // credit returns lost in damaged flits with small grants, in bursts with quiet gaps
  task automatic test_credit_loss();
    int unsigned rounds;
    rounds = plusarg_int("rounds", 12);
    g_node[0].u_chan.credit_loss_pct = 0;
    g_node[1].u_chan.credit_loss_pct = 0;
    relink_with_grants(plusarg_int("grant_headers", 4), plusarg_int("grant_granules", 2));
    link_knobs();
    for (int unsigned round = 0; round < rounds; round++) begin
      traffic_both(plusarg_int("burst", 16));
      wait_idle(0, 40000);
      wait_idle(1, 40000);
      // the last returns of the burst travel on a quiet link
      repeat (plusarg_int("quiet", 3000)) @(posedge clk);
    end
    report_channels();
    for (int into = 0; into < 2; into++) begin
      int unsigned control_lost;
      int unsigned payload_lost;
      int unsigned blank_lost;
      control_lost = `ACG_TB_NODE_VALUE(into, u_chan.credit_flits_lost[0]);
      payload_lost = `ACG_TB_NODE_VALUE(into, u_chan.credit_flits_lost[1]);
      blank_lost = `ACG_TB_NODE_VALUE(into, u_chan.credit_blank_lost);
      $display("FIGURE credit_returns_lost into node %0d: control %0d payload %0d (blank %0d)",
               into, control_lost, payload_lost, blank_lost);
      tb_check(payload_lost != 0,
               $sformatf("credit_loss: no payload flit with a credit return lost into node %0d",
                         into));
      if (plusarg_int("credit_loss_payload", 0) != 0)
        tb_check(blank_lost != 0,
                 $sformatf("credit_loss: no blank payload flit lost into node %0d", into));
      else
        tb_check(control_lost != 0,
                 $sformatf("credit_loss: no control flit with a credit return lost into node %0d",
                           into));
    end
  endtask

  // responses arrive after their tags timed out; each request is answered once with SLVERR
  task automatic test_tag_timeout();
    int unsigned count;
    int unsigned responses_before;
    longint unsigned start;
    acg_tb_txn late[$];
    knobs_set_by_test(test_label, "mem_lat_min mem_lat_max");
    count = plusarg_int("late", 8);
    apb_write(0, REG_TAG_TIMEOUT, 1);
    g_node[1].u_mem.latency_min = plusarg_int("slow_latency", 3000);
    g_node[1].u_mem.latency_max = plusarg_int("slow_latency", 3000);
    responses_before = g_node[0].u_chan.response_headers;
    for (int i = 0; i < int'(count); i++) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_read(i % 4, REMOTE_BASE[1] + 64'h8000 + 64'h100 * i, 1, 7,
                                      BURST_INCR);
      txn.must_fail = 1;
      late.push_back(txn);
      issue(0, txn);
      txn = g_node[0].u_mgr.make_write(4 + i % 4, REMOTE_BASE[1] + 64'h9000 + 64'h100 * i, 1, 7,
                                       BURST_INCR, i % 2);
      txn.must_fail = 1;
      late.push_back(txn);
      issue(0, txn);
    end
    wait_idle(0, 20000);
    foreach (late[i])
      tb_check(late[i].t_done != NEVER && late[i].t_done < late[i].t_accept + 2000,
               $sformatf("%s: no timeout answer within 2000 cycles", late[i].describe()));

    // the late responses come back and are dropped
    start = cycle;
    while (g_node[0].u_chan.response_headers - responses_before < 2 * count &&
           cycle - start < 20000)
      @(posedge clk);
    tb_check(g_node[0].u_chan.response_headers - responses_before == 2 * count,
             $sformatf("tag_timeout: %0d of %0d late responses seen on the link",
                       g_node[0].u_chan.response_headers - responses_before, 2 * count));
    repeat (500) @(posedge clk);
    $display("FIGURE late_responses %0d, requests answered SLVERR %0d", 2 * count,
             g_node[0].u_mgr.slverr_count);
    expect_irq(0, (32'd1 << IRQ_TAG_TIMEOUT) | (32'd1 << IRQ_LATE_RESPONSE), "tag_timeout");

    // the quarantined tags serve again, with no timeout on a normal round trip
    apb_write(0, REG_TAG_TIMEOUT, 8);
    g_node[1].u_mem.latency_min = 10;
    g_node[1].u_mem.latency_max = 60;
    for (int i = 0; i < int'(count); i++) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_read(i % 4, REMOTE_BASE[1] + 64'h9000 + 64'h100 * i, 1, 7,
                                      BURST_INCR);
      issue(0, txn);
    end
    wait_idle(0, 20000);
    traffic_both(plusarg_int("traffic", 200));
    apb_write(0, REG_TAG_TIMEOUT, 0);
  endtask

  // an AtomicCompare meets a write to the same bytes, from node A itself or from node B's
  // accelerator, and the result must be one of the two serial orders
  task automatic test_compare_race();
    int unsigned rounds;
    bit exclusive;
    int unsigned orders[4];
    rounds = plusarg_int("races", 32);
    exclusive = plusarg_int("excl", 1) != 0;
    foreach (orders[i]) orders[i] = 0;
    for (int unsigned round = 0; round < rounds; round++) begin
      longint unsigned addr;
      acg_tb_txn atomic;
      acg_tb_txn plain;
      logic [63:0] original;
      logic [63:0] other;
      logic [63:0] compare;
      logic [63:0] swap;
      logic [63:0] old;
      logic [63:0] final_value;
      bit other_first;
      bit two_sources;
      addr = REMOTE_BASE[1] + RACE_OFFSET + 64'h100 * (round % 8) + 16 * ($urandom % 8);
      two_sources = round % 4 >= 2;
      original = '0;
      for (int i = 0; i < 8; i++) original[i*8+:8] = memories[1].peek(addr + i);
      other = {$urandom, $urandom};
      swap = {$urandom, $urandom};
      compare = (round % 2 == 0) ? original : other;
      atomic = g_node[0].u_mgr.make_atomic(40 + round % 8, addr, 4, ATOP_COMPARE,
                                           {64'd0, compare}, {64'd0, swap});
      if (!two_sources) begin
        plain = g_node[0].u_mgr.make_write(50 + round % 4, addr, 0, 3, BURST_INCR, 0);
        for (int i = 0; i < 8; i++)
          plain.wdata[0][(addr%LANE_BYTES+i)*8+:8] = other[i*8+:8];
        if ((round / 4) % 2 == 0) begin
          issue(0, atomic);
          issue(0, plain);
        end else begin
          issue(0, plain);
          issue(0, atomic);
        end
        wait_idle(0, 40000);
        // writes and atomics of one node run in AW order
        other_first = plain.t_accept < atomic.t_accept;
      end else begin
        g_node[1].u_mem.race_addr = addr;
        g_node[1].u_mem.race_data = {64'd0, other};
        g_node[1].u_mem.race_bytes = 8;
        g_node[1].u_mem.race_delay = ((round / 4) % 2 == 0) ? 1 + $urandom % 8 :
            100 + $urandom % 200;
        g_node[1].u_mem.race_done = 0;
        g_node[1].u_mem.race_armed = 1;
        issue(0, atomic);
        wait_idle(0, 40000);
        while (!g_node[1].u_mem.race_done && g_node[1].u_mem.race_due != NEVER)
          @(posedge clk);
        g_node[1].u_mem.race_armed = 0;
        if (!g_node[1].u_mem.race_done) begin
          tb_error($sformatf("compare_race round %0d: the local write did not happen", round));
          continue;
        end
        other_first = 0;
      end
      if (atomic.rdata.size() == 0) continue;
      old = '0;
      final_value = '0;
      for (int i = 0; i < 8; i++) begin
        old[i*8+:8] = atomic.rdata[0][(addr%LANE_BYTES+i)*8+:8];
        final_value[i*8+:8] = memories[1].peek(addr + i);
      end
      if (two_sources) begin
        // either order is allowed, and the old value tells which one ran
        other_first = old == other;
        tb_check(old == other || old == original,
                 $sformatf("compare_race round %0d: old %h, original %h, local write %h", round,
                           old, original, other));
      end
      if (other_first) begin
        orders[two_sources*2+1]++;
        tb_check(old == other && final_value == (other == compare ? swap : other),
                 $sformatf("compare_race round %0d, write first: old %h memory %h, write %h",
                           round, old, final_value, other));
      end else if (two_sources && !exclusive &&
                   final_value == (original == compare ? swap : original)) begin
        // without exclusive support the local write may be lost
        cover_hit("race_local_write_lost");
        tb_check(old == original,
                 $sformatf("compare_race round %0d: old %h, original %h", round, old, original));
      end else begin
        orders[two_sources*2]++;
        tb_check(old == original && final_value == other,
                 $sformatf("compare_race round %0d, compare first: old %h memory %h, original %h",
                           round, old, final_value, original));
      end
    end
    $display("FIGURE compare_race one source: compare first %0d, write first %0d", orders[0],
             orders[1]);
    $display("FIGURE compare_race two sources: compare first %0d, write first %0d", orders[2],
             orders[3]);
    tb_check(orders[0] != 0 && orders[1] != 0, "compare_race: one order from one source missing");
    tb_check((orders[2] != 0 && orders[3] != 0) || !exclusive,
             "compare_race: one order from two sources missing");

    // read the blocks back through the link
    for (int block = 0; block < 8; block++) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_read(60, REMOTE_BASE[1] + RACE_OFFSET + 64'h100 * block, 1, 7,
                                      BURST_INCR);
      issue(0, txn);
    end
    fork
      g_node[1].u_mgr.random_traffic(plusarg_int("traffic", 100));
    join
  endtask

  // the second flit of a response is lost for longer than the tag timeout
  task automatic test_timeout_during_replay();
    acg_tb_txn reads[$];
    acg_tb_txn straddled;
    int unsigned ticks;
    knobs_set_by_test(test_label, "mem_lat_min mem_lat_max");
    ticks = plusarg_int("tag_timeout", 2);
    apb_write(0, REG_TAG_TIMEOUT, ticks);
    g_node[1].u_mem.latency_min = 20;
    g_node[1].u_mem.latency_max = 40;

    // a normal round trip stays well inside the timeout
    for (int i = 0; i < 16; i++) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_read(i % 4, REMOTE_BASE[1] + 64'hC000 + 64'h100 * i, 1, 7,
                                      BURST_INCR);
      issue(0, txn);
    end
    wait_idle(0, 20000);
    expect_irq(0, 0, "timeout_during_replay warm-up");
    tb_check(g_node[0].u_mgr.slverr_count == 0,
             "timeout_during_replay: a read timed out with the link clean");

    g_node[0].u_chan.straddle_drops = plusarg_int("straddle_drops", 3);
    fault_begin(0);
    for (int i = 0; i < int'(plusarg_int("reads", 120)); i++) begin
      acg_tb_txn txn;
      longint unsigned addr;
      int unsigned size;
      addr = REMOTE_BASE[1] + 64'h1_0000 + 64'h100 * i;
      size = (i % 3 == 0) ? 6 : 7;
      if (i % 3 == 2) addr += 64'h80;
      txn = g_node[0].u_mgr.make_read(i % 4, addr, (i % 3 == 2) ? 0 : 1, size, BURST_INCR);
      reads.push_back(txn);
      issue(0, txn);
      repeat (plusarg_int("read_gap", 30)) @(posedge clk);
    end
    wait_idle(0, 40000);
    fault_end(0);
    report_channels();
    tb_check(g_node[0].u_chan.straddle_seen != 0,
             "timeout_during_replay: no response straddled two flits");
    tb_check(g_node[0].u_chan.directive_hits == plusarg_int("straddle_drops", 3),
             $sformatf("timeout_during_replay: the second flit was dropped %0d times",
                       g_node[0].u_chan.directive_hits));
    straddled = null;
    foreach (reads[i])
      if (ADDR_W'(reads[i].addr) == g_node[0].u_chan.straddle_header.addr) straddled = reads[i];
    tb_check(straddled != null, "timeout_during_replay: the straddling response matches no read");
    if (straddled != null) begin
      $display("[%0d] straddling read %s answered %s at %0d", cycle, straddled.describe(),
               straddled.rresp[0] == RESP_OKAY ? "OKAY" : "SLVERR", straddled.t_done);
      tb_check(straddled.t_done != NEVER && straddled.rresp.size() == straddled.r_beats(),
               "timeout_during_replay: straddling read not answered exactly once");
    end
    $display("FIGURE timeout_during_replay reads %0d answered SLVERR %0d", reads.size(),
             g_node[0].u_mgr.slverr_count);
    expect_irq(0, 32'd1 << IRQ_TAG_TIMEOUT, "timeout_during_replay");
    irq_allowed[0] = (32'd1 << IRQ_TAG_TIMEOUT) | (32'd1 << IRQ_LATE_RESPONSE);

    // every block read again with the link clean
    apb_write(0, REG_TAG_TIMEOUT, 0);
    foreach (reads[i]) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_read(i % 4, reads[i].addr, reads[i].len, reads[i].size,
                                      BURST_INCR);
      issue(0, txn);
    end
  endtask

  // one node is reset alone in mid-traffic and accessed in the first cycle after its reset
  // receive beats that each node samples in its first cycle after a reset
  bit rx_first_valid[2];
  bit rx_first_last[2];

  always @(posedge clk) begin
    if (rst_n[0] && g_node[0].reset_seen) begin
      rx_first_valid[0] = g_node[0].rx_valid;
      rx_first_last[0]  = g_node[0].rx_last;
    end
    if (rst_n[1] && g_node[1].reset_seen) begin
      rx_first_valid[1] = g_node[1].rx_valid;
      rx_first_last[1]  = g_node[1].rx_last;
    end
  end

  // arrival cycle of the next beat of the wanted kind that leaves the channel after the given one
  function automatic longint unsigned next_beat_due(int node, bit last, longint unsigned after);
    if (node == 0) begin
      foreach (g_node[0].u_chan.line[i])
        if (g_node[0].u_chan.line[i].due > after && g_node[0].u_chan.line[i].last == last)
          return g_node[0].u_chan.line[i].due;
    end else begin
      foreach (g_node[1].u_chan.line[i])
        if (g_node[1].u_chan.line[i].due > after && g_node[1].u_chan.line[i].last == last)
          return g_node[1].u_chan.line[i].due;
    end
    return NEVER;
  endfunction

  // a beat leaves the channel one edge after its due cycle, so the reset ends on that edge and
  // the node samples the beat in its first cycle out of reset
  task automatic hold_reset_on_beat(int node, bit last, int unsigned length);
    longint unsigned due;
    @(posedge clk);
    rst_n[node] <= 1'b0;
    repeat (length - 2) @(posedge clk);
    due = next_beat_due(node, last, cycle + 1);
    while (due == NEVER) begin
      @(posedge clk);
      due = next_beat_due(node, last, cycle + 1);
    end
    while (cycle + 1 < due) @(posedge clk);
    rst_release[node] <= 1'b1;
    @(posedge clk);
    rst_n[node] <= 1'b1;
    rst_release[node] <= 1'b0;
  endtask

  task automatic test_reset_alone();
    int node;
    int peer;
    int unsigned rises[2];
    int unsigned falls_peer;
    acg_tb_txn first_read;
    acg_tb_txn first_write;
    logic [31:0] value;
    bit error;
    node = plusarg_int("reset_node", 1);
    peer = 1 - node;
    link_knobs();
    watch_links();
    fork
      traffic_both(plusarg_int("traffic", 500));
      begin
        repeat (plusarg_int("reset_at", 3000)) @(posedge clk);
        while (outstanding_of(0) < 4 || outstanding_of(1) < 4) @(posedge clk);
        pause_poll(node);
        $display("[%0d] reset of node %0d alone", cycle, node);
        `ACG_TB_ON_NODE(node, u_mgr.hold = 1)
        `ACG_TB_ON_NODE(node, u_mgr.valid_gap_pct = 0)
        fault_begin(peer);
        g_node[0].u_chan.init_epochs = {};
        g_node[1].u_chan.init_epochs = {};
        // init flits of the first bring-up are not counted
        for (int into = 0; into < 2; into++) begin
          `ACG_TB_ON_NODE(into, u_chan.init_dropped = 0)
          `ACG_TB_ON_NODE(into, u_chan.init_duplicated = 0)
        end
        if (plusarg_int("init_drop", 0) != 0) begin
          g_node[0].u_chan.init_drop_next = 2;
          g_node[0].u_chan.init_dup_next = 2;
          g_node[1].u_chan.init_drop_next = 2;
          g_node[1].u_chan.init_dup_next = 2;
        end
        rises[0] = link_rises[0];
        rises[1] = link_rises[1];
        falls_peer = link_falls[peer];
        fork
          if (plusarg_int("rx_first", 0) != 0)
            hold_reset_on_beat(node, plusarg_int("rx_first", 0) == 2, 16);
          else hold_reset(node == 0, node == 1, 16);
          begin
            // queued in reset so that AR and AW are presented in the first cycle after it
            repeat (4) @(posedge clk);
            `ACG_TB_ON_NODE(node, u_mgr.reset_state())
            model.clear_windows(node);
            first_read = `ACG_TB_NODE_VALUE(node, u_mgr.make_read(3, REMOTE_BASE[peer], 0, 7,
                                                                  BURST_INCR));
            first_write = `ACG_TB_NODE_VALUE(node, u_mgr.make_write(4, REMOTE_BASE[peer], 0, 7,
                                                                    BURST_INCR, 0));
            `ACG_TB_ON_NODE(node, u_mgr.issue_now(first_read))
            `ACG_TB_ON_NODE(node, u_mgr.issue_now(first_write))
          end
        join
        $display("[%0d] reset released, first cycle after reset is %0d", cycle, cycle + 1);
        fork
          begin
            @(posedge clk);
            tb_check(`ACG_TB_NODE_VALUE(node, s_arvalid) && `ACG_TB_NODE_VALUE(node, s_awvalid),
                     "AR and AW not presented in the first cycle after reset");
            @(negedge clk);
            if (plusarg_int("rx_first", 0) != 0)
              tb_check(rx_first_valid[node] &&
                       rx_first_last[node] == (plusarg_int("rx_first", 0) == 2),
                       $sformatf("first cycle after reset: receive valid %0d last %0d",
                                 rx_first_valid[node], rx_first_last[node]));
          end
        join_none
        apb_access(node, 1'b0, REG_ID, '0, value, error);
        tb_check(value == ID_VALUE && !error,
                 $sformatf("APB read in the first cycle after reset: %h error %0d", value, error));
        wait_idle(node, 2000);
        tb_check(first_read.t_accept != NEVER && first_read.rresp.size() == 1,
                 "AR in the first cycle after reset got no response");
        tb_check(first_write.t_accept != NEVER && first_write.got_b,
                 "AW in the first cycle after reset got no response");
        $display("[%0d] first AR accepted at %0d, first AW at %0d", cycle, first_read.t_accept,
                 first_write.t_accept);
        `ACG_TB_ON_NODE(node, u_mgr.valid_gap_pct = plusarg_int("axi_gap", 20))
        program_node(node);
        resume_poll(node);
        wait_relink(rises[0], rises[1], 40000, "reset_alone");
        fault_end(peer);
        `ACG_TB_ON_NODE(node, u_mgr.hold = 0)
      end
    join
    wait_idle(0, 60000);
    wait_idle(1, 60000);
    stop_watching();
    report_channels();

    // the link came up exactly once on each side, with one new epoch each
    $display("FIGURE reset_alone link rises node A %0d node B %0d, falls of the peer %0d",
             link_rises[0] - rises[0], link_rises[1] - rises[1], link_falls[peer] - falls_peer);
    tb_check(link_rises[0] - rises[0] == 1 && link_rises[1] - rises[1] == 1,
             $sformatf("reset_alone: link came up %0d times on node A and %0d on node B",
                       link_rises[0] - rises[0], link_rises[1] - rises[1]));
    tb_check(link_falls[peer] - falls_peer == 1,
             $sformatf("reset_alone: the peer's link went down %0d times",
                       link_falls[peer] - falls_peer));
    for (int into = 0; into < 2; into++) begin
      int unsigned epochs;
      epochs = `ACG_TB_NODE_VALUE(into, u_chan.init_epochs.size());
      $display("FIGURE reset_alone nonzero epochs in node %0d's init flits: %0d", 1 - into,
               epochs);
      tb_check(epochs == 1, $sformatf("reset_alone: node %0d sent init flits with %0d new epochs",
                                      1 - into, epochs));
      if (plusarg_int("init_drop", 0) != 0)
        tb_check(`ACG_TB_NODE_VALUE(into, u_chan.init_dropped) != 0 &&
                 `ACG_TB_NODE_VALUE(into, u_chan.init_duplicated) != 0,
                 $sformatf("reset_alone: no init flit dropped and duplicated into node %0d", into));
    end
    expect_irq(peer, 32'd1 << IRQ_PEER_RESET, "reset_alone");
  endtask

  // single flits lost under full load, each answered by exactly one nak and one replay
  task automatic test_single_loss();
    int unsigned losses;
    losses = plusarg_int("losses", 6);
    fork
      traffic_both(plusarg_int("traffic", 3000));
      begin
        for (int unsigned k = 0; k < losses; k++) begin
          repeat (plusarg_int("loss_gap", 1500)) @(posedge clk);
          g_node[1].u_chan.add_drop(g_node[1].u_chan.seq_newest + 12'd40, 0, 1);
        end
      end
    join
    wait_idle(0, 40000);
    wait_idle(1, 40000);
    report_channels();
    $display("FIGURE single_loss losses %0d, naks from node B %0d, replays by node A %0d",
             g_node[1].u_chan.directive_hits, g_node[0].u_chan.nak_changes,
             g_node[1].u_chan.replay_runs);
    tb_check(g_node[1].u_chan.directive_hits == losses,
             $sformatf("single_loss: %0d of %0d flits dropped", g_node[1].u_chan.directive_hits,
                       losses));
    tb_check(g_node[0].u_chan.nak_changes == losses,
             $sformatf("single_loss: node B changed its nak count %0d times for %0d losses",
                       g_node[0].u_chan.nak_changes, losses));
    tb_check(g_node[1].u_chan.replay_runs == losses,
             $sformatf("single_loss: node A started %0d replays for %0d losses",
                       g_node[1].u_chan.replay_runs, losses));
    tb_check(g_node[0].u_chan.replay_runs == 0 && g_node[1].u_chan.nak_changes == 0,
             "single_loss: a replay or nak in the direction without losses");
    irq_allowed[0] = 0;
    irq_allowed[1] = 0;
  endtask

  // the bandwidth test with a long channel; each cycle of one-way delay adds one flit in
  // flight at full rate, so the buffer covers the delay while fewer than 144 flits wait
  task automatic test_bandwidth_far();
    int unsigned delay;
    delay = plusarg_int("chan_delay", 100);
    test_bandwidth();
    $display("FIGURE ack_round_trip_cycles node B %0d, node A %0d (channel %0d each way)",
             ack_round_trip_max[1], ack_round_trip_max[0], delay);
    $display("FIGURE replay_flits_unacked_max node B %0d of %0d", unacked_max[1], REPLAY_FLITS);
    if (unacked_max[1] < REPLAY_FLITS)
      $display("FIGURE replay_buffer_covers_one_way_delay %0d cycles",
               delay + REPLAY_FLITS - 1 - unacked_max[1]);
    tb_check(unacked_max[1] < REPLAY_FLITS,
             $sformatf("bandwidth_far: the replay buffer filled with a %0d-cycle channel", delay));
  endtask

  // the receiver's first-error log against what the channel did to the flit
  task automatic check_error_log(int node);
    logic [31:0] info;
    logic [SLOT_W-1:0] data;
    int unsigned cause;
    int unsigned slot;
    logic [SLOT_W-1:0] expected;
    cause = `ACG_TB_NODE_VALUE(node, u_chan.expect_cause);
    slot = `ACG_TB_NODE_VALUE(node, u_chan.expect_slot);
    expected = `ACG_TB_NODE_VALUE(node, u_chan.expect_data);
    apb_read(node, REG_ERR_INFO, info);
    for (int word = 0; word < 4; word++) begin
      logic [31:0] value;
      apb_read(node, REG_ERR_INFO + 12'h4 + 12'(4 * word), value);
      data[32*word+:32] = value;
    end
    $display("FIGURE malformed log cause %0d slot %0d count %0d, expected cause %0d slot %0d",
             info[3:0], info[11:8], info[31:16], cause, slot);
    tb_check(info[3:0] == 4'(cause) && info[11:8] == 4'(slot) && info[31:16] == 16'd1,
             $sformatf("malformed: node %0d ERR_INFO %h, expected cause %0d slot %0d count 1",
                       node, info, cause, slot));
    tb_check(data == expected, $sformatf("malformed: node %0d ERR_DATA %h, expected %h", node,
                                         data, expected));
    apb_write(node, REG_ERR_INFO, 32'd0);
    apb_read(node, REG_ERR_INFO, info);
    tb_check(info == 32'd0, $sformatf("malformed: node %0d ERR_INFO %h after a clear", node, info));
  endtask

  // a flit that breaks the slot rules with a good CRC takes the link down; a link header of
  // unknown kind only drops its flit
  task automatic test_malformed();
    int into;
    int sender;
    int unsigned rises[2];
    int unsigned falls[2];
    int unsigned writes_held;
    bit hold;
    bit link_stays;
    longint unsigned released;
    into = plusarg_int("malform_into", 1);
    sender = 1 - into;
    hold = plusarg_int("hold_wready", 0) != 0;
    link_stays = plusarg_int("malform", 1) == 4;
    released = NEVER;
    set_both(REG_TAG_TIMEOUT, plusarg_int("tag_timeout", 0));
    watch_links();
    fork
      traffic_both(plusarg_int("traffic", 500));
      begin
        repeat (plusarg_int("malform_at", 2500)) @(posedge clk);
        if (hold) begin
          longint unsigned start;
          // local memory stops taking write data while old writes still hold granules, and the
          // flit is armed while the sender still has request traffic
          `ACG_TB_ON_NODE(into, u_mem.hold_wready = 1)
          start = cycle;
          while (`ACG_TB_NODE_VALUE(sender, u_mgr.open_writes()) < 16 &&
                 cycle - start < plusarg_int("hold_before", 1500))
            @(posedge clk);
        end
        if (!link_stays) begin
          fault_begin(0);
          fault_begin(1);
        end
        rises[0] = link_rises[0];
        rises[1] = link_rises[1];
        falls[0] = link_falls[0];
        falls[1] = link_falls[1];
        g_node[0].u_chan.init_epochs = {};
        g_node[1].u_chan.init_epochs = {};
        writes_held = `ACG_TB_NODE_VALUE(sender, u_mgr.open_writes());
        `ACG_TB_ON_NODE(into, u_chan.malform_after = 2)
        `ACG_TB_ON_NODE(into, u_chan.malform_vc = plusarg_int("malform_vc", 2))
        `ACG_TB_ON_NODE(into, u_chan.malform_opcode = plusarg_int("malform_opcode", 16))
        `ACG_TB_ON_NODE(into, u_chan.malform_mode = plusarg_int("malform", 1))
        while (`ACG_TB_NODE_VALUE(into, u_chan.malformed_count) == 0) @(posedge clk);
        if (link_stays) begin
          repeat (plusarg_int("settle", 4000)) @(posedge clk);
        end else begin
          fork
            if (hold) begin
              repeat (plusarg_int("hold_after", 4000)) @(posedge clk);
              // the node must not have advertised its write buffer while it was held
              tb_check(link_rises[into] == rises[into] || writes_held < 16,
                       $sformatf("malformed: node %0d came up with WREADY held, %0d writes open",
                                 into, writes_held));
              `ACG_TB_ON_NODE(into, u_mem.hold_wready = 0)
              released = cycle;
            end
            wait_relink(rises[0], rises[1], 40000, "malformed");
          join
          fault_end(0);
          fault_end(1);
        end
      end
    join
    wait_idle(0, 60000);
    wait_idle(1, 60000);
    stop_watching();
    report_channels();
    $display("FIGURE malformed link rises node A %0d node B %0d, writes open at the error %0d",
             link_rises[0] - rises[0], link_rises[1] - rises[1], writes_held);
    if (hold) $display("FIGURE malformed WREADY released at %0d", released);
    check_error_log(into);
    if (link_stays) begin
      logic [31:0] status;
      bit error;
      tb_check(link_falls[0] == falls[0] && link_falls[1] == falls[1],
               "malformed: the link went down for a link header of unknown kind");
      tb_check(`ACG_TB_NODE_VALUE(into, u_chan.replay_runs) != 0,
               "malformed: the dropped flit was not replayed");
      apb_access(into, 1'b0, REG_IRQ_STATUS, '0, status, error);
      tb_check(status[IRQ_LINK_DOWN] == 1'b0 && status[IRQ_PEER_RESET] == 1'b0,
               $sformatf("malformed: node %0d IRQ_STATUS %h after a dropped flit", into, status));
      expect_irq(into, 32'd1 << IRQ_MALFORMED, "malformed receiver");
    end else begin
      tb_check(link_rises[0] - rises[0] == 1 && link_rises[1] - rises[1] == 1,
               $sformatf("malformed: link came up %0d times on node A and %0d on node B",
                         link_rises[0] - rises[0], link_rises[1] - rises[1]));
      expect_irq(into, (32'd1 << IRQ_MALFORMED) | (32'd1 << IRQ_LINK_DOWN), "malformed receiver");
      expect_irq(sender, 32'd1 << IRQ_PEER_RESET, "malformed sender");
    end
    irq_allowed[0] = 32'd1 << IRQ_TAG_TIMEOUT | 32'd1 << IRQ_LATE_RESPONSE;
    irq_allowed[1] = 32'd1 << IRQ_TAG_TIMEOUT | 32'd1 << IRQ_LATE_RESPONSE;
    if (plusarg_int("tag_timeout", 0) == 0) begin
      irq_allowed[0] = 0;
      irq_allowed[1] = 0;
    end
  endtask

  // node A is reset while node B holds half of a response that straddles two flits
  task automatic test_straddle_reset();
    acg_tb_txn reads[$];
    acg_tb_txn straddled;
    int unsigned rises[2];
    watch_links();
    fork
      for (int i = 0; i < int'(plusarg_int("reads", 300)); i++) begin
        acg_tb_txn txn;
        txn = g_node[1].u_mgr.make_read(i % 8, REMOTE_BASE[0] + 64'h100 * i, 1, 7, BURST_INCR);
        reads.push_back(txn);
        issue(1, txn);
        repeat (plusarg_int("read_gap", 20)) @(posedge clk);
      end
      g_node[0].u_mgr.random_traffic(plusarg_int("traffic", 200));
      begin
        repeat (plusarg_int("reset_at", 1500)) @(posedge clk);
        fault_begin(1);
        g_node[1].u_chan.straddle_blackout = 1;
        while (!g_node[1].u_chan.blackout) @(posedge clk);
        $display("[%0d] response with tag %0d cut after flit %0d", cycle,
                 g_node[1].u_chan.straddle_header.tag, g_node[1].u_chan.straddle_seq);
        repeat (plusarg_int("cut_to_reset", 40)) @(posedge clk);
        pause_poll(0);
        rises[0] = link_rises[0];
        rises[1] = link_rises[1];
        g_node[0].u_mgr.hold = 1;
        fork
          hold_reset(1, 0, 16);
          begin
            repeat (2) @(posedge clk);
            g_node[1].u_chan.blackout = 0;
            g_node[0].u_mgr.reset_state();
          end
        join
        program_node(0);
        resume_poll(0);
        wait_relink(rises[0], rises[1], 40000, "straddle_reset");
        fault_end(1);
        g_node[0].u_mgr.hold = 0;
      end
    join
    wait_idle(0, 60000);
    wait_idle(1, 60000);
    stop_watching();
    report_channels();
    straddled = null;
    foreach (reads[i])
      if (ADDR_W'(reads[i].addr) == g_node[1].u_chan.straddle_header.addr) straddled = reads[i];
    tb_check(straddled != null, "straddle_reset: the straddling response matches no read");
    if (straddled != null) begin
      $display("[%0d] straddling read %s answered at %0d with %p", cycle, straddled.describe(),
               straddled.t_done, straddled.rresp);
      tb_check(straddled.rresp.size() == straddled.r_beats() &&
               straddled.rresp[0] == RESP_SLVERR && straddled.rresp[1] == RESP_SLVERR,
               "straddle_reset: the read whose response was cut did not end in SLVERR");
    end
    expect_irq(1, 32'd1 << IRQ_PEER_RESET, "straddle_reset");
  endtask

  // random traffic through a channel that damages, drops and duplicates flits
  task automatic test_soak();
    link_knobs();
    if (plusarg_int("soak_reset", 0) != 0) begin
      test_reset_alone();
    end else begin
      traffic_both(plusarg_int("traffic", 800));
      wait_idle(0, 60000);
      wait_idle(1, 60000);
      report_channels();
    end
    for (int into = 0; into < 2; into++) begin
      for (int field = 0; field < 4; field++)
        tb_check(`ACG_TB_NODE_VALUE(into, u_chan.field_flips[field]) != 0 ||
                 plusarg_int("field", 0) == 0,
                 $sformatf("soak: field %0d never damaged into node %0d", field, into));
      tb_check(`ACG_TB_NODE_VALUE(into, u_chan.replay_runs) != 0,
               $sformatf("soak: no replay into node %0d", into));
    end
  endtask

  // reads of one address while a FIXED write burst to it is in flight
  task automatic test_fixed_overlap();
    int unsigned rounds;
    int unsigned middle;
    rounds = plusarg_int("rounds", 40);
    middle = 0;
    for (int unsigned round = 0; round < rounds; round++) begin
      acg_tb_txn write;
      acg_tb_txn reads[$];
      longint unsigned addr;
      int unsigned lane;
      addr = REMOTE_BASE[1] + 64'hA000 + 64'h100 * (round % 16) + 8 * ($urandom % 32);
      lane = addr % LANE_BYTES;
      write = g_node[0].u_mgr.make_write(1, addr, 7, 3, BURST_FIXED, 0);
      issue(0, write);
      for (int i = 0; i < 4; i++) begin
        acg_tb_txn txn;
        repeat ($urandom % 24) @(posedge clk);
        txn = g_node[0].u_mgr.make_read(2 + i, addr, 0, 3, BURST_INCR);
        reads.push_back(txn);
        issue(0, txn);
      end
      wait_idle(0, 20000);
      foreach (reads[i]) begin
        if (reads[i].rdata.size() == 0) continue;
        for (int beat = 0; beat < 7; beat++)
          if (reads[i].rdata[0][lane*8+:64] == write.wdata[beat][lane*8+:64]) middle++;
      end
    end
    $display("FIGURE fixed_overlap reads that saw a beat ahead of the last: %0d", middle);
    for (int i = 0; i < int'(middle); i++) cover_hit("read_saw_fixed_middle_beat");
    tb_check(middle != 0, "fixed_overlap: no read saw a beat original the last one");
  endtask

`ifndef ACG_TB_COMPLETER_B
  `ACG_TB_TEST(test_name == "seq_wrap", "past_wrap",
               test_seq_wrap();)
  `ACG_TB_TEST(test_name inside {"credit_loss", "credit_loss_payload"},
               {"rounds grant_headers grant_granules burst quiet ", RANDOM_TRAFFIC_KNOBS},
               test_credit_loss();)
  `ACG_TB_TEST(test_name == "tag_timeout", {"late slow_latency traffic ", RANDOM_TRAFFIC_KNOBS},
               test_tag_timeout();)
  `ACG_TB_TEST(test_name inside {"compare_race", "compare_race_noexcl"},
               {"races traffic ", RANDOM_TRAFFIC_KNOBS},
               test_compare_race();)
  `ACG_TB_TEST(test_name == "timeout_during_replay", "tag_timeout straddle_drops reads read_gap",
               test_timeout_during_replay();)
  `ACG_TB_TEST(test_name inside {"reset_alone_a", "reset_alone_b", "peer_reset_init_loss"},
               {"reset_node traffic reset_at rx_first ", RANDOM_TRAFFIC_KNOBS},
               test_reset_alone();)
  `ACG_TB_TEST(test_name == "single_loss", {"losses traffic loss_gap ", RANDOM_TRAFFIC_KNOBS},
               test_single_loss();)
  `ACG_TB_TEST(test_name == "bandwidth_far", "traffic warmup",
               test_bandwidth_far();)
  `ACG_TB_TEST(test_name inside {"malformed_kind", "malformed_gap", "malformed_header",
                                 "malformed_read", "malformed_no_timeout", "malformed_wready",
                                 "malformed_link_kind"},
               {"malform_into hold_wready malform tag_timeout traffic malform_at hold_before ",
                "malform_vc malform_opcode settle hold_after ", RANDOM_TRAFFIC_KNOBS},
               test_malformed();)
  `ACG_TB_TEST(test_name == "straddle_reset",
               {"reads read_gap traffic reset_at cut_to_reset ", RANDOM_TRAFFIC_KNOBS},
               test_straddle_reset();)
  `ACG_TB_TEST(test_name inside {"soak_1", "soak_2", "soak_3"},
               {"soak_reset traffic reset_node reset_at ", RANDOM_TRAFFIC_KNOBS},
               test_soak();)
  `ACG_TB_TEST(test_name == "fixed_overlap", "rounds",
               test_fixed_overlap();)
`endif

  `undef ACG_TB_ON_NODE
  `undef ACG_TB_NODE_VALUE
