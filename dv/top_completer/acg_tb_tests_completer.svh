  localparam logic [11:0] REG_RSP_DROPPED = 12'hA44;
  localparam int unsigned IRQ_NAK = 7;
  localparam int unsigned IRQ_DECERR = 9;
  localparam int unsigned IRQ_RSP_DROPPED = 13;
  localparam logic [3:0] OPCODE_READ_RESP = 4'h8;
  localparam logic [3:0] OPCODE_WRITE_RESP = 4'h9;
  localparam logic [3:0] OPCODE_ATOMIC_RESP = 4'hA;

  // DECERR that node A's window misses raise, required wherever node A's IRQ_STATUS is cleared
  bit decerr_verified;

  initial decerr_verified = 0;

  function automatic logic [31:0] decerr_required(int node);
    if (node != 0 || !cover_hits.exists("window_miss") || cover_hits["window_miss"] == 0) return 0;
    decerr_verified = 1;
    return 32'd1 << IRQ_DECERR;
  endfunction

  // node B only answers, so neither node may send the other kind of transaction
  always @(posedge clk) begin
    if (g_node[1].u_mon_tx.headers[VC_REQ] != 0)
      tb_fault("completer_sent_request", "node B, the completer-only variant, sent a request");
    if (g_node[0].u_mon_tx.headers[VC_RSP] != 0)
      tb_fault("endpoint_sent_response", "node A sent a response with no request from node B");
    if (g_node[0].u_mem.reads_seen + g_node[0].u_mem.writes_seen != 0)
      tb_fault("endpoint_memory_used", "node A's local memory was accessed");
  end

  // the completer's local read channel never waits, from shortly after its reset
  int unsigned cycles_out_of_reset;

  initial cycles_out_of_reset = 0;

  always @(posedge clk) begin
    if (!rst_n[1]) cycles_out_of_reset <= 0;
    else if (cycles_out_of_reset < 3) cycles_out_of_reset <= cycles_out_of_reset + 1;
    if (rst_n[1] && cycles_out_of_reset >= 2 && !g_node[1].m_rready)
      tb_fault("completer_rready_low", "node B lowered RREADY on its manager port");
  end

  // a transaction header laid out by the interface specification
  function automatic logic [SLOT_W-1:0] response_header(logic [3:0] opcode, int src, int dst,
                                                        int unsigned tag, int unsigned gen,
                                                        longint unsigned addr,
                                                        int unsigned len_m1, bit has_data,
                                                        int unsigned size, logic [5:0] atop,
                                                        logic [1:0] resp);
    logic [SLOT_W-1:0] header;
    int unsigned first;
    int unsigned last;
    first = int'(addr % BLOCK_BYTES) / 16;
    last = int'((addr % BLOCK_BYTES) + len_m1) / 16;
    header = '0;
    header[0] = 1'b1;
    header[4:1] = opcode;
    header[10:5] = 6'(src);
    header[16:11] = 6'(dst);
    header[25:17] = 9'(tag);
    header[28:26] = 3'(gen);
    header[76:29] = 48'(addr);
    header[84:77] = 8'(len_m1);
    header[88:85] = 4'(first);
    header[92:89] = 4'(last);
    header[93] = has_data;
    header[97:95] = 3'(size);
    header[103:98] = atop;
    header[105:104] = resp;
    return header;
  endfunction

  // a response from node A that node B never asked for, with its data chunks
  function automatic void queue_response(int unsigned kind);
    injection_t item;
    longint unsigned addr;
    int unsigned len_m1;
    addr = REMOTE_BASE[0] + 64'h100 * ($urandom % 64);
    case (kind % 4)
      0: begin
        item.header = response_header(OPCODE_WRITE_RESP, node_ids[0], node_ids[1], $urandom,
                                      $urandom, addr, 255, 0, 0, '0, RESP_OKAY);
        item.chunks = 0;
      end
      1: begin
        addr += 64'h20;
        len_m1 = 31;
        item.header = response_header(OPCODE_READ_RESP, node_ids[0], node_ids[1], $urandom,
                                      $urandom, addr, len_m1, 1, 0, '0, RESP_OKAY);
        item.chunks = 2;
      end
      2: begin
        addr += 64'h48;
        item.header = response_header(OPCODE_ATOMIC_RESP, node_ids[0], node_ids[1], $urandom,
                                      $urandom, addr, 7, 1, 3, {ATOP_LOAD, 4'h0}, RESP_OKAY);
        item.chunks = 1;
      end
      default: begin
        item.header = response_header(OPCODE_READ_RESP, node_ids[0], node_ids[1], $urandom,
                                      $urandom, addr, 255, 0, 0, '0, RESP_SLVERR);
        item.chunks = 0;
      end
    endcase
    for (int unsigned k = 0; k < 4; k++) item.data[k] = {$urandom, $urandom, $urandom, $urandom};
    g_node[1].u_chan.inject_queue.push_back(item);
  endfunction

  task automatic completer_smoke();
    for (int i = 0; i < 4; i++) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_write(i, REMOTE_BASE[1] + 64'h1000 * i, 1, 7, BURST_INCR, i[0]);
      issue(0, txn);
    end
    wait_idle(0, 20000);
    for (int i = 0; i < 4; i++) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_read(i + 4, REMOTE_BASE[1] + 64'h1000 * i, 1, 7, BURST_INCR);
      issue(0, txn);
    end
    wait_idle(0, 20000);
    g_node[0].u_mgr.random_traffic(plusarg_int("traffic", 40));
  endtask

  // node A's random traffic, on a clean or an impaired link
  task automatic completer_random();
    link_knobs();
    g_node[0].u_mgr.random_traffic(plusarg_int("traffic", 600));
    wait_idle(0, 60000);
    report_channels();
    if (test_name == "link_errors" || test_name == "soak") begin
      tb_check(g_node[1].u_chan.flits_dropped + g_node[1].u_chan.flits_flipped != 0 &&
                   g_node[0].u_chan.flits_dropped + g_node[0].u_chan.flits_flipped != 0,
               $sformatf("%s: the channel did not damage flits in both directions", test_name));
      tb_check(g_node[0].u_mon_tx.flits_replayed != 0,
               $sformatf("%s: node A replayed no flit", test_name));
      tb_check(g_node[1].u_mon_tx.flits_replayed != 0,
               $sformatf("%s: node B replayed no flit", test_name));
    end
  endtask

  // forced x4 to x1 and back under full traffic, started by either node; the 2,000-cycle
  // target holds on a clean link, and with channel errors a change may wait for a replay
  // timeout at the narrow width, so only its completion is required
  task automatic completer_width_change(int initiator);
    longint unsigned down;
    longint unsigned up;
    longint unsigned limit;
    int unsigned payload_start[2];
    bit reached;
    bit impaired;
    impaired = plusarg_int("flip", 0) + plusarg_int("drop", 0) + plusarg_int("dup", 0) != 0;
    limit = impaired ? 30000 : 3 * WIDTH_CHANGE_LIMIT;
    set_pm(pm_ctrl(0, 0, 0, WIDTH_X4), pm_ctrl(0, 0, 0, WIDTH_X4));
    traffic_stop = 0;
    fork
      full_traffic(0, 50);
      begin
        repeat (plusarg_int("settle", 3000)) @(posedge clk);
        tb_check(lanes_settled(4'b1111), $sformatf("lanes %b %b before the change", lanes_of(0),
                                                   lanes_of(1)));
        width_change(initiator, WIDTH_X1, pm_ctrl(0, 0, 1, WIDTH_X1), 1, limit, down);
        payload_start[0] = payload_sent[0];
        payload_start[1] = payload_sent[1];
        repeat (plusarg_int("hold", 4000)) @(posedge clk);
        tb_check(lanes_settled(4'b0001), $sformatf("lanes %b %b while held at x1", lanes_of(0),
                                                   lanes_of(1)));
        tb_check(payload_sent[0] > payload_start[0] && payload_sent[1] > payload_start[1],
                 "no payload flit sent at x1");
        width_change(initiator, WIDTH_X4, pm_ctrl(0, 0, 1, WIDTH_X4), 1, limit, up);
        repeat (plusarg_int("settle", 3000)) @(posedge clk);
        traffic_stop = 1;
      end
    join
    wait_idle(0, 60000);
    wait_lanes(4'b1111, 100, reached);
    tb_check(reached, $sformatf("lanes %b %b at the end", lanes_of(0), lanes_of(1)));
    if (impaired) begin
      $display("FIGURE width_change_with_link_errors x4 to x1 %0d, x1 to x4 %0d cycles, started by node %s",
               figure(down), figure(up), initiator == 0 ? "A" : "B");
      tb_check(down != NEVER && up != NEVER, "a width change with link errors did not complete");
      tb_check(g_node[0].u_mon_tx.flits_replayed != 0 && g_node[1].u_mon_tx.flits_replayed != 0,
               "width change with link errors: a node replayed no flit");
      return;
    end
    $display("FIGURE width_change_x4_to_x1_cycles %0d started by node %s (target at most %0d)",
             figure(down), initiator == 0 ? "A" : "B", WIDTH_CHANGE_LIMIT);
    $display("FIGURE width_change_x1_to_x4_cycles %0d started by node %s (target at most %0d)",
             figure(up), initiator == 0 ? "A" : "B", WIDTH_CHANGE_LIMIT);
    tb_check(down != NEVER && down <= WIDTH_CHANGE_LIMIT,
             $sformatf("x4 to x1 took %0d cycles, target %0d", figure(down), WIDTH_CHANGE_LIMIT));
    tb_check(up != NEVER && up <= WIDTH_CHANGE_LIMIT,
             $sformatf("x1 to x4 took %0d cycles, target %0d", figure(up), WIDTH_CHANGE_LIMIT));
  endtask

  task automatic check_width_status(int node, width_e width, string what);
    logic [31:0] status;
    apb_read(node, REG_STATUS, status);
    tb_check(status[0] && status[2:1] == width,
             $sformatf("%s: node %0d STATUS %h, expected the link up at width %0d", what, node,
                       status, width));
  endtask

  // predictor and idle on both nodes; light traffic narrows the link, silence idles it and a
  // request wakes it, in rounds
  task automatic completer_power_idle();
    int unsigned rounds;
    int unsigned load_permille;
    longint unsigned limit;
    rounds = plusarg_int("rounds", 3);
    load_permille = plusarg_int("load_permille", 20);
    limit = plusarg_int("narrow_limit", 60000);
    set_pm(pm_ctrl(1, 1, 0, WIDTH_IDLE), pm_ctrl(1, 1, 0, WIDTH_IDLE));
    set_both(REG_PM_WINDOW, plusarg_int("pm_window", 256));
    for (int unsigned round = 0; round < rounds; round++) begin
      bit reached;
      longint unsigned start;
      int unsigned acks_start[2];
      int unsigned answered;
      acg_tb_txn wake[$];

      // light traffic until both sides sit at x1
      traffic_stop = 0;
      reached = 0;
      start = cycle;
      fork
        paced_traffic(0, load_permille, 50);
        begin
          while (!reached && cycle - start < limit) begin
            if (lanes_settled(4'b0001)) reached = 1;
            @(posedge clk);
          end
          if (reached) repeat (2000) @(posedge clk);
          traffic_stop = 1;
        end
      join
      tb_check(reached, $sformatf("round %0d: light traffic did not narrow the link to x1 in %0d cycles (lanes %b %b)",
                                  round, limit, lanes_of(0), lanes_of(1)));
      if (reached) $display("[%0d] round %0d: x1 under light traffic after %0d cycles", cycle,
                            round, cycle - start);
      if (lanes_settled(4'b0001)) begin
        check_width_status(0, WIDTH_X1, "light traffic");
        check_width_status(1, WIDTH_X1, "light traffic");
      end
      wait_idle(0, 40000);

      // silence idles both sides on their own
      wait_both_idle(plusarg_int("idle_limit", 40000), reached);
      tb_check(reached, $sformatf("round %0d: both sides not idle after the traffic (lanes %b %b)",
                                  round, lanes_of(0), lanes_of(1)));
      if (!reached) return;
      $display("[%0d] round %0d: both sides idle", cycle, round);
      check_width_status(0, WIDTH_IDLE, "idle");
      check_width_status(1, WIDTH_IDLE, "idle");

      // a burst of requests from node A wakes both sides
      acks_start[0] = g_node[0].u_pcs.acks.size();
      acks_start[1] = g_node[1].u_pcs.acks.size();
      for (int i = 0; i < 8; i++) begin
        acg_tb_txn txn;
        longint unsigned addr;
        addr = REMOTE_BASE[1] + 64'h3000 + 64'h100 * (8 * round + i);
        if (i % 2 == 0) txn = g_node[0].u_mgr.make_write(i, addr, 1, 7, BURST_INCR, 0);
        else txn = g_node[0].u_mgr.make_read(i, addr, 1, 7, BURST_INCR);
        wake.push_back(txn);
        issue(0, txn);
      end
      wait_idle(0, 40000);
      answered = 0;
      foreach (wake[i]) if (wake[i].t_done != NEVER) answered++;
      tb_check(answered == wake.size(), $sformatf("round %0d: %0d of %0d requests after idle answered",
                                                  round, answered, wake.size()));
      if (wake[0].t_done != NEVER)
        $display("FIGURE idle_wake_write_cycles round %0d %0d (AW accepted to B, both sides idle)",
                 round, wake[0].t_done - wake[0].t_accept);
      for (int n = 0; n < 2; n++) begin
        bit woke;
        woke = 0;
        if (n == 0) begin
          for (int i = acks_start[0]; i < g_node[0].u_pcs.acks.size(); i++)
            if (g_node[0].u_pcs.acks[i].to == 4'b0001) woke = 1;
        end else begin
          for (int i = acks_start[1]; i < g_node[1].u_pcs.acks.size(); i++)
            if (g_node[1].u_pcs.acks[i].to == 4'b0001) woke = 1;
        end
        tb_check(woke, $sformatf("round %0d: node %0d did not wake to 0001", round, n));
      end
    end
    $display("FIGURE pcs_cycles_idle node A %0d node B %0d", g_node[0].u_pcs.lane_cycles[0],
             g_node[1].u_pcs.lane_cycles[0]);
  endtask

  // one node reset alone in mid-traffic, and an access to it in the first cycle after
  task automatic completer_reset_alone(int node);
    int peer;
    int unsigned rises[2];
    int unsigned falls_peer;
    int unsigned slverr_start;
    acg_tb_txn first_read;
    acg_tb_txn first_write;
    logic [31:0] value;
    bit error;
    peer = 1 - node;
    link_knobs();
    watch_links();
    slverr_start = g_node[0].u_mgr.slverr_count;
    fork
      g_node[0].u_mgr.random_traffic(plusarg_int("traffic", 500));
      begin
        repeat (plusarg_int("reset_at", 3000)) @(posedge clk);
        while (outstanding_of(0) < 4) @(posedge clk);
        pause_poll(node);
        $display("[%0d] reset of node %s alone with %0d requests open at node A", cycle,
                 node == 0 ? "A" : "B", outstanding_of(0));
        if (node == 0) begin
          g_node[0].u_mgr.hold = 1;
          g_node[0].u_mgr.valid_gap_pct = 0;
        end
        // node A's open requests, and those it takes until the link is back, may fail
        fault_begin(node == 1 ? 0 : 1);
        g_node[0].u_chan.init_epochs = {};
        g_node[1].u_chan.init_epochs = {};
        // init flits of the first bring-up are not counted
        g_node[0].u_chan.init_dropped = 0;
        g_node[0].u_chan.init_duplicated = 0;
        g_node[1].u_chan.init_dropped = 0;
        g_node[1].u_chan.init_duplicated = 0;
        // the first init flits of the new session are dropped and the next ones duplicated,
        // so that both impairments meet the handshake whatever the random draws give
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
          hold_reset(node == 0, node == 1, 16);
          if (node == 0) begin
            // queued in reset so that AR and AW are presented in the first cycle after it
            repeat (4) @(posedge clk);
            g_node[0].u_mgr.reset_state();
            model.clear_windows(0);
            first_read = g_node[0].u_mgr.make_read(3, REMOTE_BASE[1], 0, 7, BURST_INCR);
            first_write = g_node[0].u_mgr.make_write(4, REMOTE_BASE[1], 0, 7, BURST_INCR, 0);
            g_node[0].u_mgr.issue_now(first_read);
            g_node[0].u_mgr.issue_now(first_write);
          end
        join
        // hold_reset returns on the releasing edge, so the setup phase is the first cycle
        $display("[%0d] reset released, first cycle after reset is %0d", cycle, cycle + 1);
        if (node == 0) begin
          fork
            begin
              @(posedge clk);
              tb_check(g_node[0].s_arvalid && g_node[0].s_awvalid,
                       "AR and AW not presented in the first cycle after reset");
            end
          join_none
        end
        apb_access(node, 1'b0, REG_ID, '0, value, error);
        tb_check(value == ID_VALUE && !error,
                 $sformatf("APB read of node %0d in the first cycle after reset: %h error %0d",
                           node, value, error));
        if (node == 0) begin
          wait_idle(0, 2000);
          tb_check(first_read.t_accept != NEVER && first_read.rresp.size() == 1,
                   "AR in the first cycle after reset got no response");
          tb_check(first_write.t_accept != NEVER && first_write.got_b,
                   "AW in the first cycle after reset got no response");
          g_node[0].u_mgr.valid_gap_pct = plusarg_int("axi_gap", 20);
        end
        program_node(node);
        resume_poll(node);
        wait_relink(rises[0], rises[1], 40000, "reset_alone");
        fault_end(node == 1 ? 0 : 1);
        if (node == 0) g_node[0].u_mgr.hold = 0;
      end
    join
    wait_idle(0, 60000);
    stop_watching();
    report_channels();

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
      epochs = into == 0 ? g_node[0].u_chan.init_epochs.size() :
          g_node[1].u_chan.init_epochs.size();
      $display("FIGURE reset_alone nonzero epochs in node %0d's init flits: %0d", 1 - into,
               epochs);
      tb_check(epochs == 1, $sformatf("reset_alone: node %0d sent init flits with %0d new epochs",
                                      1 - into, epochs));
      if (plusarg_int("init_drop", 0) != 0)
        tb_check((into == 0 ? g_node[0].u_chan.init_dropped * g_node[0].u_chan.init_duplicated :
                  g_node[1].u_chan.init_dropped * g_node[1].u_chan.init_duplicated) != 0,
                 $sformatf("reset_alone: no init flit dropped and duplicated into node %0d", into));
    end
    // requests open at node A when node B was reset complete with SLVERR
    if (node == 1) begin
      $display("FIGURE reset_alone node A requests answered SLVERR %0d",
               g_node[0].u_mgr.slverr_count - slverr_start);
      tb_check(g_node[0].u_mgr.slverr_count > slverr_start,
               "reset_alone: no request open at node A completed with SLVERR");
    end
    expect_irq(peer, (32'd1 << IRQ_PEER_RESET) | decerr_required(peer), "reset_alone");
  endtask

  // responses arrive at node B, which must drop and count them and return their credits
  task automatic completer_rsp_dropped();
    int unsigned count;
    longint unsigned start;
    logic [CREDIT_W-1:0] base_hdr;
    logic [CREDIT_W-1:0] base_data;
    logic [CREDIT_W-1:0] returned_hdr;
    logic [CREDIT_W-1:0] returned_data;
    logic [31:0] value;
    logic [31:0] status;
    bit error;
    count = plusarg_int("responses", 8);
    watch_links();
    apb_write(1, REG_IRQ_ENABLE, 32'h3FFF);
    apb_access(1, 1'b0, REG_RSP_DROPPED, '0, value, error);
    tb_check(!error && value == 0, $sformatf("RSP_DROPPED %h before the test, PSLVERR %0d", value,
                                             error));
    base_hdr = g_node[0].u_chan.raw_payload_credit[CR_RSP_HDR];
    base_data = g_node[0].u_chan.raw_payload_credit[CR_RSP_DATA];
    fork
      g_node[0].u_mgr.random_traffic(plusarg_int("traffic", 300));
      // single responses, and bursts that can put one in each beat of a flit
      for (int unsigned i = 0; i < count;) begin
        int unsigned burst;
        burst = (i % 3 == 2) ? 4 : 1;
        if (burst > count - i) burst = count - i;
        repeat (rand_range(100, 400)) @(posedge clk);
        for (int unsigned k = 0; k < burst; k++) queue_response(i + k);
        i += burst;
        start = cycle;
        while (g_node[1].u_chan.injected_count < i && cycle - start < 20000) @(posedge clk);
        if (g_node[1].u_chan.injected_count < i) begin
          tb_error($sformatf("responses up to %0d found no room in node A's flits", i));
          break;
        end
      end
    join
    wait_idle(0, 60000);

    // the returns come back on a payload flit of node B
    start = cycle;
    do begin
      @(posedge clk);
      returned_hdr = g_node[0].u_chan.raw_payload_credit[CR_RSP_HDR] - base_hdr;
      returned_data = g_node[0].u_chan.raw_payload_credit[CR_RSP_DATA] - base_data;
    end while ((returned_hdr != g_node[1].u_chan.injected_count ||
                returned_data != g_node[1].u_chan.injected_data) && cycle - start < 10000);
    $display("FIGURE rsp_dropped injected %0d (%0d with data, %0d in a beat with a request header), node B returned %0d header and %0d data credits on payload flits",
             g_node[1].u_chan.injected_count, g_node[1].u_chan.injected_data,
             g_node[1].u_chan.injected_beside_request, returned_hdr, returned_data);
    tb_check(g_node[1].u_chan.injected_beside_request != 0,
             "rsp_dropped: no response shared a beat with a request header");
    tb_check(g_node[1].u_chan.injected_count == count,
             $sformatf("rsp_dropped: %0d of %0d responses put into flits",
                       g_node[1].u_chan.injected_count, count));
    tb_check(returned_hdr == g_node[1].u_chan.injected_count,
             $sformatf("rsp_dropped: node B returned %0d response header credits for %0d responses",
                       returned_hdr, g_node[1].u_chan.injected_count));
    tb_check(returned_data == g_node[1].u_chan.injected_data,
             $sformatf("rsp_dropped: node B returned %0d response data credits for %0d data responses",
                       returned_data, g_node[1].u_chan.injected_data));
    tb_check(g_node[0].u_chan.credit_taken[CR_RSP_HDR] == credit_strip[1][CR_RSP_HDR] &&
                 g_node[0].u_chan.credit_taken[CR_RSP_DATA] == credit_strip[1][CR_RSP_DATA],
             "rsp_dropped: the returns were not all taken back out before node A");

    // counted, and the interrupt raised
    apb_access(1, 1'b0, REG_RSP_DROPPED, '0, value, error);
    $display("[%0d] node B RSP_DROPPED %0d, PSLVERR %0d", cycle, value, error);
    tb_check(!error && value == count,
             $sformatf("rsp_dropped: RSP_DROPPED %0d, PSLVERR %0d, expected %0d", value, error,
                       count));
    apb_access(1, 1'b0, REG_IRQ_STATUS, '0, status, error);
    $display("[%0d] node B IRQ_STATUS %h, o_irq %0d", cycle, status, g_node[1].irq);
    tb_check(!error && status[IRQ_RSP_DROPPED],
             $sformatf("rsp_dropped: node B IRQ_STATUS %h lacks RSP_DROPPED", status));
    tb_check((status & ((32'd1 << IRQ_MALFORMED) | (32'd1 << IRQ_LINK_DOWN))) == 0,
             $sformatf("rsp_dropped: node B IRQ_STATUS %h shows a link error", status));
    tb_check(g_node[1].irq == (status[IRQ_RSP_DROPPED] ? 1'b1 : 1'b0),
             $sformatf("rsp_dropped: o_irq %0d with IRQ_STATUS %h", g_node[1].irq, status));
    apb_write(1, REG_IRQ_STATUS, 32'd1 << IRQ_RSP_DROPPED);
    repeat (2) @(posedge clk);
    apb_access(1, 1'b0, REG_IRQ_STATUS, '0, status, error);
    tb_check(!status[IRQ_RSP_DROPPED] && !g_node[1].irq,
             $sformatf("rsp_dropped: IRQ_STATUS %h, o_irq %0d after the clear", status,
                       g_node[1].irq));

    // the counter clears on a write
    apb_write(1, REG_RSP_DROPPED, 32'h0);
    apb_access(1, 1'b0, REG_RSP_DROPPED, '0, value, error);
    tb_check(!error && value == 0, $sformatf("rsp_dropped: RSP_DROPPED %0d after its clear",
                                             value));

    stop_watching();
    tb_check(link_falls[0] == 0 && link_falls[1] == 0,
             $sformatf("rsp_dropped: the link went down (node A %0d, node B %0d times)",
                       link_falls[0], link_falls[1]));
    report_channels();
  endtask

  // a flit that breaks the slot rules reaches one node, which takes the link down
  task automatic completer_malformed();
    int into;
    int sender;
    int unsigned rises[2];
    int unsigned writes_held;
    longint unsigned start;
    bit hold;
    into = plusarg_int("malform_into", 1);
    sender = 1 - into;
    hold = plusarg_int("hold_wready", 0) != 0 && into == 1;
    writes_held = 0;
    set_both(REG_TAG_TIMEOUT, plusarg_int("tag_timeout", 0));
    watch_links();
    fork
      g_node[0].u_mgr.random_traffic(plusarg_int("traffic", 500));
      begin
        repeat (plusarg_int("malform_at", 2500)) @(posedge clk);
        if (hold) begin
          // node B's memory stops taking write data while old writes still hold granules
          g_node[1].u_mem.hold_wready = 1;
          start = cycle;
          while (g_node[0].u_mgr.open_writes() < 16 && cycle - start < 1500) @(posedge clk);
          writes_held = g_node[0].u_mgr.open_writes();
        end
        fault_begin(0);
        rises[0] = link_rises[0];
        rises[1] = link_rises[1];
        g_node[0].u_chan.init_epochs = {};
        g_node[1].u_chan.init_epochs = {};
        if (into == 0) begin
          g_node[0].u_chan.malform_after = 2;
          g_node[0].u_chan.malform_vc = plusarg_int("malform_vc", 2);
          g_node[0].u_chan.malform_opcode = plusarg_int("malform_opcode", 16);
          g_node[0].u_chan.malform_mode = plusarg_int("malform", 1);
        end else begin
          g_node[1].u_chan.malform_after = 2;
          g_node[1].u_chan.malform_vc = plusarg_int("malform_vc", 2);
          g_node[1].u_chan.malform_opcode = plusarg_int("malform_opcode", 16);
          g_node[1].u_chan.malform_mode = plusarg_int("malform", 1);
        end
        start = cycle;
        while ((into == 0 ? g_node[0].u_chan.malformed_count : g_node[1].u_chan.malformed_count)
               == 0 && cycle - start < 40000)
          @(posedge clk);
        if (cycle - start >= 40000) tb_error("malformed: no flit of the chosen kind was sent");
        else if (hold) begin
          fork
            begin
              repeat (plusarg_int("hold_after", 4000)) @(posedge clk);
              // node B must not advertise write granules that old writes still hold
              tb_check(link_rises[1] == rises[1] || writes_held < 16,
                       $sformatf("malformed: node B came up with WREADY held, %0d writes open",
                                 writes_held));
              g_node[1].u_mem.hold_wready = 0;
            end
            wait_relink(rises[0], rises[1], 40000, "malformed");
          join
        end else wait_relink(rises[0], rises[1], 40000, "malformed");
        fault_end(0);
      end
    join
    wait_idle(0, 60000);
    stop_watching();
    report_channels();
    $display("FIGURE malformed into node %s, link rises node A %0d node B %0d, writes open %0d",
             into == 0 ? "A" : "B", link_rises[0] - rises[0], link_rises[1] - rises[1],
             writes_held);
    check_error_log(into);
    tb_check(link_rises[0] - rises[0] == 1 && link_rises[1] - rises[1] == 1,
             $sformatf("malformed: link came up %0d times on node A and %0d on node B",
                       link_rises[0] - rises[0], link_rises[1] - rises[1]));
    expect_irq(into, (32'd1 << IRQ_MALFORMED) | (32'd1 << IRQ_LINK_DOWN) | decerr_required(into),
               "malformed receiver");
    expect_irq(sender, (32'd1 << IRQ_PEER_RESET) | decerr_required(sender), "malformed sender");
  endtask

  // node A's requests on the link with no response yet, a lower bound of its count toward B
  bit in_flight_watch;
  int unsigned in_flight_max;

  initial begin
    in_flight_watch = 0;
    in_flight_max = 0;
  end

  always @(posedge clk) begin
    if (in_flight_watch) begin
      int unsigned in_flight;
      in_flight = g_node[1].u_chan.request_headers - g_node[0].u_chan.response_headers;
      if (in_flight > in_flight_max) in_flight_max = in_flight;
    end
  end

  // node B's local memory stops for many timeout periods under node A's traffic; the
  // destination limits hold node A back, the timeouts answer, and the late responses end the
  // quarantine of their tags
  task automatic completer_memory_stall();
    int unsigned request_limit;
    int unsigned write_limit;
    int unsigned slverr_start;
    int unsigned responses_start;
    logic [31:0] limit_value;
    request_limit = plusarg_int("request_limit", 16);
    write_limit = plusarg_int("write_limit", 8);
    limit_value = {8'd0, 8'(write_limit), 6'd0, 10'(request_limit)};
    apb_write(0, REG_DST_LIMIT + 12'(4 * node_ids[1]), limit_value);
    apb_write(1, REG_HOLD_LIMIT + 12'(4 * node_ids[0]), limit_value);
    apb_write(0, REG_TAG_TIMEOUT, plusarg_int("tag_timeout", 4));
    slverr_start = g_node[0].u_mgr.slverr_count;
    in_flight_max = 0;
    in_flight_watch = 1;
    fork
      g_node[0].u_mgr.random_traffic(plusarg_int("traffic", 1500));
      begin
        repeat (plusarg_int("stall_at", 2000)) @(posedge clk);
        fault_window[0] = 1;
        g_node[0].u_mgr.mark_may_fail();
        g_node[1].u_mem.stall = 1;
        $display("[%0d] node B's memory stalls", cycle);
        repeat (plusarg_int("stall_cycles", 12000)) @(posedge clk);
        g_node[1].u_mem.stall = 0;
        responses_start = g_node[0].u_chan.response_headers;
        $display("[%0d] node B's memory resumes, %0d requests of node A answered SLVERR so far",
                 cycle, g_node[0].u_mgr.slverr_count - slverr_start);
        repeat (plusarg_int("recover", 4000)) @(posedge clk);
        fault_window[0] = 0;
      end
    join
    wait_idle(0, 60000);
    in_flight_watch = 0;
    $display("FIGURE memory_stall node A requests on the link without a response at most %0d, limit %0d",
             in_flight_max, request_limit);
    $display("FIGURE memory_stall requests answered SLVERR %0d, responses after the stall %0d, memory stalled %0d cycles",
             g_node[0].u_mgr.slverr_count - slverr_start,
             g_node[0].u_chan.response_headers - responses_start, g_node[1].u_mem.stall_cycles);
    tb_check(in_flight_max <= request_limit,
             $sformatf("memory_stall: %0d requests in flight to node B, limit %0d", in_flight_max,
                       request_limit));
    tb_check(g_node[0].u_mgr.slverr_count > slverr_start,
             "memory_stall: no request timed out while node B's memory stalled");
    expect_irq(0, (32'd1 << IRQ_TAG_TIMEOUT) | (32'd1 << IRQ_LATE_RESPONSE) | decerr_required(0),
               "memory_stall");
    apb_write(0, REG_TAG_TIMEOUT, 0);
  endtask

  // outbound registers of the completer read and write with no effect, and its init flits
  // advertise the grants as set
  task automatic completer_registers();
    logic [11:0] limit_reg;
    logic [11:0] window_reg;
    logic [31:0] value;
    logic [CREDIT_W-1:0] grants[NUM_CREDITS];
    limit_reg = REG_DST_LIMIT + 12'(4 * node_ids[0]);
    window_reg = REG_WINDOW + 12'h10 * 5;
    g_node[1].u_apb.read_expect(REG_TAG_TIMEOUT, 32'd0);
    g_node[1].u_apb.read_expect(limit_reg, 32'h0080_0100);
    apb_write(1, REG_TAG_TIMEOUT, 32'h0000_0001);
    apb_write(1, limit_reg, 32'h0000_0000);
    apb_write(1, window_reg + 12'h0, 32'h0010_0000);
    apb_write(1, window_reg + 12'h4, 32'h8000_0503);
    apb_write(1, window_reg + 12'h8, 32'hFFFF_F000);
    apb_write(1, window_reg + 12'hC, 32'h0000_000F);
    g_node[1].u_apb.read_expect(REG_TAG_TIMEOUT, 32'h0000_0001);
    g_node[1].u_apb.read_expect(limit_reg, 32'h0000_0000);
    g_node[1].u_apb.read_expect(window_reg + 12'h0, 32'h0010_0000);
    g_node[1].u_apb.read_expect(window_reg + 12'h4, 32'h8000_0503);
    g_node[1].u_apb.read_expect(window_reg + 12'h8, 32'hFFFF_F000);
    g_node[1].u_apb.read_expect(window_reg + 12'hC, 32'h0000_000F);

    // default grants, then chosen ones after both nodes start again
    for (int c = 0; c < NUM_CREDITS; c++) grants[c] = g_node[0].u_mon_rx.grant[c];
    $display("[%0d] node B grants %0d %0d %0d %0d", cycle, grants[0], grants[1], grants[2],
             grants[3]);
    tb_check(grants[0] == 512 && grants[1] == 128 && grants[2] == 512 && grants[3] == 256,
             $sformatf("node B advertised grants %0d %0d %0d %0d, reset values 512 128 512 256",
                       grants[0], grants[1], grants[2], grants[3]));
    g_node[0].u_mgr.random_traffic(plusarg_int("traffic", 300));
    wait_idle(0, 60000);
    hold_reset(1, 1, 16);
    g_node[0].u_mgr.reset_state();
    apb_write(1, REG_GRANT_REQ_HDR, 32'd40);
    apb_write(1, REG_GRANT_REQ_DATA, 32'd12);
    apb_write(1, REG_GRANT_REQ_DATA + 12'h4, 32'd48);
    apb_write(1, REG_GRANT_REQ_DATA + 12'h8, 32'd24);
    bring_up();
    for (int c = 0; c < NUM_CREDITS; c++) grants[c] = g_node[0].u_mon_rx.grant[c];
    $display("[%0d] node B grants %0d %0d %0d %0d", cycle, grants[0], grants[1], grants[2],
             grants[3]);
    tb_check(grants[0] == 40 && grants[1] == 12 && grants[2] == 48 && grants[3] == 24,
             $sformatf("node B advertised grants %0d %0d %0d %0d, set 40 12 48 24", grants[0],
                       grants[1], grants[2], grants[3]));
    foreach (g_node[0].credit_max[c]) g_node[0].credit_max[c] = 0;
    g_node[0].u_mgr.random_traffic(plusarg_int("traffic", 300));
    wait_idle(0, 60000);
    $display("FIGURE credits_in_use_max node A toward node B with the set grants req_hdr %0d req_data %0d",
             g_node[0].credit_max[0], g_node[0].credit_max[1]);
    tb_check(g_node[0].credit_max[0] <= 40 && g_node[0].credit_max[1] <= 12 &&
                 g_node[0].credit_max[0] != 0,
             "registers: node A's request pools against the set grants");
  endtask

  // requests from node A, all answered
  task automatic completer_burst(int unsigned count, longint unsigned offset, string what);
    acg_tb_txn txns[$];
    int unsigned answered;
    for (int unsigned i = 0; i < count; i++) begin
      acg_tb_txn txn;
      longint unsigned addr;
      addr = REMOTE_BASE[1] + offset + 64'h100 * i;
      if (i % 2 == 0) txn = g_node[0].u_mgr.make_write(i % 8, addr, 1, 7, BURST_INCR, 0);
      else txn = g_node[0].u_mgr.make_read(i % 8, addr, 1, 7, BURST_INCR);
      txns.push_back(txn);
      issue(0, txn);
    end
    wait_idle(0, 40000);
    answered = 0;
    foreach (txns[i]) if (txns[i].t_done != NEVER) answered++;
    tb_check(answered == count, $sformatf("%s: %0d of %0d requests answered", what, answered,
                                          count));
  endtask

  // both nodes idle, then node B is reset and must bring the link up again
  task automatic completer_idle_reset();
    bit reached;
    set_pm(pm_ctrl(1, 1, 0, WIDTH_IDLE), pm_ctrl(1, 1, 0, WIDTH_IDLE));
    set_both(REG_PM_WINDOW, plusarg_int("pm_window", 256));
    completer_burst(16, 64'h5000, "before idle");
    wait_both_idle(200000, reached);
    tb_check(reached, $sformatf("both sides not idle (lanes %b %b)", lanes_of(0), lanes_of(1)));
    if (!reached) return;
    $display("[%0d] both sides idle, node B is reset", cycle);
    hold_reset(0, 1, 16);
    program_node(1);
    fork
      wait_link_up(0, 40000);
      wait_link_up(1, 40000);
    join
    $display("[%0d] link up again at lanes %b %b", cycle, lanes_of(0), lanes_of(1));
    expect_irq(0, (32'd1 << IRQ_PEER_RESET) | decerr_required(0), "idle_reset");
    completer_burst(16, 64'h6000, "after the reset");
    g_node[0].u_mgr.random_traffic(plusarg_int("traffic", 100));
  endtask

  // node B starts x4 to x1, node A requests 0001, and node B is reset
  task automatic completer_width_peer_reset();
    longint unsigned start;
    longint unsigned took;
    bit reached;
    set_pm(pm_ctrl(0, 0, 0, WIDTH_X4), pm_ctrl(0, 0, 0, WIDTH_X4));
    completer_burst(16, 64'h5000, "before the change");
    apb_write(1, REG_PM_CTRL, pm_ctrl(0, 0, 1, WIDTH_X1));
    start = cycle;
    while (!(g_node[0].pcs_req && g_node[0].pcs_lane_mask == 4'b0001) && cycle - start < 20000)
      @(posedge clk);
    if (!g_node[0].pcs_req) begin
      tb_error("node A never requested 0001 after node B advertised x1");
      return;
    end
    tb_check(!g_node[1].pcs_req, "node B requested before it was reset");
    $display("[%0d] node A requested 0001, node B is reset", cycle);
    hold_reset(0, 1, 16);
    program_node(1);
    fork
      wait_link_up(0, 40000);
      wait_link_up(1, 40000);
    join
    wait_lanes(4'b0001, 20000, reached);
    tb_check(reached, $sformatf("lanes %b %b after the reset, expected the pending 0001",
                                lanes_of(0), lanes_of(1)));
    $display("[%0d] link up again at lanes %b %b", cycle, lanes_of(0), lanes_of(1));
    expect_irq(0, (32'd1 << IRQ_PEER_RESET) | decerr_required(0), "width_peer_reset");
    completer_burst(16, 64'h6000, "at x1 after the reset");
    width_change(1, WIDTH_X4, pm_ctrl(0, 0, 1, WIDTH_X4), 0, 20000, took);
    tb_check(took != NEVER, "return to x4 after the reset did not complete");
    g_node[0].u_mgr.random_traffic(plusarg_int("traffic", 100));
  endtask

  `ACG_TB_TEST(test_name == "smoke", {"traffic ", RANDOM_TRAFFIC_KNOBS},
               completer_smoke(); completer_test_end();)
  `ACG_TB_TEST(test_name inside {"random", "link_errors", "soak", "flood_short", "atomics_random"},
               {"traffic ", RANDOM_TRAFFIC_KNOBS},
               completer_random(); completer_test_end();)
  `ACG_TB_TEST(test_name == "latency", "",
               test_latency(); completer_test_end();)
  `ACG_TB_TEST(test_name == "bandwidth", "traffic warmup",
               test_bandwidth(); completer_test_end();)
  `ACG_TB_TEST(test_name inside {"width_change", "width_change_errors"}, "settle hold",
               completer_width_change(0); completer_test_end();)
  `ACG_TB_TEST(test_name == "width_change_b", "settle hold",
               completer_width_change(1); completer_test_end();)
  `ACG_TB_TEST(test_name == "power_idle", "rounds load_permille narrow_limit pm_window idle_limit",
               completer_power_idle(); completer_test_end();)
  `ACG_TB_TEST(test_name == "reset_alone_a", {"traffic reset_at ", RANDOM_TRAFFIC_KNOBS},
               completer_reset_alone(0); completer_test_end();)
  `ACG_TB_TEST(test_name inside {"reset_alone_b", "reset_b_init_loss"},
               {"traffic reset_at ", RANDOM_TRAFFIC_KNOBS},
               completer_reset_alone(1); completer_test_end();)
  `ACG_TB_TEST(test_name == "rsp_dropped", {"responses traffic ", RANDOM_TRAFFIC_KNOBS},
               completer_rsp_dropped(); completer_test_end();)
  `ACG_TB_TEST(test_name == "memory_stall",
               {"request_limit write_limit tag_timeout ",
                "traffic stall_at stall_cycles recover ", RANDOM_TRAFFIC_KNOBS},
               completer_memory_stall(); completer_test_end();)
  `ACG_TB_TEST(test_name == "registers", {"traffic ", RANDOM_TRAFFIC_KNOBS},
               completer_registers(); completer_test_end();)
  `ACG_TB_TEST(test_name == "idle_reset_b", {"pm_window traffic ", RANDOM_TRAFFIC_KNOBS},
               completer_idle_reset(); completer_test_end();)
  `ACG_TB_TEST(test_name == "width_peer_reset_b", {"traffic ", RANDOM_TRAFFIC_KNOBS},
               completer_width_peer_reset(); completer_test_end();)
  `ACG_TB_TEST(test_name inside {"malformed_b_kind", "malformed_b_header", "malformed_a_gap",
                                 "malformed_b_wready"},
               {"malform_into hold_wready tag_timeout traffic ",
                "malform_at malform_vc malform_opcode malform hold_after ", RANDOM_TRAFFIC_KNOBS},
               completer_malformed(); completer_test_end();)

  task automatic completer_test_end();
    if (test_name.substr(0, 4) == "width" || test_name == "power_idle" ||
        test_name == "idle_reset_b") begin
      tb_check(pcs_violations() == 0, $sformatf("%0d PCS protocol violations", pcs_violations()));
      $display("FIGURE pcs_stopped_cycles node A %0d node B %0d", g_node[0].u_pcs.stopped_cycles,
               g_node[1].u_pcs.stopped_cycles);
    end
    $display("FIGURE completer_headers node A requests %0d, node B responses %0d",
             g_node[0].u_mon_tx.headers[VC_REQ], g_node[1].u_mon_tx.headers[VC_RSP]);

    // a window miss at node A raises DECERR there, and a lost or damaged flit may draw a nak
    wait_idle(0, 60000);
    if (cover_hits.exists("window_miss") && cover_hits["window_miss"] != 0)
      irq_allowed[0] |= 32'd1 << IRQ_DECERR;
    if (!decerr_verified && cover_hits.exists("window_miss") && cover_hits["window_miss"] != 0)
    begin
      logic [31:0] status;
      bit error;
      apb_access(0, 1'b0, REG_IRQ_STATUS, '0, status, error);
      tb_check(!error && status[IRQ_DECERR],
               $sformatf("node A IRQ_STATUS %h lacks DECERR after %0d window misses", status,
                         cover_hits["window_miss"]));
      apb_write(0, REG_IRQ_STATUS, 32'd1 << IRQ_DECERR);
    end
    if (g_node[0].u_chan.flits_dropped + g_node[0].u_chan.flits_flipped +
        g_node[0].u_chan.flits_fec + g_node[0].u_chan.flits_truncated +
        g_node[1].u_mon_tx.flits_cut + tap_hits[0] != 0)
      irq_allowed[0] |= 32'd1 << IRQ_NAK;
    if (g_node[1].u_chan.flits_dropped + g_node[1].u_chan.flits_flipped +
        g_node[1].u_chan.flits_fec + g_node[1].u_chan.flits_truncated +
        g_node[0].u_mon_tx.flits_cut + tap_hits[1] != 0)
      irq_allowed[1] |= 32'd1 << IRQ_NAK;
    tb_check(g_node[0].u_mon_tx.headers[VC_REQ] != 0 && g_node[1].u_mon_tx.headers[VC_RSP] != 0,
             "no request reached node B or no response came back");
  endtask
