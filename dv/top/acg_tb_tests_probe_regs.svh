`ifndef ACG_TB_COMPLETER_B
  localparam logic [11:0] REG_ACK_DELAY = 12'h02C;
  localparam logic [11:0] REG_RSP_GRANT_LIMIT = 12'h034;
  localparam logic [11:0] REG_PM_THRESHOLD = 12'h050;
  localparam longint unsigned REGS_OFFSET = 64'h78_0000;
  localparam logic [31:0] HOLD_LIMIT_RESET = {8'd0, 8'd128, 6'd0, 10'd512};
  localparam logic [31:0] PM_THRESHOLD_RESET = {16'd448, 16'd224};
  // past the reset REPLAY_LIMIT of 16
  localparam int unsigned REGS_REPLAYS = 20;
  localparam int unsigned REGS_HOLD = 3000;
  // x1 flit, writes reaching the packer
  localparam int unsigned REGS_FLIT_X1 = 8;
  localparam int unsigned REGS_QUEUE = 100;

  // requests of node A to node B are counted from the request header sent to the response
  // header received. A request stays in its destination's count at least that long.
  function automatic void regs_in_flight(int unsigned first, output int unsigned requests_max,
                                         output int unsigned writes_max);
    bit open[int unsigned];
    bit write_open[int unsigned];
    requests_max = 0;
    writes_max = 0;
    for (int unsigned k = first; k < hdr_events.size(); k++) begin
      int unsigned tag;
      tag = int'(hdr_events[k].tag);
      if (hdr_events[k].monitor == 0 && hdr_events[k].opcode < OP_READ_RESP) begin
        open[tag] = 1;
        if (hdr_events[k].opcode != OP_READ) write_open[tag] = 1;
      end else if (hdr_events[k].monitor == 2 && hdr_events[k].opcode >= OP_READ_RESP) begin
        open.delete(tag);
        write_open.delete(tag);
      end
      if (open.size() > requests_max) requests_max = open.size();
      if (write_open.size() > writes_max) writes_max = write_open.size();
    end
  endfunction

  task automatic regs_write_check(int node, logic [11:0] addr, logic [31:0] value);
    logic [31:0] readback;
    logic [31:0] unused;
    bit error;
    apb_access(node, 1'b1, addr, value, unused, error);
    tb_check(!error, $sformatf("node %0d register %h: write of %h answered PSLVERR", node, addr,
                               value));
    apb_access(node, 1'b0, addr, '0, readback, error);
    tb_check(!error && readback == value,
             $sformatf("node %0d register %h: wrote %h, read %h", node, addr, value, readback));
  endtask

  task automatic regs_block(int node, bit write, int unsigned id, longint unsigned addr,
                            output acg_tb_txn txn);
    if (write) single_write(node, id, addr, 0, txn);
    else single_read(node, id, addr, 0, txn);
  endtask

  // lanes settle and stay
  task automatic regs_lanes_hold(string what, logic [LANES-1:0] mask, longint unsigned limit,
                                 output longint unsigned reached_at);
    bit reached;
    bit left;
    longint unsigned start;
    wait_lanes(mask, limit, reached);
    reached_at = reached ? cycle : NEVER;
    tb_check(reached, $sformatf("%s: lanes %b %b, expected %b within %0d cycles", what,
                                lanes_of(0), lanes_of(1), mask, limit));
    if (!reached) return;
    $display("[%0d] %s: lanes at %b", cycle, what, mask);
    left = 0;
    start = cycle;
    while (cycle - start < REGS_HOLD) begin
      if (!lanes_settled(mask)) left = 1;
      @(posedge clk);
    end
    tb_check(!left, $sformatf("%s: lanes left %b within %0d cycles (%b %b)", what, mask,
                              REGS_HOLD, lanes_of(0), lanes_of(1)));
  endtask

  // limits at their field tops
  task automatic test_regs_limits_high();
    int unsigned requests_max;
    int unsigned writes_max;
    acg_tb_txn txn;
    knobs_set_by_test(test_label, "mem_lat_min mem_lat_max");

    // node A toward node B
    regs_write_check(0, REG_DST_LIMIT + 12'(4 * node_ids[1]), {8'd0, 8'd255, 6'd0, 10'd1023});
    regs_write_check(0, REG_RSP_GRANT_LIMIT, 32'd255);

    // a timeout field without bit 15 would take this as one tick, which node B's slow memory
    // below exceeds, so every read would end in SLVERR
    regs_write_check(0, REG_TAG_TIMEOUT, 32'h8001);

    // node B for node A's source
    regs_write_check(1, REG_ADMIT_LIMIT + 12'(4 * node_ids[0]), 32'd255);
    regs_write_check(1, REG_HOLD_LIMIT + 12'(4 * node_ids[0]), {8'd0, 8'd255, 6'd0, 10'd1023});
    regs_write_check(1, REG_RSP_GRANT_LIMIT, 32'd255);
    regs_write_check(1, REG_TAG_TIMEOUT, 32'hFFFF);

    // top bits alone, node B toward node A
    regs_write_check(1, REG_DST_LIMIT + 12'(4 * node_ids[0]), {8'd0, 8'h80, 6'd0, 10'h200});
    regs_write_check(0, REG_HOLD_LIMIT + 12'(4 * node_ids[1]), {8'd0, 8'h80, 6'd0, 10'h200});
    regs_write_check(0, REG_ADMIT_LIMIT + 12'(4 * node_ids[1]), 32'h80);

    // slow memory at node B
    g_node[1].u_mem.latency_min = 2500;
    g_node[1].u_mem.latency_max = 3000;
    hdr_events = {};
    record_headers = 1;
    fork
      begin
        for (int unsigned i = 0; i < 256; i++)
          regs_block(0, 1, i % 8, REMOTE_BASE[1] + REGS_OFFSET + 64'h100 * i, txn);
        for (int unsigned i = 0; i < 288; i++)
          regs_block(0, 0, 8 + i % 8, REMOTE_BASE[1] + REGS_OFFSET + 64'h1_0000 + 64'h100 * i,
                     txn);
      end
      g_node[1].u_mgr.random_traffic(100);
    join
    wait_idle(0, 100000);
    wait_idle(1, 100000);
    record_headers = 0;
    regs_in_flight(0, requests_max, writes_max);
    $display("FIGURE regs_limits_high node A to node B: requests in flight %0d, write pieces %0d, reads open at node B's memory %0d",
             requests_max, writes_max, g_node[1].u_mem.max_open_reads);

    // above the reset limits
    tb_check(requests_max > 256 && requests_max <= NUM_TAGS,
             $sformatf("limits_high: %0d requests in flight at DST_LIMIT.REQ 1023", requests_max));
    tb_check(writes_max > 128 && writes_max <= 255,
             $sformatf("limits_high: %0d write pieces in flight at DST_LIMIT.WRITE 255",
                       writes_max));
    tb_check(g_node[1].u_mem.max_open_reads <= 128,
             $sformatf("limits_high: %0d reads open at node B's memory, 128 issue entries",
                       g_node[1].u_mem.max_open_reads));
    irq_must_be_clear(0, IRQ_HOLD_EXCESS, "limits_high");
    irq_must_be_clear(1, IRQ_HOLD_EXCESS, "limits_high");
    irq_must_be_clear(0, IRQ_TAG_TIMEOUT, "limits_high");
    irq_must_be_clear(1, IRQ_TAG_TIMEOUT, "limits_high");

    g_node[1].u_mem.latency_min = 10;
    g_node[1].u_mem.latency_max = 60;
    traffic_both(100);
  endtask

  // limits at one and zero
  task automatic test_regs_limits_low();
    int unsigned first;
    int unsigned requests_max;
    int unsigned writes_max;
    longint unsigned start;
    bit reads_done;
    acg_tb_txn txn;
    acg_tb_txn writes[$];
    acg_tb_txn reads[$];
    knobs_set_by_test(test_label, "mem_lat_min mem_lat_max");
    g_node[1].u_mem.latency_min = 100;
    g_node[1].u_mem.latency_max = 200;
    hdr_events = {};
    record_headers = 1;

    // one request at a time
    regs_write_check(0, REG_DST_LIMIT + 12'(4 * node_ids[1]), {8'd0, 8'd255, 6'd0, 10'd1});
    regs_write_check(1, REG_HOLD_LIMIT + 12'(4 * node_ids[0]), {8'd0, 8'd1, 6'd0, 10'd1});

    // atomics on IDs of their own
    for (int unsigned i = 0; i < 24; i++) begin
      longint unsigned addr;
      addr = REMOTE_BASE[1] + REGS_OFFSET + 64'h100 * i;
      if (i % 6 == 5) begin
        txn = g_node[0].u_mgr.make_atomic(16 + i / 6, addr + 8 * (i % 16), 3,
                                          {ATOP_LOAD, 1'b0, AOP_ADD}, 128'(i + 1), '0);
        issue(0, txn);
      end else begin
        regs_block(0, i % 2 == 0, i % 8, addr, txn);
      end
    end
    wait_idle(0, 40000);
    regs_in_flight(0, requests_max, writes_max);
    $display("FIGURE regs_limits_low DST_LIMIT.REQ 1: requests in flight %0d", requests_max);
    tb_check(requests_max == 1,
             $sformatf("limits_low: %0d requests in flight at DST_LIMIT.REQ 1", requests_max));
    irq_must_be_clear(1, IRQ_HOLD_EXCESS, "limits_low at HOLD_LIMIT 1");
    regs_write_check(1, REG_HOLD_LIMIT + 12'(4 * node_ids[0]), HOLD_LIMIT_RESET);

    // write limit of zero
    regs_write_check(0, REG_DST_LIMIT + 12'(4 * node_ids[1]), {8'd0, 8'd0, 6'd0, 10'd256});
    first = hdr_events.size();
    for (int unsigned i = 0; i < 4; i++) begin
      regs_block(0, 1, 1 + i, REMOTE_BASE[1] + REGS_OFFSET + 64'h2000 + 64'h100 * i, txn);
      writes.push_back(txn);
    end
    repeat (20) @(posedge clk);
    for (int unsigned i = 0; i < 6; i++) begin
      regs_block(0, 0, 8 + i, REMOTE_BASE[1] + REGS_OFFSET + 64'h3000 + 64'h100 * i, txn);
      reads.push_back(txn);
    end
    start = cycle;
    reads_done = 0;
    while (!reads_done && cycle - start < 20000) begin
      reads_done = 1;
      foreach (reads[i]) if (reads[i].rresp.size() != 2) reads_done = 0;
      @(posedge clk);
    end
    tb_check(reads_done, "limits_low: reads not answered while DST_LIMIT.WRITE is 0");
    quiet(1000);
    tb_check(requests_sent(NODE_A, first, 0, 1) == 0,
             $sformatf("limits_low: %0d write pieces sent at DST_LIMIT.WRITE 0",
                       requests_sent(NODE_A, first, 0, 1)));
    foreach (writes[i])
      tb_check(!writes[i].got_b,
               $sformatf("limits_low: %s answered at DST_LIMIT.WRITE 0", writes[i].describe()));

    // one write at a time
    first = hdr_events.size();
    regs_write_check(0, REG_DST_LIMIT + 12'(4 * node_ids[1]), {8'd0, 8'd1, 6'd0, 10'd256});
    wait_idle(0, 40000);
    regs_in_flight(first, requests_max, writes_max);
    $display("FIGURE regs_limits_low DST_LIMIT.WRITE 1: write pieces in flight %0d", writes_max);
    tb_check(writes_max == 1,
             $sformatf("limits_low: %0d write pieces in flight at DST_LIMIT.WRITE 1", writes_max));
    foreach (writes[i])
      tb_check(writes[i].got_b && writes[i].bresp == RESP_OKAY,
               $sformatf("limits_low: %s not answered OKAY once DST_LIMIT.WRITE was 1",
                         writes[i].describe()));
    record_headers = 0;

    irq_must_be_clear(1, IRQ_HOLD_EXCESS, "limits_low at the reset HOLD_LIMIT");

    // a granule limit of zero is passed by every write and no read, a header limit of zero by
    // every request
    regs_write_check(0, REG_DST_LIMIT + 12'(4 * node_ids[1]), DST_LIMIT_RESET);
    regs_write_check(1, REG_HOLD_LIMIT + 12'(4 * node_ids[0]), {8'd0, 8'd0, 6'd0, 10'd1023});
    for (int unsigned i = 0; i < 4; i++)
      regs_block(0, 0, i, REMOTE_BASE[1] + REGS_OFFSET + 64'h4000 + 64'h100 * i, txn);
    wait_idle(0, 40000);
    irq_must_be_clear(1, IRQ_HOLD_EXCESS, "limits_low, reads at HOLD_LIMIT.GRANULE 0");
    for (int unsigned i = 0; i < 2; i++)
      regs_block(0, 1, i, REMOTE_BASE[1] + REGS_OFFSET + 64'h4400 + 64'h100 * i, txn);
    wait_idle(0, 40000);
    check_irq_source(1, IRQ_HOLD_EXCESS, "limits_low, writes at HOLD_LIMIT.GRANULE 0");
    regs_write_check(1, REG_HOLD_LIMIT + 12'(4 * node_ids[0]), {8'd0, 8'd255, 6'd0, 10'd0});
    for (int unsigned i = 0; i < 2; i++)
      regs_block(0, 0, i, REMOTE_BASE[1] + REGS_OFFSET + 64'h4800 + 64'h100 * i, txn);
    wait_idle(0, 40000);
    check_irq_source(1, IRQ_HOLD_EXCESS, "limits_low, reads at HOLD_LIMIT.HDR 0");
    regs_write_check(1, REG_HOLD_LIMIT + 12'(4 * node_ids[0]), HOLD_LIMIT_RESET);

    // no response grant
    g_node[1].u_mem.latency_min = 10;
    g_node[1].u_mem.latency_max = 60;
    regs_write_check(0, REG_RSP_GRANT_LIMIT, 32'd0);
    regs_write_check(1, REG_RSP_GRANT_LIMIT, 32'd0);
    traffic_both(150);
    wait_idle(0, 40000);
    wait_idle(1, 40000);
    set_both(REG_RSP_GRANT_LIMIT, 32'd8);
  endtask

  // replay limit of zero
  task automatic test_regs_link_timers();
    int unsigned runs_before;
    longint unsigned start;
    acg_tb_txn txn;
    acg_tb_txn reads[$];
    regs_write_check(0, REG_REPLAY_LIMIT, 32'd0);
    regs_write_check(1, REG_REPLAY_LIMIT, 32'd0);
    counters_snapshot(0);
    watch_links();
    runs_before = g_node[1].u_chan.replay_runs;
    g_node[1].u_chan.blackout = 1;
    for (int unsigned i = 0; i < 8; i++) begin
      regs_block(0, 0, i, REMOTE_BASE[1] + REGS_OFFSET + 64'h100 * i, txn);
      reads.push_back(txn);
    end
    start = cycle;
    while (g_node[1].u_chan.replay_runs - runs_before < REGS_REPLAYS && cycle - start < 60000)
      @(posedge clk);
    $display("[%0d] link_timers: %0d replays of node A in %0d cycles of lost flits", cycle,
             g_node[1].u_chan.replay_runs - runs_before, cycle - start);
    tb_check(g_node[1].u_chan.replay_runs - runs_before >= REGS_REPLAYS,
             $sformatf("link_timers: %0d replays of node A, expected %0d",
                       g_node[1].u_chan.replay_runs - runs_before, REGS_REPLAYS));
    g_node[1].u_chan.blackout = 0;
    wait_idle(0, 20000);
    stop_watching();
    tb_check(link_falls[0] == 0 && link_falls[1] == 0,
             $sformatf("link_timers: link went down %0d times on node A, %0d on node B",
                       link_falls[0], link_falls[1]));
    foreach (reads[i])
      tb_check(reads[i].rresp.size() == 2 && reads[i].rresp[0] == RESP_OKAY &&
               reads[i].rresp[1] == RESP_OKAY,
               $sformatf("link_timers: %s not answered OKAY", reads[i].describe()));
    irq_must_be_clear(0, IRQ_REPLAY_LIMIT, "link_timers");
    irq_must_be_clear(0, IRQ_LINK_DOWN, "link_timers");
    irq_must_be_clear(1, IRQ_PEER_RESET, "link_timers");
    log_must_be_empty(0, ERR_LINK_DOWN, "link_timers");
    counter_follows(0, CNT_REPLAYS, 0, "link_timers");
    set_both(REG_REPLAY_LIMIT, 32'd16);

    // acknowledge delays at both ends
    regs_write_check(0, REG_ACK_DELAY, 32'd0);
    regs_write_check(1, REG_ACK_DELAY, 32'd255);
    traffic_both(150);
    wait_idle(0, 40000);
    wait_idle(1, 40000);
    set_both(REG_ACK_DELAY, 32'd16);
    traffic_both(50);
  endtask

  // predictor settings at their ends
  task automatic test_regs_pm_thresholds();
    logic [31:0] predict;
    logic [31:0] interval;
    longint unsigned x2_at;
    longint unsigned x1_at;
    longint unsigned x4_at;
    longint unsigned x1_advertised;
    longint unsigned drain_end;
    longint unsigned written;
    longint unsigned start;
    longint unsigned bound;
    acg_tb_txn txn;
    predict = pm_ctrl(1, 0, 1, WIDTH_IDLE);
    set_both(REG_PM_WINDOW, 32'd256);
    set_both(REG_PM_DWELL, 32'd0);
    set_both(REG_PM_BACKLOG, 32'd255);
    traffic_stop = 0;
    fork
      paced_traffic(0, 50, 50);
      paced_traffic(1, 50, 50);
      begin
        // every window medium
        set_both(REG_PM_THRESHOLD, {16'd65535, 16'd0});
        regs_write_check(0, REG_PM_THRESHOLD, {16'd65535, 16'd0});
        set_both(REG_PM_CTRL, predict);
        regs_lanes_hold("every window medium", 4'b0011, 4 * 256 + 3 * WIDTH_CHANGE_LIMIT, x2_at);

        // a window of one cycle carries at most one beat, so it is quiet below two beats,
        // while a window of 256 cycles at this load would be busy
        adv_target[0] = WIDTH_X1;
        adv_cycle[0] = NEVER;
        adv_armed[0] = 1;
        set_both(REG_PM_WINDOW, 32'd1);
        regs_write_check(0, REG_PM_WINDOW, 32'd1);
        set_both(REG_PM_THRESHOLD, {16'd2, 16'd2});
        regs_lanes_hold("window of one cycle", 4'b0001, 3 * WIDTH_CHANGE_LIMIT, x1_at);
        adv_armed[0] = 0;
        x1_advertised = adv_cycle[0];

        // node A held payload for the change at most from its first flit with target x1 until
        // the lanes were at x1, so a backlog run may start that long after at the latest
        drain_end = x1_at + (x1_at - x1_advertised) + REGS_FLIT_X1;

        // backlog of one cycle
        adv_target[0] = WIDTH_X4;
        adv_cycle[0] = NEVER;
        adv_armed[0] = 1;
        apb_read(0, REG_CTRL_INTERVAL, interval);
        regs_write_check(0, REG_PM_BACKLOG, 32'd0);
        written = cycle;
        start = written > drain_end ? written : drain_end;
        bound = interval + 1 + 4 * PM_PORT_ALLOWANCE + 1 + REGS_QUEUE;
        for (int unsigned i = 0; i < 8; i++)
          regs_block(0, 1, i, REMOTE_BASE[1] + REGS_OFFSET + 64'h5000 + 64'h100 * i, txn);
        while (adv_cycle[0] == NEVER && cycle < start + REGS_HOLD) @(posedge clk);
        adv_armed[0] = 0;
        $display("FIGURE regs_pm_thresholds PM_BACKLOG 0: node A first advertised x1 at %0d, lanes at x1 at %0d, run allowed from %0d, PM_BACKLOG written at %0d, x4 advertised at %0d, bound %0d cycles",
                 x1_advertised, x1_at, drain_end, written, figure(adv_cycle[0]), bound);
        tb_check(adv_cycle[0] != NEVER && adv_cycle[0] <= start + bound,
                 $sformatf("PM_BACKLOG 0: node A advertised x4 at %0d, expected by %0d",
                           figure(adv_cycle[0]), start + bound));

        // every window with a beat is busy
        set_both(REG_PM_WINDOW, 32'd256);
        set_both(REG_PM_THRESHOLD, 32'd0);
        regs_lanes_hold("every window with a beat busy", 4'b1111, 2 * 256 + 3 * WIDTH_CHANGE_LIMIT,
                        x4_at);
        traffic_stop = 1;
      end
    join
    wait_idle(0, 40000);
    wait_idle(1, 40000);
    set_both(REG_PM_CTRL, pm_ctrl(0, 1, 0, WIDTH_IDLE));
    set_both(REG_PM_THRESHOLD, PM_THRESHOLD_RESET);
    set_both(REG_PM_WINDOW, 32'd1024);
    set_both(REG_PM_DWELL, 32'd2048);
    set_both(REG_PM_BACKLOG, 32'd128);
    power_test_end();
    traffic_both(40);
  endtask

  `ACG_TB_TEST(test_name == "regs_limits_high", RANDOM_TRAFFIC_KNOBS,
               test_regs_limits_high();)
  `ACG_TB_TEST(test_name == "regs_limits_low", RANDOM_TRAFFIC_KNOBS,
               test_regs_limits_low();)
  `ACG_TB_TEST(test_name == "regs_link_timers", RANDOM_TRAFFIC_KNOBS,
               test_regs_link_timers();)
  `ACG_TB_TEST(test_name == "regs_pm_thresholds", RANDOM_TRAFFIC_KNOBS,
               test_regs_pm_thresholds();)
`endif
