`ifndef ACG_TB_COMPLETER_B

  localparam longint unsigned ROB_HELD = 64'h7C_0000;
  localparam longint unsigned ROB_FREE = 64'h7E_0000;
  localparam longint unsigned ROB_HOLD_DUE = 64'h1_0000_0000;
  localparam int unsigned ROB_TICK = 256;
  localparam int unsigned ROB_CALIBRATION = 28;
  localparam int unsigned ROB_SWEEP = 52;
  localparam int ROB_OFFSET_LOW = -22;
  localparam int ROB_OFFSET_HIGH = 4;
  localparam int unsigned ROB_ROUNDS = 4;
  localparam int unsigned ROB_AIM_EARLY = 2;
  localparam int unsigned ROB_AIM_LATE = 16;
  localparam int unsigned ROB_WAIT = 20000;
  localparam logic [31:0] ROB_REPLAY_TIMEOUT_LONG = 32'd8192;
  localparam logic [31:0] ROB_REPLAY_TIMEOUT_RESET = 32'd1024;
  localparam logic [31:0] ROB_DST_LIMIT_RESET = {8'd0, 8'd128, 6'd0, 10'd256};
  localparam logic [31:0] ROB_DST_LIMIT_OPEN = {8'd0, 8'd128, 6'd0, 10'd1023};
  localparam int unsigned ROB_WIRE_TAG_LSB = 17;
  localparam int unsigned ROB_WIRE_GEN_LSB = 26;

  // the channel into node A keeps every beat from the first flit that carries one of these
  // responses until the test gives the held beats new arrival times
  bit rob_hold_armed;
  bit rob_holding;
  bit rob_hold_wanted[longint unsigned];

  `define ROB_LINE g_node[0].u_chan.line

  initial begin
    rob_hold_armed = 0;
    rob_holding = 0;
  end

  always @(negedge clk)
    if (rob_hold_armed) begin
      for (int i = 0; i + 1 < `ROB_LINE.size(); i++) begin
        epoch_flit_t flit;
        bit wanted;
        if (`ROB_LINE[i].last || !`ROB_LINE[i+1].last) continue;
        flit.beat0 = `ROB_LINE[i].data;
        flit.beat1 = `ROB_LINE[i+1].data;
        wanted = 0;
        foreach (rob_hold_wanted[addr]) if (epoch_find(flit, VC_RSP, addr) >= 0) wanted = 1;
        if (!wanted) continue;
        for (int j = i; j < `ROB_LINE.size(); j++) `ROB_LINE[j].due = ROB_HOLD_DUE + j;
        rob_hold_armed = 0;
        rob_holding = 1;
        $display("[%0d] channel into node A held from flit seq %0d", cycle, flit.beat0[13:2]);
        break;
      end
    end

  // first header event of a monitor for an address, from an event index on
  function automatic int rob_event(int monitor, bit response, longint unsigned addr,
                                   int unsigned from);
    for (int unsigned k = from; k < hdr_events.size(); k++)
      if (hdr_events[k].monitor == monitor && (hdr_events[k].opcode >= OP_READ_RESP) == response &&
          hdr_events[k].addr == ADDR_W'(addr))
        return int'(k);
    return -1;
  endfunction

  function automatic logic [TAG_W-1:0] rob_tag(int index);
    return hdr_events[index].header[ROB_WIRE_TAG_LSB+:TAG_W];
  endfunction

  function automatic logic [GEN_W-1:0] rob_gen(int index);
    return hdr_events[index].header[ROB_WIRE_GEN_LSB+:GEN_W];
  endfunction

  task automatic rob_hold_memory(longint unsigned low, longint unsigned high);
    g_node[1].u_mem.hold_low = low;
    g_node[1].u_mem.hold_high = high;
    g_node[1].u_mem.hold_range = 1;
  endtask

  task automatic rob_release_memory();
    g_node[1].u_mem.hold_range = 0;
    g_node[1].u_mem.hold_low = NEVER;
    g_node[1].u_mem.hold_high = 0;
  endtask

  task automatic rob_setup(int unsigned ticks);
    knobs_set_by_test(test_label, "mem_lat_min mem_lat_max mem_ready mem_valid rready axi_gap");
    g_node[0].u_mgr.rready_pct = 100;
    g_node[0].u_mgr.valid_gap_pct = 0;
    g_node[0].u_mgr.max_outstanding = 1024;
    g_node[1].u_mem.latency_min = 20;
    g_node[1].u_mem.latency_max = 40;
    g_node[1].u_mem.ready_pct = 100;
    g_node[1].u_mem.valid_pct = 100;
    quiet(500);
    counters_snapshot(0);
    apb_write(0, REG_TAG_TIMEOUT, ticks);
    hdr_events = {};
    record_headers = 1;
  endtask

  // the timeout and late-response events of the test, counted and logged once each
  task automatic rob_check_timeouts(int unsigned timeouts, string what);
    logic [31:0] counted;
    counter_read(0, CNT_TIMEOUTS, counted);
    counted -= counter_base[0][CNT_TIMEOUTS];
    $display("FIGURE %s timeouts %0d, TIMEOUTS %0d", what, timeouts, counted);
    tb_check(counted == timeouts, $sformatf("%s: TIMEOUTS grew by %0d, %0d requests answered SLVERR",
                                            what, counted, timeouts));
    counter_check(0, CNT_LATE_RESPONSES, timeouts, 0, what);
    check_log(0, ERR_TIMEOUT, timeouts, 0, CAUSE_TIMEOUT, '0, '0, what);
    check_log(0, ERR_LATE_RSP, timeouts, 0, CAUSE_LATE, '0, '0, what);
    check_irq_source(0, IRQ_TAG_TIMEOUT, what);
    check_irq_source(0, IRQ_LATE_RESPONSE, what);
  endtask

  // every response credit that node B used has come back once the link is quiet
  task automatic rob_check_credits(string what);
    for (int pool = CR_RSP_HDR; pool <= CR_RSP_DATA; pool++) begin
      logic [CREDIT_W-1:0] in_use;
      in_use = CREDIT_W'(g_node[1].u_mon_tx.used[pool]) - g_node[1].u_mon_rx.returned[pool];
      tb_check(in_use == 0, $sformatf("%s: %0d credits of node B's pool %0d not returned", what,
                                      in_use, pool));
    end
  endtask

  task automatic rob_end();
    record_headers = 0;
    hdr_events = {};
    apb_write(0, REG_TAG_TIMEOUT, 0);
    apb_write(0, REG_DST_LIMIT + 12'(4 * node_ids[1]), ROB_DST_LIMIT_RESET);
    g_node[0].u_mgr.rready_pct = 100;
    g_node[0].u_mgr.max_outstanding = 32;
    g_node[1].u_mem.latency_min = 10;
    g_node[1].u_mem.latency_max = 60;
    g_node[1].u_mem.ready_pct = 80;
    g_node[1].u_mem.valid_pct = 80;
    traffic_both(100);
  endtask

  // a timed-out request is answered SLVERR, never earlier than the timeout allows
  function automatic void rob_check_slverr(acg_tb_txn txn, int unsigned ticks, string what);
    tb_check(txn.t_done != NEVER && txn.t_done - txn.t_accept > ROB_TICK * ticks,
             $sformatf("%s: %s answered at %0d, accepted at %0d, before %0d ticks", what,
                       txn.describe(), txn.t_done, txn.t_accept, ticks));
  endfunction

  // sweep bookkeeping, by response address
  acg_tb_txn rob_sweep[$];
  longint unsigned rob_predicted[longint unsigned];
  longint unsigned rob_arrival[longint unsigned];
  bit rob_aimed[longint unsigned];

  function automatic longint unsigned rob_predict(longint unsigned base_done,
                                                  logic [TAG_W-1:0] base_tag,
                                                  logic [TAG_W-1:0] tag);
    return base_done + longint'(TAG_W'(tag - base_tag));
  endfunction

  // The held flits go back in order. Each flit of sweep responses takes the next offset from
  // the SLVERR predicted for the tag of its first one, and one that can no longer be placed
  // there, like every other flit, follows as early as the order allows. Arrival is the cycle
  // of the header's beat at node A's port.
  function automatic void rob_place(bit aim, longint unsigned base_done,
                                    logic [TAG_W-1:0] base_tag, longint unsigned earliest);
    longint unsigned previous;
    int offset;
    previous = earliest;
    offset = ROB_OFFSET_LOW;
    for (int i = 0; i < `ROB_LINE.size(); i++) begin
      epoch_flit_t flit;
      longint unsigned due;
      int anchor;
      bit aimed;
      if (`ROB_LINE[i].due < ROB_HOLD_DUE) continue;
      if (`ROB_LINE[i].last || i + 1 >= `ROB_LINE.size() || !`ROB_LINE[i+1].last) begin
        `ROB_LINE[i].due = previous + 1;
        previous++;
        continue;
      end
      flit.beat0 = `ROB_LINE[i].data;
      flit.beat1 = `ROB_LINE[i+1].data;
      anchor = -1;
      foreach (rob_sweep[k]) begin
        int index;
        index = epoch_find(flit, VC_RSP, rob_sweep[k].addr);
        if (index >= 0 && (anchor < 0 || index < anchor)) anchor = index;
      end
      due = previous + 1;
      aimed = 0;
      if (aim && anchor >= 0 && offset <= ROB_OFFSET_HIGH) begin
        logic [SLOT_W-1:0] header;
        longint want;
        header = epoch_slot(flit, anchor);
        // the channel drives a beat in the cycle after its due cycle
        want = longint'(rob_predict(base_done, base_tag, header[ROB_WIRE_TAG_LSB+:TAG_W])) +
            offset - int'(anchor / PAY_SLOTS) - 1;
        if (want > longint'(previous)) begin
          due = longint'(want);
          aimed = 1;
        end
        offset++;
      end
      foreach (rob_sweep[k]) begin
        int index;
        logic [SLOT_W-1:0] header;
        index = epoch_find(flit, VC_RSP, rob_sweep[k].addr);
        if (index < 0) continue;
        header = epoch_slot(flit, index);
        rob_predicted[rob_sweep[k].addr] = rob_predict(base_done, base_tag,
                                                       header[ROB_WIRE_TAG_LSB+:TAG_W]);
        rob_arrival[rob_sweep[k].addr] = due + 1 + index / PAY_SLOTS;
        rob_aimed[rob_sweep[k].addr] = aimed;
      end
      `ROB_LINE[i].due = due;
      `ROB_LINE[i+1].due = due + 1;
      previous = due + 1;
      i++;
    end
    rob_holding = 0;
  endfunction

  // one round of the sweep: calibration reads held at node B's memory time out first, and
  // the sweep reads that follow them on the next tags get their responses back around the
  // cycles in which their own tags time out
  task automatic rob_edge_round(int unsigned round, int unsigned ticks, output bit aimed_well,
                                output int unsigned slverr);
    acg_tb_txn calibration[$];
    acg_tb_txn first;
    longint unsigned start;
    int index;
    int unsigned okay_seen;
    int unsigned slverr_seen;
    string outcomes;
    aimed_well = 0;
    slverr = 0;
    rob_sweep = {};
    rob_predicted.delete();
    rob_arrival.delete();
    rob_aimed.delete();
    rob_hold_wanted.delete();
    rob_hold_memory(REMOTE_BASE[1] + ROB_HELD, REMOTE_BASE[1] + ROB_HELD + 64'hFFFF);
    for (int unsigned i = 0; i < ROB_SWEEP; i++)
      rob_hold_wanted[REMOTE_BASE[1] + ROB_FREE + 64'h1_0000 * round + 64'h100 * i] = 1;
    rob_hold_armed = 1;

    for (int unsigned i = 0; i < ROB_CALIBRATION; i++) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_read(i, REMOTE_BASE[1] + ROB_HELD + 64'h2000 * round +
                                      64'h100 * i, 0, 6, BURST_INCR);
      txn.must_fail = 1;
      calibration.push_back(txn);
      issue(0, txn);
    end
    for (int unsigned i = 0; i < ROB_SWEEP; i++) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_read(32 + i, REMOTE_BASE[1] + ROB_FREE + 64'h1_0000 * round +
                                      64'h100 * i, 0, 6, BURST_INCR);
      txn.may_fail = 1;
      rob_sweep.push_back(txn);
      issue(0, txn);
    end

    // the first SLVERR names the tag from which the later SLVERRs are predicted
    start = cycle;
    first = null;
    while (first == null && cycle - start < ROB_WAIT) begin
      @(negedge clk);
      foreach (calibration[i])
        if (first == null && calibration[i].t_done != NEVER) first = calibration[i];
      foreach (rob_sweep[i])
        if (first == null && rob_sweep[i].t_done != NEVER) first = rob_sweep[i];
    end
    tb_check(first != null, $sformatf("timeout_edge round %0d: no read answered", round));
    if (first == null) return;
    index = rob_event(0, 0, first.addr, 0);
    tb_check(rob_holding, $sformatf("timeout_edge round %0d: no sweep response was held", round));
    if (!first.must_fail || index < 0)
      $display("[%0d] timeout_edge round %0d: %s answered first, round not aimed", cycle, round,
               first.describe());
    if (rob_holding)
      rob_place(first.must_fail && index >= 0, first.t_done, index >= 0 ? rob_tag(index) : '0,
                (cycle > first.t_done ? cycle : first.t_done) + 2);
    rob_hold_wanted.delete();
    rob_hold_armed = 0;

    // every read answered once, with its data or SLVERR
    start = cycle;
    foreach (rob_sweep[i])
      while (rob_sweep[i].t_done == NEVER && cycle - start < ROB_WAIT) @(posedge clk);
    foreach (calibration[i])
      while (calibration[i].t_done == NEVER && cycle - start < ROB_WAIT) @(posedge clk);
    outcomes = "";
    foreach (calibration[i]) begin
      int sent;
      rob_check_slverr(calibration[i], ticks, "timeout_edge");
      if (calibration[i].t_done != NEVER) slverr++;
      sent = rob_event(0, 0, calibration[i].addr, 0);
      if (sent >= 0 && index >= 0)
        outcomes = {outcomes, $sformatf(" %0d:%0d", TAG_W'(rob_tag(sent) - rob_tag(index)),
                                        longint'(calibration[i].t_done) - longint'(first.t_done))};
    end
    $display("FIGURE timeout_edge round %0d held reads, tag and SLVERR cycle from the first:%s",
             round, outcomes);

    okay_seen = 0;
    slverr_seen = 0;
    outcomes = "";
    aimed_well = first.must_fail && index >= 0;
    foreach (rob_sweep[i]) begin
      acg_tb_txn txn;
      longint unsigned addr;
      bit failed;
      txn = rob_sweep[i];
      addr = txn.addr;
      tb_check(txn.t_done != NEVER && txn.rresp.size() == 1,
               $sformatf("timeout_edge round %0d: %s not answered once", round, txn.describe()));
      if (txn.t_done == NEVER || txn.rresp.size() != 1) continue;
      failed = txn.rresp[0] == RESP_SLVERR;
      if (failed) slverr++;
      if (!rob_aimed.exists(addr) || !rob_aimed[addr]) continue;
      if (failed) begin
        slverr_seen++;
        // A predicted SLVERR far from where it was expected means the sweep missed its aim. It
        // can come late by the R beats of the sweep's answered reads, which share the port.
        if (txn.t_done + ROB_AIM_EARLY < rob_predicted[addr] ||
            txn.t_done > rob_predicted[addr] + ROB_AIM_LATE)
          aimed_well = 0;
      end else begin
        okay_seen++;
      end
      outcomes = {outcomes, $sformatf(" %0d:%s", longint'(rob_arrival[addr]) -
                                      longint'(rob_predicted[addr]), failed ? "S" : "O")};
    end
    if (okay_seen == 0 || slverr_seen == 0) aimed_well = 0;
    $display("FIGURE timeout_edge round %0d arrival minus predicted SLVERR, outcome:%s", round,
             outcomes);
    $display("FIGURE timeout_edge round %0d aimed %0d answered with data %0d SLVERR %0d, aim %s",
             round, okay_seen + slverr_seen, okay_seen, slverr_seen, aimed_well ? "held" : "missed");

    // the calibration reads come back late and are dropped
    start = cycle;
    index = hdr_events.size();
    rob_release_memory();
    foreach (calibration[i]) begin
      while (rob_event(2, 1, calibration[i].addr, index) < 0 && cycle - start < ROB_WAIT)
        @(posedge clk);
      tb_check(rob_event(2, 1, calibration[i].addr, index) >= 0,
               $sformatf("timeout_edge round %0d: no late response for %s", round,
                         calibration[i].describe()));
    end
    quiet(1000);
  endtask

  task automatic test_rob_timeout_edge();
    bit aimed_well;
    int unsigned slverr;
    int unsigned total;
    int unsigned ticks;
    ticks = 1;
    rob_setup(ticks);
    // node B answers in request order, so the sweep responses follow their tags
    g_node[1].u_mem.latency_max = 20;
    set_both(REG_REPLAY_TIMEOUT, ROB_REPLAY_TIMEOUT_LONG);
    total = 0;
    aimed_well = 0;
    for (int unsigned round = 0; round < ROB_ROUNDS && !aimed_well; round++) begin
      rob_edge_round(round, ticks, aimed_well, slverr);
      total += slverr;
    end
    tb_check(aimed_well, $sformatf("timeout_edge: the sweep did not straddle the timeout in %0d rounds",
                                   ROB_ROUNDS));
    rob_check_credits("timeout_edge");
    rob_check_timeouts(total, "timeout_edge");
    set_both(REG_REPLAY_TIMEOUT, ROB_REPLAY_TIMEOUT_RESET);
    rob_end();
  endtask

  // RREADY of node A stays low except for exactly the next beat on one ID
  task automatic rob_take_beat(int unsigned id, longint unsigned limit, output bit taken);
    longint unsigned start;
    start = cycle;
    taken = 0;
    g_node[0].u_mgr.rready_pct = 0;
    while (!(g_node[0].s_rvalid && g_node[0].s_rid == ID_W'(id)) && cycle - start < limit)
      @(negedge clk);
    if (!g_node[0].s_rvalid) return;
    g_node[0].u_mgr.rready_pct = 100;
    while (!(g_node[0].s_rvalid && g_node[0].s_rready)) @(negedge clk);
    g_node[0].u_mgr.rready_pct = 0;
    @(posedge clk);
    @(negedge clk);
    taken = 1;
  endtask

  // Every response granule is in use, by one read that times out and 255 answered reads held
  // behind it on its AXI ID with RREADY low. The timeout's SLVERR frees the only granule, a
  // new read takes it, and the late response arrives while the new read's data waits there.
  task automatic rob_granule_round();
    acg_tb_txn timed;
    acg_tb_txn waiting;
    acg_tb_txn answered[$];
    longint unsigned base;
    longint unsigned start;
    int index;
    int late;
    int sent;
    bit taken;
    string what;
    what = "granules_full";
    late = -1;
    sent = -1;
    base = REMOTE_BASE[1] + ROB_FREE;
    apb_write(0, REG_DST_LIMIT + 12'(4 * node_ids[1]), ROB_DST_LIMIT_OPEN);
    g_node[0].u_mgr.rready_pct = 0;
    rob_hold_memory(REMOTE_BASE[1] + ROB_HELD + 64'h80, REMOTE_BASE[1] + ROB_HELD + 64'hFF);
    index = hdr_events.size();

    // one 128-byte read that times out, then 255 answered reads on the same ID
    timed = g_node[0].u_mgr.make_read(0, REMOTE_BASE[1] + ROB_HELD + 64'h80, 0, 7, BURST_INCR);
    timed.must_fail = 1;
    issue(0, timed);
    for (int unsigned i = 1; i < ROB_GRANULES; i++) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_read(0, base + 64'h100 * i + 64'h80, 0, 6, BURST_INCR);
      answered.push_back(txn);
      issue(0, txn);
    end
    waiting = g_node[0].u_mgr.make_read(1, base + 64'h80, 0, 6, BURST_INCR);
    issue(0, waiting);

    // the SLVERR is the only beat taken
    rob_take_beat(0, ROB_WAIT, taken);
    tb_check(taken && timed.t_done != NEVER && timed.rresp.size() == 1,
             $sformatf("%s: the timed-out read was not answered", what));
    if (!taken) return;
    rob_check_slverr(timed, 4, what);
    tb_check(rob_event(0, 0, waiting.addr, index) < 0,
             $sformatf("%s: a read was sent while every response granule was in use", what));
    foreach (answered[i])
      tb_check(rob_event(2, 1, answered[i].addr, index) >= 0,
               $sformatf("%s: %s had no response before the timeout", what, answered[i].describe()));

    // the freed granule serves the waiting read, whose data then waits in it
    start = cycle;
    while (rob_event(2, 1, waiting.addr, index) < 0 && cycle - start < ROB_WAIT) @(posedge clk);
    sent = rob_event(0, 0, waiting.addr, index);
    tb_check(sent >= 0 && rob_event(2, 1, waiting.addr, index) >= 0,
             $sformatf("%s: the read waiting for a granule got no response", what));
    if (sent >= 0)
      tb_check(hdr_events[sent].cycle > timed.t_done,
               $sformatf("%s: the waiting read left at %0d, before the SLVERR at %0d", what,
                         hdr_events[sent].cycle, timed.t_done));
    quiet(50);

    // the late response arrives
    rob_release_memory();
    start = cycle;
    while (rob_event(2, 1, timed.addr, index) < 0 && cycle - start < ROB_WAIT) @(posedge clk);
    late = rob_event(2, 1, timed.addr, index);
    tb_check(late >= 0, $sformatf("%s: no late response on the link", what));
    quiet(200);
    g_node[0].u_mgr.rready_pct = 100;
    wait_idle(0, ROB_WAIT);

    // the late data reached no granule, so the waiting read holds only its own bytes
    tb_check(waiting.rresp.size() == 1 && waiting.rresp[0] == RESP_OKAY,
             $sformatf("%s: the waiting read was not answered OKAY", what));
    if (waiting.rdata.size() == 1)
      for (int chunk = 4; chunk < 8; chunk++)
        tb_check(waiting.rdata[0][chunk*128+:128] == '0,
                 $sformatf("%s: chunk %0d of the waiting read's beat holds %h", what, chunk,
                           waiting.rdata[0][chunk*128+:128]));
    $display("FIGURE granules_full SLVERR at %0d, waiting read sent at %0d, late response at %0d",
             timed.t_done, sent >= 0 ? hdr_events[sent].cycle : 0,
             late >= 0 ? hdr_events[late].cycle : 0);
  endtask

  // At a request limit of 1 a timed-out read keeps its place in its destination's count, so
  // the next read there leaves only after the late response has been received
  task automatic rob_limit_round();
    acg_tb_txn timed;
    acg_tb_txn waiting;
    longint unsigned start;
    int index;
    int late;
    int sent;
    string what;
    what = "limit_one";
    apb_write(0, REG_DST_LIMIT + 12'(4 * node_ids[1]), {8'd0, 8'd128, 6'd0, 10'd1});
    g_node[0].u_mgr.rready_pct = 100;
    rob_hold_memory(REMOTE_BASE[1] + ROB_HELD + 64'h180, REMOTE_BASE[1] + ROB_HELD + 64'h1FF);
    index = hdr_events.size();
    timed = g_node[0].u_mgr.make_read(2, REMOTE_BASE[1] + ROB_HELD + 64'h180, 0, 7, BURST_INCR);
    timed.must_fail = 1;
    issue(0, timed);
    waiting = g_node[0].u_mgr.make_read(3, REMOTE_BASE[1] + ROB_FREE + 64'h1_8080, 0, 6,
                                        BURST_INCR);
    issue(0, waiting);
    start = cycle;
    while (timed.t_done == NEVER && cycle - start < ROB_WAIT) @(posedge clk);
    rob_check_slverr(timed, 4, what);
    quiet(500);
    tb_check(rob_event(0, 0, waiting.addr, index) < 0,
             $sformatf("%s: a read was sent while the timed-out read held the limit", what));
    rob_release_memory();
    start = cycle;
    while (rob_event(0, 0, waiting.addr, index) < 0 && cycle - start < ROB_WAIT) @(posedge clk);
    late = rob_event(2, 1, timed.addr, index);
    sent = rob_event(0, 0, waiting.addr, index);
    tb_check(late >= 0 && sent >= 0, $sformatf("%s: late response %0d, waiting read sent %0d", what,
                                               late >= 0, sent >= 0));
    if (late >= 0 && sent >= 0)
      tb_check(hdr_events[sent].cycle > hdr_events[late].cycle,
               $sformatf("%s: the waiting read left at %0d, before the late response at %0d", what,
                         hdr_events[sent].cycle, hdr_events[late].cycle));
    wait_idle(0, ROB_WAIT);
    tb_check(waiting.rresp.size() == 1 && waiting.rresp[0] == RESP_OKAY,
             $sformatf("%s: the waiting read was not answered OKAY", what));
    $display("FIGURE limit_one SLVERR at %0d, late response at %0d, waiting read sent at %0d",
             timed.t_done, late >= 0 ? hdr_events[late].cycle : 0,
             sent >= 0 ? hdr_events[sent].cycle : 0);
  endtask

  // Every tag is quarantined behind node B's held memory. One late response frees one tag,
  // which the waiting read must then use with the next generation. Node B queues that read
  // behind the held reads of its source, so it times out in turn.
  task automatic rob_tag_round();
    acg_tb_txn held[$];
    acg_tb_txn waiting;
    longint unsigned start;
    int index;
    int late;
    int sent;
    int unsigned responses;
    bit tags[int unsigned];
    bit released;
    string what;
    what = "tags_full";
    apb_write(0, REG_DST_LIMIT + 12'(4 * node_ids[1]), ROB_DST_LIMIT_OPEN);
    apb_write(0, REG_TAG_TIMEOUT, 1);
    g_node[0].u_mgr.rready_pct = 100;
    rob_hold_memory(REMOTE_BASE[1] + ROB_HELD, REMOTE_BASE[1] + ROB_HELD + 64'h2_FFFF);
    index = hdr_events.size();
    for (int unsigned i = 0; i < NUM_TAGS; i++) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_read(i % 16, REMOTE_BASE[1] + ROB_HELD + 64'h1_0000 +
                                      64'h100 * i, 0, 6, BURST_INCR);
      txn.must_fail = 1;
      held.push_back(txn);
      issue(0, txn);
    end
    waiting = g_node[0].u_mgr.make_read(20, REMOTE_BASE[1] + ROB_FREE + 64'h1_0000, 0, 6,
                                        BURST_INCR);
    waiting.must_fail = 1;
    issue(0, waiting);
    start = cycle;
    foreach (held[i]) while (held[i].t_done == NEVER && cycle - start < ROB_WAIT) @(posedge clk);
    quiet(1000);
    foreach (held[i]) rob_check_slverr(held[i], 1, what);
    for (int k = index; k < hdr_events.size(); k++)
      if (hdr_events[k].monitor == 0 && hdr_events[k].opcode == OP_READ) tags[int'(hdr_events[k].tag)] = 1;
    tb_check(tags.size() == NUM_TAGS, $sformatf("%s: %0d tags on the wire", what, tags.size()));
    tb_check(rob_event(0, 0, waiting.addr, index) < 0,
             $sformatf("%s: a read was sent while every tag was quarantined", what));

    // one held read at node B's memory goes
    index = hdr_events.size();
    @(negedge clk);
    released = 0;
    for (int id = 0; id < 256 && !released; id++)
      if (g_node[1].u_mem.read_jobs[id].size() != 0 && g_node[1].u_mem.read_jobs[id][0].in_hold) begin
        g_node[1].u_mem.read_jobs[id][0].in_hold = 0;
        released = 1;
      end
    tb_check(released, $sformatf("%s: no read held at node B's memory", what));
    start = cycle;
    while (rob_event(0, 0, waiting.addr, index) < 0 && cycle - start < ROB_WAIT) @(posedge clk);
    sent = rob_event(0, 0, waiting.addr, index);
    late = -1;
    responses = 0;
    for (int k = index; k < hdr_events.size(); k++)
      if (hdr_events[k].monitor == 2 && hdr_events[k].opcode >= OP_READ_RESP) begin
        if (late < 0) late = k;
        responses++;
      end
    tb_check(sent >= 0 && late >= 0 && responses == 1,
             $sformatf("%s: %0d late responses, waiting read sent %0d", what, responses, sent >= 0));
    if (sent >= 0 && late >= 0) begin
      $display("FIGURE tags_full late response tag %0d gen %0d at %0d, waiting read tag %0d gen %0d at %0d",
               rob_tag(late), rob_gen(late), hdr_events[late].cycle, rob_tag(sent), rob_gen(sent),
               hdr_events[sent].cycle);
      tb_check(hdr_events[sent].cycle > hdr_events[late].cycle && rob_tag(sent) == rob_tag(late) &&
               rob_gen(sent) == GEN_W'(rob_gen(late) + 1'b1),
               $sformatf("%s: the freed tag %0d gen %0d came back as tag %0d gen %0d", what,
                         rob_tag(late), rob_gen(late), rob_tag(sent), rob_gen(sent)));
    end

    // the rest come back late
    start = cycle;
    while (waiting.t_done == NEVER && cycle - start < ROB_WAIT) @(posedge clk);
    rob_check_slverr(waiting, 1, what);
    index = hdr_events.size();
    rob_release_memory();
    start = cycle;
    responses = 0;
    while (responses < NUM_TAGS - 1 && cycle - start < ROB_WAIT) begin
      repeat (50) @(posedge clk);
      responses = 0;
      for (int k = index; k < hdr_events.size(); k++)
        if (hdr_events[k].monitor == 2 && hdr_events[k].opcode >= OP_READ_RESP &&
            hdr_events[k].addr != ADDR_W'(waiting.addr))
          responses++;
    end
    tb_check(responses == NUM_TAGS - 1, $sformatf("%s: %0d of %0d late responses", what, responses,
                                                  NUM_TAGS - 1));
    wait_idle(0, ROB_WAIT);
    quiet(1000);
  endtask

  task automatic test_rob_tags_full();
    rob_setup(4);
    rob_granule_round();
    rob_limit_round();
    rob_tag_round();
    rob_check_credits("tags_full");
    rob_check_timeouts(3 + NUM_TAGS, "tags_full");
    rob_end();
  endtask

  // Split bursts with one piece held at node B's memory past the timeout. Each is followed on
  // its AXI ID by a request to a second destination, node 33, which node B answers DECERR.
  task automatic test_rob_split_timeout();
    longint unsigned block;
    longint unsigned page;
    longint unsigned mask;
    longint unsigned start;
    acg_tb_txn bursts[$];
    acg_tb_txn followers[$];
    acg_tb_txn txn;
    int unsigned positions[3];
    int unsigned ticks;
    ticks = 2;
    positions = '{0, 1, 3};
    rob_setup(ticks);
    page = DISABLED_BASE >> WINDOW_LSB;
    mask = ~((REGION_BYTES >> WINDOW_LSB) - 1) & 64'hF_FFFF_FFFF;
    g_node[0].u_mon_tx.dst_id = -1;
    apb_write(0, REG_WINDOW + 12'h14, {1'b1, 17'd0, 6'(OTHER_NODE), 4'd0, page[35:32]});
    model.set_window(0, 1, 1, page, mask, OTHER_NODE);
    block = REMOTE_BASE[1] + ROB_HELD + 64'h400;
    rob_hold_memory(block, block + 64'hFF);

    // 1 KB reads whose first, second or last piece is the held block
    foreach (positions[p]) begin
      txn = g_node[0].u_mgr.make_read(1 + p, block - 64'h100 * positions[p], 7, 7, BURST_INCR);
      txn.may_fail = 1;
      bursts.push_back(txn);
      issue(0, txn);
      txn = g_node[0].u_mgr.make_read(1 + p, DISABLED_BASE + 64'h1000 * p, 1, 7, BURST_INCR);
      followers.push_back(txn);
      issue(0, txn);
      txn = g_node[0].u_mgr.make_read(1 + p, REMOTE_BASE[1] + ROB_FREE + 64'h1000 * p, 1, 7,
                                      BURST_INCR);
      followers.push_back(txn);
      issue(0, txn);
    end
    start = cycle;
    foreach (bursts[i]) while (bursts[i].t_done == NEVER && cycle - start < ROB_WAIT) @(posedge clk);
    foreach (bursts[i]) begin
      string statuses;
      statuses = "";
      tb_check(bursts[i].rresp.size() == 8, $sformatf("split: %s answered with %0d beats",
                                                      bursts[i].describe(), bursts[i].rresp.size()));
      foreach (bursts[i].rresp[beat]) begin
        logic [AXI_RESP_W-1:0] want;
        want = (beat / 2 == positions[i]) ? RESP_SLVERR : RESP_OKAY;
        statuses = {statuses, bursts[i].rresp[beat] == RESP_OKAY ? "O" : "S"};
        tb_check(bursts[i].rresp[beat] == want,
                 $sformatf("split: %s beat %0d RRESP %0d, expected %0d", bursts[i].describe(), beat,
                           bursts[i].rresp[beat], want));
      end
      $display("FIGURE split read with piece %0d held: beats %s", positions[i], statuses);
      rob_check_slverr(bursts[i], ticks, "split");
    end
    wait_idle(0, ROB_WAIT);
    foreach (followers[i])
      tb_check(followers[i].t_done > bursts[i/2].t_done,
               $sformatf("split: %s answered before the burst ahead of it on its ID",
                         followers[i].describe()));
    rob_release_memory();
    quiet(1500);

    // 1 KB writes with the last piece held, then with the first piece held, whose B holds the
    // later pieces' B behind it at node B's memory
    bursts = {};
    followers = {};
    rob_hold_memory(block, block + 64'hFF);
    txn = g_node[0].u_mgr.make_write(9, block - 64'h300, 7, 7, BURST_INCR, 0);
    txn.must_fail = 1;
    bursts.push_back(txn);
    issue(0, txn);
    txn = g_node[0].u_mgr.make_write(9, DISABLED_BASE + 64'h4000, 0, 7, BURST_INCR, 0);
    followers.push_back(txn);
    issue(0, txn);
    txn = g_node[0].u_mgr.make_write(10, block, 7, 7, BURST_INCR, 0);
    txn.must_fail = 1;
    bursts.push_back(txn);
    issue(0, txn);
    txn = g_node[0].u_mgr.make_write(10, DISABLED_BASE + 64'h5000, 0, 7, BURST_INCR, 0);
    followers.push_back(txn);
    issue(0, txn);
    start = cycle;
    foreach (bursts[i]) while (bursts[i].t_done == NEVER && cycle - start < ROB_WAIT) @(posedge clk);
    foreach (bursts[i]) begin
      tb_check(bursts[i].got_b && bursts[i].bresp == RESP_SLVERR,
               $sformatf("split: %s B %0d, expected SLVERR", bursts[i].describe(), bursts[i].bresp));
      rob_check_slverr(bursts[i], ticks, "split");
    end
    wait_idle(0, ROB_WAIT);
    foreach (followers[i])
      tb_check(followers[i].bresp == RESP_DECERR && followers[i].t_done > bursts[i].t_done,
               $sformatf("split: %s B %0d at %0d, burst ahead of it at %0d", followers[i].describe(),
                         followers[i].bresp, followers[i].t_done, bursts[i].t_done));
    rob_release_memory();
    quiet(2000);
    rob_check_credits("split");
    rob_check_timeouts(3 + 1 + 4, "split");
    apb_write(0, REG_WINDOW + 12'h14, {18'd0, 6'(node_ids[1]), 4'd0, page[35:32]});
    model.set_window(0, 1, 0, page, mask, node_ids[1]);
    g_node[0].u_mon_tx.dst_id = node_ids[1];
    // node B generated DECERR for node 33
    check_irq_source(1, IRQ_DECERR, "split");
    rob_end();
  endtask

  `undef ROB_LINE

  `ACG_TB_TEST(test_name == "rob_timeout_edge", RANDOM_TRAFFIC_KNOBS,
               test_rob_timeout_edge();)
  `ACG_TB_TEST(test_name == "rob_tags_full", RANDOM_TRAFFIC_KNOBS,
               test_rob_tags_full();)
  `ACG_TB_TEST(test_name == "rob_split_timeout", RANDOM_TRAFFIC_KNOBS,
               test_rob_split_timeout();)
`endif
