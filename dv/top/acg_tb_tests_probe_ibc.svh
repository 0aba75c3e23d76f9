`ifndef ACG_TB_COMPLETER_B
  localparam longint unsigned PROBE_IBC_OFFSET = 64'h80_0000;
  localparam longint unsigned PROBE_IBC_HAZARD_OFFSET = 64'h81_0000;
  localparam longint unsigned PROBE_IBC_DECOY_OFFSET = 64'h82_0000;
  localparam longint unsigned PROBE_IBC_RETRY_OFFSET = 64'h83_0000;
  localparam longint unsigned PROBE_IBC_SPAN = 64'hFFFF;
  localparam int unsigned PROBE_IBC_REQUESTS = 8;
  localparam int unsigned PROBE_IBC_SETTLE = 1500;
  // the specification gives no issue latency; a request free to go must reach local memory
  // within this many cycles
  localparam int unsigned PROBE_IBC_ISSUE_WAIT = 300;
  localparam int unsigned PROBE_IBC_HAZARD_ROUNDS = 32;
  localparam int unsigned PROBE_IBC_VARIANTS = 8;
  localparam int unsigned PROBE_IBC_SECOND_HOLD = 200;
  localparam int PROBE_IBC_LIMIT_OFFSETS[11] = '{-6, -3, -1, 0, 1, 2, 3, 4, 6, 10, 300};

  typedef struct {
    bit read;
    int unsigned id;
    longint unsigned block;
  } probe_ibc_open_t;

  probe_ibc_open_t probe_ibc_open[$];

  function automatic int unsigned probe_ibc_write_id();
    return MID_WRITE_BASE + node_ids[0];
  endfunction

  // reads and node A's writes taken by node B's memory since local_start
  function automatic int unsigned probe_ibc_issued();
    int unsigned count;
    count = 0;
    foreach (local_events[i])
      if ((local_events[i].kind == LOCAL_AR && local_events[i].id <= LOCAL_READ_LAST) ||
          (local_events[i].kind == LOCAL_AW && local_events[i].id == probe_ibc_write_id()))
        count++;
    return count;
  endfunction

  // reads and writes open at node B's memory, oldest first
  function automatic void probe_ibc_find_open();
    probe_ibc_open = {};
    foreach (local_events[i]) begin
      probe_ibc_open_t entry;
      entry.read = local_events[i].kind == LOCAL_AR || local_events[i].kind == LOCAL_R_LAST;
      entry.id = local_events[i].id;
      entry.block = local_events[i].block;
      if (entry.read ? entry.id > LOCAL_READ_LAST : entry.id != probe_ibc_write_id()) continue;
      if (local_events[i].kind == LOCAL_AR || local_events[i].kind == LOCAL_AW) begin
        probe_ibc_open.push_back(entry);
      end else begin
        foreach (probe_ibc_open[k])
          if (probe_ibc_open[k].read == entry.read && probe_ibc_open[k].id == entry.id) begin
            probe_ibc_open.delete(k);
            break;
          end
      end
    end
  endfunction

  // a held read has an ARID of its own; held write responses of one AWID leave in order
  task automatic probe_ibc_release(probe_ibc_open_t entry, string what);
    longint unsigned start;
    bit released;
    start = cycle;
    released = 0;
    while (!released && cycle - start < LOCAL_WAIT) begin
      if (entry.read) begin
        if (g_node[1].u_mem.read_jobs[entry.id].size() != 0) begin
          g_node[1].u_mem.read_jobs[entry.id][0].in_hold = 0;
          released = 1;
        end
      end else begin
        foreach (g_node[1].u_mem.b_in_hold[entry.id][k])
          if (!released && g_node[1].u_mem.b_in_hold[entry.id][k]) begin
            g_node[1].u_mem.b_in_hold[entry.id][k] = 0;
            released = 1;
          end
      end
      if (!released) @(posedge clk);
    end
    tb_check(released, $sformatf("%s: nothing held at node B's memory to release", what));
  endtask

  // the oldest request open at node B's memory is answered and its response reaches node A
  task automatic probe_ibc_release_oldest(string what);
    int unsigned completed;
    longint unsigned start;
    probe_ibc_find_open();
    if (probe_ibc_open.size() == 0) begin
      tb_error($sformatf("%s: no request open at node B's memory", what));
      return;
    end
    completed = g_node[0].u_mgr.completed_count;
    probe_ibc_release(probe_ibc_open[0], what);
    start = cycle;
    while (g_node[0].u_mgr.completed_count == completed && cycle - start < LOCAL_WAIT)
      @(posedge clk);
    tb_check(g_node[0].u_mgr.completed_count != completed,
             $sformatf("%s: the released request was not answered", what));
  endtask

  // until nothing is open at node B's memory and nothing more arrives there
  task automatic probe_ibc_release_all(string what);
    for (int i = 0; i < 16; i++) begin
      longint unsigned start;
      start = cycle;
      probe_ibc_find_open();
      while (probe_ibc_open.size() == 0 && outstanding_of(0) != 0 &&
             cycle - start < PROBE_IBC_ISSUE_WAIT) begin
        @(posedge clk);
        probe_ibc_find_open();
      end
      if (probe_ibc_open.size() == 0) break;
      probe_ibc_release_oldest(what);
    end
  endtask

  // the issue count reaches its value and stays there
  task automatic probe_ibc_expect_issued(int unsigned expected, string what);
    longint unsigned start;
    start = cycle;
    while (probe_ibc_issued() < expected && cycle - start < PROBE_IBC_ISSUE_WAIT) @(posedge clk);
    quiet(PROBE_IBC_ISSUE_WAIT);
    $display("[%0d] %s: %0d requests issued to node B's memory", cycle, what, probe_ibc_issued());
    tb_check(probe_ibc_issued() == expected,
             $sformatf("%s: %0d requests issued to node B's memory, expected %0d", what,
                       probe_ibc_issued(), expected));
  endtask

  task automatic probe_ibc_admit_write(logic [31:0] limit);
    apb_write(1, REG_ADMIT_LIMIT + 12'(4 * node_ids[0]), limit);
  endtask

  // ADMIT_LIMIT of node A's source moved from and to 0 and below the count in flight while
  // node B's memory holds every request
  task automatic test_probe_ibc_admit();
    longint unsigned base;
    longint unsigned sent;
    longint unsigned atomic_at;
    int unsigned issued;
    int unsigned fails_before;
    acg_tb_txn txn;
    acg_tb_txn atomic;
    knobs_set_by_test(test_label, "mem_valid excl excl_fail");
    base = REMOTE_BASE[1] + PROBE_IBC_OFFSET;
    g_node[1].u_mem.valid_pct = 100;
    g_node[1].u_mem.hold_low = base;
    g_node[1].u_mem.hold_high = base + PROBE_IBC_SPAN;
    g_node[1].u_mem.hold_range = 1;
    local_start();
    hdr_events = {};
    record_headers = 1;

    // stopped source
    probe_ibc_admit_write(0);
    sent = cycle;
    for (int unsigned i = 0; i < PROBE_IBC_REQUESTS; i++) begin
      if (i % 2 == 0) single_write(0, i, base + 64'h100 * i, 0, txn);
      else single_read(0, i, base + 64'h100 * i, 0, txn);
    end
    wait_requests_at_b(base, base + PROBE_IBC_SPAN, sent, PROBE_IBC_REQUESTS, "admit 0");
    quiet(PROBE_IBC_SETTLE);
    probe_ibc_expect_issued(0, "admit 0");

    // from 0 to 3
    probe_ibc_admit_write(3);
    probe_ibc_expect_issued(3, "admit 0 to 3");

    // lowered to 1 with three in flight
    probe_ibc_admit_write(1);
    for (int i = 0; i < 3; i++) begin
      probe_ibc_release_oldest("admit 3 to 1");
      probe_ibc_expect_issued(i < 2 ? 3 : 4,
                              $sformatf("admit 3 to 1, %0d answered", i + 1));
    end

    // raised to 4 with one in flight and four waiting
    probe_ibc_admit_write(4);
    probe_ibc_expect_issued(7, "admit 1 to 4");

    // to 0 with four in flight
    probe_ibc_admit_write(0);
    probe_ibc_release_all("admit 4 to 0");
    probe_ibc_expect_issued(7, "admit 4 to 0, all answered");

    // the last waiting request goes at once
    probe_ibc_admit_write(2);
    probe_ibc_expect_issued(8, "admit 0 to 2");
    probe_ibc_release_all("admit 0 to 2");
    wait_idle(0, 20000);

    // an atomic at a limit of 1 whose exclusive writes fail three times (within the reset
    // ATOMIC_RETRY_LIMIT of 4) holds the source until its response, so two reads that arrive
    // meanwhile wait for it
    probe_ibc_admit_write(1);
    atomic_at = REMOTE_BASE[1] + PROBE_IBC_OFFSET + 64'h2_0000 + 8 * ($urandom % 32);
    fails_before = g_node[1].u_mem.exclusive_fails;
    g_node[1].u_mem.exclusive_fail_pct = 100;
    atomic = g_node[0].u_mgr.make_atomic(20, atomic_at, 3, ATOP_LOAD_ADD, 128'h5, '0);
    issue(0, atomic);
    local_wait(LOCAL_AR, atomic_at >> BLOCK_OFS_W, MID_ATOMIC_BASE, LOCAL_ATOMIC_LAST, 0,
               "admit 1 with an atomic", sent);
    sent = cycle;
    issued = probe_ibc_issued();
    for (int unsigned i = 0; i < 2; i++)
      single_read(0, 12 + i, base + 64'hF000 + 64'h100 * i, 0, txn);
    for (int i = 0; i < 20000 && !(atomic.got_b && atomic.rdata.size() != 0); i++) begin
      @(negedge clk);
      if (g_node[1].u_mem.exclusive_fails - fails_before >= 3)
        g_node[1].u_mem.exclusive_fail_pct = 0;
    end
    g_node[1].u_mem.exclusive_fail_pct = 0;
    probe_ibc_expect_issued(issued + 1, "admit 1 after the atomic");
    begin
      longint unsigned last_b;
      longint unsigned first_ar;
      longint unsigned arrived;
      int unsigned attempts;
      last_b = 0;
      attempts = 0;
      foreach (local_events[i])
        if (local_events[i].kind == LOCAL_B && local_events[i].block == atomic_at >> BLOCK_OFS_W &&
            local_events[i].id >= MID_ATOMIC_BASE && local_events[i].id <= LOCAL_ATOMIC_LAST) begin
          last_b = local_events[i].cycle;
          attempts++;
        end
      first_ar = NEVER;
      foreach (local_events[i])
        if (local_events[i].kind == LOCAL_AR && local_events[i].id <= LOCAL_READ_LAST &&
            local_events[i].cycle > sent && local_events[i].cycle < first_ar)
          first_ar = local_events[i].cycle;
      arrived = 0;
      foreach (hdr_events[k])
        if (hdr_events[k].monitor == 3 && hdr_events[k].opcode == SPEC_OP_READ &&
            hdr_events[k].cycle > sent)
          arrived = hdr_events[k].cycle;
      $display("[%0d] admit 1 with an atomic: %0d attempts, reads at node B by %0d, last B %0d, first read issued %0d",
               cycle, attempts, arrived, last_b, first_ar);
      tb_check(atomic.got_b && atomic.bresp == RESP_OKAY && attempts == 4,
               $sformatf("admit 1 with an atomic: BRESP %0d after %0d attempts, expected OKAY after 4",
                         atomic.bresp, attempts));
      tb_check(arrived != 0 && arrived < last_b,
               "admit 1 with an atomic: the reads did not arrive while the atomic was open");
      tb_check(first_ar != NEVER && first_ar > last_b,
               $sformatf("admit 1 with an atomic: a read issued at %0d, the atomic's last B at %0d",
                         first_ar, last_b));
    end
    probe_ibc_release_all("admit 1 after the atomic");
    wait_idle(0, 20000);

    // A limit of 2 with two reads held and one waiting. One read is let go and the limit set to
    // 0 at an offset from the release. A write that applies before the read is answered lets
    // nothing through. One that comes later may find the waiting read picked under the old
    // limit, which the specification allows, and at 300 cycles it must have been.
    for (int round = 0; round < $size(PROBE_IBC_LIMIT_OFFSETS); round++) begin
      int offset;
      longint unsigned written;
      longint unsigned answered;
      int unsigned issued_before;
      int unsigned extra;
      string what;
      offset = PROBE_IBC_LIMIT_OFFSETS[round];
      what = $sformatf("admit 2 to 0 at %0d cycles from a release", offset);
      probe_ibc_admit_write(0);
      sent = cycle;
      for (int unsigned i = 0; i < 3; i++)
        single_read(0, 8 + i, base + 64'h1000 * (round + 1) + 64'h100 * i, 0, txn);
      wait_requests_at_b(base, base + PROBE_IBC_SPAN, sent, 3, what);
      issued_before = probe_ibc_issued();
      probe_ibc_admit_write(2);
      probe_ibc_expect_issued(issued_before + 2, what);
      probe_ibc_find_open();
      if (probe_ibc_open.size() == 0) continue;
      issued_before = probe_ibc_issued();
      if (offset < 0) begin
        probe_ibc_admit_write(0);
        written = cycle;
        quiet(-offset);
        probe_ibc_release(probe_ibc_open[0], what);
      end else begin
        probe_ibc_release(probe_ibc_open[0], what);
        quiet(offset);
        probe_ibc_admit_write(0);
        written = cycle;
      end
      quiet(PROBE_IBC_ISSUE_WAIT);
      answered = local_first(LOCAL_R_LAST, probe_ibc_open[0].block, probe_ibc_open[0].id,
                             probe_ibc_open[0].id, sent);
      extra = probe_ibc_issued() - issued_before;
      $display("[%0d] %s: limit written at %0d, read answered at %0d, %0d more issued", cycle,
               what, written, answered, extra);
      tb_check(answered != NEVER, $sformatf("%s: the released read was not answered", what));
      tb_check(extra <= 1, $sformatf("%s: %0d requests issued, one was waiting", what, extra));
      if (written + 3 <= answered)
        tb_check(extra == 0, $sformatf("%s: a request issued after the limit of 0 applied",
                                       what));
      if (answered != NEVER && written >= answered + PROBE_IBC_ISSUE_WAIT)
        tb_check(extra == 1, $sformatf("%s: the waiting read was not issued under the limit of 2",
                                       what));
      probe_ibc_admit_write(ADMIT_LIMIT_RESET);
      probe_ibc_release_all(what);
      wait_idle(0, 20000);
    end

    // eight held reads let go together, so their R beats interleave across IDs; their responses
    // leave node B in the order of their last R beats
    begin
      longint unsigned blocks[$];
      longint unsigned completion[$];
      longint unsigned responses[$];
      bit in_order;
      probe_ibc_admit_write(ADMIT_LIMIT_RESET);
      sent = cycle;
      issued = probe_ibc_issued();
      for (int unsigned i = 0; i < 8; i++) begin
        single_read(0, 16 + i, base + 64'hC000 + 64'h100 * i, 0, txn);
        blocks.push_back((base + 64'hC000 + 64'h100 * i) >> BLOCK_OFS_W);
      end
      probe_ibc_expect_issued(issued + 8, "reads let go together");
      for (int id = 0; id <= LOCAL_READ_LAST; id++)
        foreach (g_node[1].u_mem.read_jobs[id][k]) g_node[1].u_mem.read_jobs[id][k].in_hold = 0;
      wait_idle(0, 20000);
      foreach (local_events[i])
        if (local_events[i].kind == LOCAL_R_LAST && local_events[i].cycle > sent &&
            local_events[i].block >= blocks[0] && local_events[i].block <= blocks[7])
          completion.push_back(local_events[i].block);
      foreach (hdr_events[k])
        if (hdr_events[k].monitor == 1 && hdr_events[k].opcode == SPEC_OP_READ_RESP &&
            hdr_events[k].cycle > sent && (64'(hdr_events[k].addr) >> BLOCK_OFS_W) >= blocks[0] &&
            (64'(hdr_events[k].addr) >> BLOCK_OFS_W) <= blocks[7])
          responses.push_back(64'(hdr_events[k].addr) >> BLOCK_OFS_W);
      in_order = completion.size() == 8 && responses.size() == 8;
      foreach (completion[i]) if (in_order && responses[i] != completion[i]) in_order = 0;
      $display("[%0d] reads let go together: last R beats in block order %p, responses %p", cycle,
               completion, responses);
      tb_check(in_order,
               "reads let go together: responses not in the order of their last R beats");
    end
    record_headers = 0;
    g_node[1].u_mem.hold_range = 0;
    local_watch = 0;
  endtask

  // first handshake of a kind on a block, by an ID range, counted from a cycle
  function automatic longint unsigned probe_ibc_nth(local_kind_e kind, longint unsigned block,
                                                    int unsigned id_low, int unsigned id_high,
                                                    int unsigned nth);
    int unsigned seen;
    seen = 0;
    foreach (local_events[i])
      if (local_events[i].kind == kind && local_events[i].block == block &&
          local_events[i].id >= id_low && local_events[i].id <= id_high) begin
        if (seen == nth) return local_events[i].cycle;
        seen++;
      end
    return NEVER;
  endfunction

  function automatic longint unsigned probe_ibc_arrival(longint unsigned block,
                                                        logic [3:0] opcode,
                                                        longint unsigned after);
    foreach (hdr_events[k])
      if (hdr_events[k].monitor == 3 && hdr_events[k].opcode == opcode &&
          hdr_events[k].cycle > after && (64'(hdr_events[k].addr) >> BLOCK_OFS_W) == block)
        return hdr_events[k].cycle;
    return NEVER;
  endfunction

  function automatic logic [63:0] probe_ibc_peek(longint unsigned addr);
    logic [63:0] value;
    for (int i = 0; i < 8; i++) value[i*8+:8] = memories[1].peek(addr + i);
    return value;
  endfunction

  // the held write responses and exclusive reads of one block at node B's memory
  task automatic probe_ibc_wait_b_held(int unsigned id, int unsigned count, string what);
    longint unsigned start;
    start = cycle;
    while (g_node[1].u_mem.b_in_hold[id].size() < count && cycle - start < LOCAL_WAIT)
      @(posedge clk);
    tb_check(g_node[1].u_mem.b_in_hold[id].size() >= count,
             $sformatf("%s: %0d of %0d write responses held at node B's memory", what,
                       g_node[1].u_mem.b_in_hold[id].size(), count));
  endtask

  task automatic probe_ibc_release_exclusive_reads(longint unsigned block);
    for (int id = MID_ATOMIC_BASE; id <= LOCAL_ATOMIC_LAST; id++)
      foreach (g_node[1].u_mem.read_jobs[id][k])
        if ((g_node[1].u_mem.read_jobs[id][k].in_hold) &&
            local_read_blocks[id] == block)
          g_node[1].u_mem.read_jobs[id][k].in_hold = 0;
  endtask

  // held write responses of atomics to a block
  task automatic probe_ibc_release_atomic_writes(longint unsigned block);
    for (int id = MID_ATOMIC_BASE; id <= LOCAL_ATOMIC_LAST; id++)
      foreach (g_node[1].u_mem.b_in_hold[id][k])
        if (g_node[1].u_mem.b_in_hold[id][k] && k < local_write_blocks[id].size() &&
            local_write_blocks[id][k] == block)
          g_node[1].u_mem.b_in_hold[id][k] = 0;
  endtask

  // A write or atomic of node A is held at its B at node B's memory while a later request of
  // node A to the same block arrives, and the B is given 0 to 11 cycles after the later
  // header reaches node B. Meanwhile a request on another AXI ID to another block completes,
  // so write responses come back out of order across IDs.
  task automatic test_probe_ibc_hazard();
    int unsigned write_id;
    knobs_set_by_test(test_label, "mem_valid excl excl_fail");
    write_id = probe_ibc_write_id();
    g_node[1].u_mem.valid_pct = 100;
    local_start();
    hdr_events = {};
    record_headers = 1;
    for (int unsigned round = 0; round < PROBE_IBC_HAZARD_ROUNDS; round++) begin
      int unsigned variant;
      int unsigned offset;
      int unsigned first_id;
      longint unsigned addr;
      longint unsigned block;
      longint unsigned operand_at;
      longint unsigned sent;
      longint unsigned arrived;
      longint unsigned first_b;
      longint unsigned second_at;
      logic [63:0] old;
      logic [63:0] operand;
      logic [63:0] result;
      logic [3:0] second_opcode;
      acg_tb_txn first;
      acg_tb_txn extra;
      acg_tb_txn decoy;
      acg_tb_txn second;
      probe_ibc_open_t held;
      bit retried;
      int unsigned fails_before;
      int unsigned attempts;
      string first_name;
      string second_name;
      string what;
      variant = round % PROBE_IBC_VARIANTS;
      offset = (round / PROBE_IBC_VARIANTS) * 2 + round % 2;
      retried = variant >= 6;
      addr = REMOTE_BASE[1] + PROBE_IBC_HAZARD_OFFSET + 64'h100 * round;
      block = addr >> BLOCK_OFS_W;
      operand_at = addr + 8 * ($urandom % 32);
      operand = {$urandom, $urandom};
      old = probe_ibc_peek(operand_at);
      g_node[1].u_mem.hold_low = addr;
      g_node[1].u_mem.hold_high = addr + 64'hFF;
      g_node[1].u_mem.hold_range = 1;
      extra = null;

      // first request, its B held
      if (variant inside {0, 1, 4}) begin
        first = g_node[0].u_mgr.make_write(1, addr, 1, 7, BURST_INCR, 0);
        issue(0, first);
        if (variant == 4) begin
          extra = g_node[0].u_mgr.make_write(1, addr, 1, 7, BURST_INCR, 0);
          issue(0, extra);
        end
        first_id = write_id;
        probe_ibc_wait_b_held(write_id, 1, "hazard first write");
        // a write may also wait for the earlier one, which the specification does not forbid
        for (int i = 0; i < PROBE_IBC_ISSUE_WAIT && variant == 4 &&
             g_node[1].u_mem.b_in_hold[write_id].size() < 2; i++)
          @(posedge clk);
        decoy = g_node[0].u_mgr.make_atomic(41, REMOTE_BASE[1] + PROBE_IBC_DECOY_OFFSET +
                                            64'h100 * round, 3, ATOP_LOAD_ADD, 128'h3, '0);
      end else begin
        first = g_node[0].u_mgr.make_atomic(40, operand_at, 3, ATOP_LOAD_ADD, 128'(operand),
                                            '0);
        fails_before = g_node[1].u_mem.exclusive_fails;
        if (retried) g_node[1].u_mem.exclusive_fail_pct = 100;
        issue(0, first);

        // the exclusive read is held with the block and let go, and only its write's B is held
        first_id = 0;
        for (int i = 0; i < LOCAL_WAIT; i++) begin
          probe_ibc_release_exclusive_reads(block);
          if (g_node[1].u_mem.exclusive_fails != fails_before)
            g_node[1].u_mem.exclusive_fail_pct = 0;
          foreach (local_events[k])
            if (local_events[k].kind == LOCAL_AW && local_events[k].block == block)
              first_id = local_events[k].id;
          if (first_id != 0 && g_node[1].u_mem.b_in_hold[first_id].size() != 0) break;
          @(posedge clk);
        end
        probe_ibc_wait_b_held(first_id, 1, "hazard first atomic");
        decoy = g_node[0].u_mgr.make_write(2, REMOTE_BASE[1] + PROBE_IBC_DECOY_OFFSET +
                                           64'h100 * round, 1, 7, BURST_INCR, 0);
      end

      // a request on another ID completes while the first waits for its B
      issue(0, decoy);
      probe_ibc_wait_held_only(extra == null ? 1 : 2);

      // the later request
      case (variant)
        0, 2, 4, 6: begin
          second = g_node[0].u_mgr.make_read(3, addr, 1, 7, BURST_INCR);
          second_opcode = SPEC_OP_READ;
        end
        3, 7: begin
          second = g_node[0].u_mgr.make_write(1, addr, 1, 7, BURST_INCR, 0);
          second_opcode = SPEC_OP_WRITE;
        end
        default: begin
          second = g_node[0].u_mgr.make_atomic(42, operand_at, 3, ATOP_LOAD_ADD,
                                               128'(operand), '0);
          second_opcode = 4'h3;
        end
      endcase
      first_name = "atomic";
      if (variant inside {0, 1}) first_name = "write";
      if (variant == 4) first_name = "two writes";
      if (retried) first_name = "retried atomic";
      second_name = "atomic";
      if (second.kind == TXN_READ) second_name = "read";
      if (second.kind == TXN_WRITE) second_name = "write";
      what = $sformatf("hazard round %0d (%s then %s, B %0d cycles after arrival)", round,
                       first_name, second_name, offset);
      sent = cycle;
      issue(0, second);
      arrived = NEVER;
      for (int i = 0; i < LOCAL_WAIT && arrived == NEVER; i++) begin
        @(posedge clk);
        arrived = probe_ibc_arrival(block, second_opcode, sent);
      end
      tb_check(arrived != NEVER, $sformatf("%s: the later request never reached node B", what));
      quiet(offset);
      held.read = 0;
      held.id = first_id;
      held.block = block;
      probe_ibc_release(held, what);
      if (variant == 4) begin
        // the second write is still open, so the read must go on waiting
        quiet(PROBE_IBC_SECOND_HOLD);
        probe_ibc_release(held, what);
      end

      // the later request's access at node B's memory
      second_at = NEVER;
      for (int i = 0; i < LOCAL_WAIT && second_at == NEVER; i++) begin
        @(posedge clk);
        probe_ibc_release_exclusive_reads(block);
        // the retry's own write answers at once
        if (retried) probe_ibc_release_atomic_writes(block);
        case (variant)
          0, 2, 4, 6: second_at = probe_ibc_nth(LOCAL_AR, block, 0, LOCAL_READ_LAST, 0);
          3, 7: second_at = probe_ibc_nth(LOCAL_AW, block, write_id, write_id, 0);
          1: second_at = probe_ibc_nth(LOCAL_AR, block, MID_ATOMIC_BASE, LOCAL_ATOMIC_LAST, 0);
          default:
          second_at = probe_ibc_nth(LOCAL_AR, block, MID_ATOMIC_BASE, LOCAL_ATOMIC_LAST, 1);
        endcase
      end
      g_node[1].u_mem.hold_range = 0;
      wait_idle(0, 20000);
      first_b = probe_ibc_nth(LOCAL_B, block, first_id, first_id, variant == 4 ? 1 : 0);
      if (retried) begin
        // the B of the retry's write, the last one of the atomic
        attempts = 0;
        foreach (local_events[i])
          if (local_events[i].kind == LOCAL_B && local_events[i].block == block &&
              local_events[i].id >= MID_ATOMIC_BASE && local_events[i].id <= LOCAL_ATOMIC_LAST) begin
            first_b = local_events[i].cycle;
            attempts++;
          end
        tb_check(attempts == 2, $sformatf("%s: %0d exclusive writes, expected a failed one and its retry",
                                          what, attempts));
      end
      $display("[%0d] %s: header at node B %0d, earlier B %0d, later access %0d", cycle, what,
               arrived, first_b, second_at);
      tb_check(first_b != NEVER && second_at != NEVER && second_at > first_b,
               $sformatf("%s: later access at %0d, B of the earlier %s at %0d", what, second_at,
                         first_name, first_b));

      // the later request sees the earlier one
      tb_check(first.got_b && first.bresp == RESP_OKAY && second.t_done != NEVER,
               $sformatf("%s: not answered OKAY", what));
      case (variant)
        0, 4: begin
          acg_tb_txn last;
          last = (variant == 4) ? extra : first;
          for (int beat = 0; beat < 2; beat++)
            tb_check(second.rdata.size() == 2 && second.rdata[beat] == last.wdata[beat],
                     $sformatf("%s: read beat %0d is not the last earlier write", what, beat));
        end
        1: begin
          old = first.wdata[(operand_at % 256) / 128][(operand_at % 128)*8+:64];
          result = 64'(atomic_result(ATOP_LOAD_ADD, 8, 128'(old), 128'(operand), '0));
          tb_check(second.rdata.size() == 1 && second.rdata[0][(operand_at % 128)*8+:64] == old,
                   $sformatf("%s: atomic did not see the earlier write %h", what, old));
          tb_check(probe_ibc_peek(operand_at) == result,
                   $sformatf("%s: memory %h, expected %h", what, probe_ibc_peek(operand_at),
                             result));
        end
        2, 6: begin
          result = 64'(atomic_result(ATOP_LOAD_ADD, 8, 128'(old), 128'(operand), '0));
          tb_check(second.rdata.size() == 2 &&
                   second.rdata[(operand_at % 256) / 128][(operand_at % 128)*8+:64] == result,
                   $sformatf("%s: read does not return the atomic's result %h", what, result));
        end
        3, 7: for (int i = 0; i < 256; i++)
          tb_check(memories[1].peek(addr + i) == second.wdata[i/128][(i%128)*8+:8],
                   $sformatf("%s: byte %0d of the block is not the later write's", what, i));
        default: begin
          result = 64'(atomic_result(ATOP_LOAD_ADD, 8, 128'(old), 128'(operand), '0));
          tb_check(second.rdata.size() == 1 &&
                   second.rdata[0][(operand_at % 128)*8+:64] == result,
                   $sformatf("%s: later atomic did not see the earlier result %h", what, result));
        end
      endcase
    end
    record_headers = 0;
    local_watch = 0;
  endtask

  // every request of node A answered except the ones held on purpose
  task automatic probe_ibc_wait_held_only(int unsigned held);
    longint unsigned start;
    start = cycle;
    while (outstanding_of(0) > held && cycle - start < LOCAL_WAIT) @(posedge clk);
    tb_check(outstanding_of(0) == held,
             $sformatf("hazard: %0d requests of node A open, %0d held", outstanding_of(0), held));
  endtask

  task automatic probe_ibc_slverr_count(output int unsigned count);
    logic [31:0] info;
    logic [SLOT_W-1:0] data;
    read_log(1, ERR_SLVERR, info, data);
    count = info[31:16];
  endtask

  // One AtomicLoad at node B under ATOMIC_RETRY_LIMIT, whose first exclusive writes fail. After
  // error_after failures, an error status is given to the next exclusive read or write instead.
  task automatic probe_ibc_retry_case(int unsigned index, int unsigned limit,
                                      int unsigned failures, int unsigned error_after,
                                      bit on_write, logic [AXI_RESP_W-1:0] error,
                                      logic [AXI_RESP_W-1:0] expected, int unsigned reads,
                                      int unsigned writes, int compare = -1);
    longint unsigned addr;
    logic [63:0] old;
    logic [63:0] operand;
    logic [63:0] swap;
    logic [63:0] result;
    logic [AXI_ATOP_W-1:0] atop;
    int unsigned size;
    int unsigned reads_before;
    int unsigned writes_before;
    int unsigned all_writes_before;
    int unsigned fails_before;
    int unsigned logged_before;
    int unsigned logged;
    longint unsigned start;
    bit error_set;
    acg_tb_txn txn;
    memory_error_t range;
    string what;
    what = $sformatf("retry case %0d (limit %0d, %0d failures", index, limit, failures);
    if (error_after != 0) what = {what, on_write ? ", error on a write" : ", error on a read"};
    if (compare >= 0) what = {what, compare != 0 ? ", compare equal" : ", compare differs"};
    what = {what, ")"};
    // an AtomicCompare of 16 bytes compares the 8 bytes at its address, equal when compare is 1
    addr = REMOTE_BASE[1] + PROBE_IBC_RETRY_OFFSET + 64'h100 * index + 16 * ($urandom % 16);
    regs_write_check(1, REG_ATOMIC_RETRY_LIMIT, limit);
    old = probe_ibc_peek(addr);
    operand = {$urandom, $urandom};
    swap = {$urandom, $urandom};
    atop = ATOP_LOAD_ADD;
    size = 3;
    if (compare >= 0) begin
      atop = ATOP_COMPARE;
      size = 4;
      operand = compare != 0 ? old : ~old;
    end
    result = 64'(atomic_result(atop, 8, 128'(old), 128'(operand), 128'(swap)));
    reads_before = g_node[1].u_mem.exclusive_reads;
    writes_before = g_node[1].u_mem.exclusive_writes;
    all_writes_before = g_node[1].u_mem.writes_seen;
    fails_before = g_node[1].u_mem.exclusive_fails;
    probe_ibc_slverr_count(logged_before);
    g_node[1].u_mem.exclusive_fail_pct = failures == 0 ? 0 : 100;
    error_set = 0;
    range.low = addr & ~64'hFF;
    range.high = range.low + 64'hFF;
    range.resp = error;

    txn = g_node[0].u_mgr.make_atomic(30 + index % 8, addr, size, atop, 128'(operand),
                                      128'(swap));
    issue(0, txn);
    start = cycle;
    while (!(txn.got_b && txn.rdata.size() != 0) && cycle - start < 20000) begin
      int unsigned failed;
      @(negedge clk);
      failed = g_node[1].u_mem.exclusive_fails - fails_before;
      if (failed >= failures) g_node[1].u_mem.exclusive_fail_pct = 0;
      if (error_after != 0 && !error_set &&
          (on_write ? g_node[1].u_mem.exclusive_reads - reads_before == error_after + 1 :
           failed == error_after)) begin
        model.memory_errors[1].push_back(range);
        g_node[1].u_mem.exclusive_fail_pct = 0;
        error_set = 1;
      end
    end
    tb_check(txn.got_b && txn.rdata.size() != 0, $sformatf("%s: never answered", what));
    quiet(50);
    if (error_set) void'(model.memory_errors[1].pop_back());
    g_node[1].u_mem.exclusive_fail_pct = 0;
    probe_ibc_slverr_count(logged);

    $display("[%0d] %s: BRESP %0d RRESP %0d, %0d exclusive reads, %0d exclusive writes", cycle,
             what, txn.bresp, txn.rresp.size() != 0 ? txn.rresp[0] : 2'd0,
             g_node[1].u_mem.exclusive_reads - reads_before,
             g_node[1].u_mem.exclusive_writes - writes_before);
    tb_check(txn.bresp == expected && txn.rresp.size() == 1 && txn.rresp[0] == expected,
             $sformatf("%s: BRESP %0d RRESP %p, expected %0d", what, txn.bresp, txn.rresp,
                       expected));
    tb_check(g_node[1].u_mem.exclusive_reads - reads_before == reads,
             $sformatf("%s: %0d exclusive reads, expected %0d", what,
                       g_node[1].u_mem.exclusive_reads - reads_before, reads));
    tb_check(g_node[1].u_mem.exclusive_writes - writes_before == writes &&
             g_node[1].u_mem.writes_seen - all_writes_before == writes,
             $sformatf("%s: %0d exclusive writes of %0d writes, expected %0d", what,
                       g_node[1].u_mem.exclusive_writes - writes_before,
                       g_node[1].u_mem.writes_seen - all_writes_before, writes));
    if (expected == RESP_OKAY) begin
      tb_check(txn.rdata.size() == 1 && txn.rdata[0][(addr % 128)*8+:64] == old,
               $sformatf("%s: old value %h, expected %h", what,
                         txn.rdata.size() == 1 ? txn.rdata[0][(addr % 128)*8+:64] : 64'd0, old));
      tb_check(probe_ibc_peek(addr) == result,
               $sformatf("%s: memory %h, expected %h", what, probe_ibc_peek(addr), result));
    end else begin
      tb_check(txn.rdata.size() == 1 && txn.rdata[0] == '0,
               $sformatf("%s: error beat with data", what));
      tb_check(probe_ibc_peek(addr) == old,
               $sformatf("%s: memory %h, expected it unchanged at %h", what, probe_ibc_peek(addr),
                         old));
    end

    // only the completer's own SLVERR, after the last retry, is logged
    tb_check(logged - logged_before == (expected == RESP_SLVERR && error_after == 0 ? 1 : 0),
             $sformatf("%s: SLVERR log count went from %0d to %0d", what, logged_before, logged));
  endtask

  // ATOMIC_RETRY_LIMIT at 0, 1 and 15, with an error from local memory in mid-retry
  task automatic test_probe_ibc_retry();
    knobs_set_by_test(test_label, "excl excl_fail");
    g_node[1].u_mem.exclusive_enable = 1;
    model.retry_can_fail = 1;
    probe_ibc_retry_case(0, 0, 255, 0, 0, RESP_OKAY, RESP_SLVERR, 1, 1);
    probe_ibc_retry_case(1, 0, 0, 0, 0, RESP_OKAY, RESP_OKAY, 1, 1);
    probe_ibc_retry_case(2, 15, 15, 0, 0, RESP_OKAY, RESP_OKAY, 16, 16);
    probe_ibc_retry_case(3, 15, 255, 0, 0, RESP_OKAY, RESP_SLVERR, 16, 16);
    probe_ibc_retry_case(4, 15, 255, 3, 0, RESP_SLVERR, RESP_SLVERR, 4, 3);
    probe_ibc_retry_case(5, 15, 255, 2, 1, RESP_DECERR, RESP_DECERR, 3, 3);
    probe_ibc_retry_case(6, 1, 1, 0, 0, RESP_OKAY, RESP_OKAY, 2, 2);
    probe_ibc_retry_case(7, 1, 255, 0, 0, RESP_OKAY, RESP_SLVERR, 2, 2);

    // a compare that does not match writes nothing, one that matches retries like the others
    probe_ibc_retry_case(8, 15, 0, 0, 0, RESP_OKAY, RESP_OKAY, 1, 0, 0);
    probe_ibc_retry_case(9, 15, 2, 0, 0, RESP_OKAY, RESP_OKAY, 3, 3, 1);
    probe_ibc_retry_case(10, 0, 255, 0, 0, RESP_OKAY, RESP_SLVERR, 1, 1, 1);
    check_irq_source(1, IRQ_SLVERR, "retry");
    irq_must_be_clear(1, IRQ_DECERR, "retry");
    log_must_be_empty(1, ERR_DECERR, "retry");
    model.retry_can_fail = 0;
    apb_write(1, REG_ATOMIC_RETRY_LIMIT, 4);
  endtask

  `ACG_TB_TEST(test_name == "probe_ibc_admit", "", test_probe_ibc_admit();)
  `ACG_TB_TEST(test_name == "probe_ibc_hazard", "", test_probe_ibc_hazard();)
  `ACG_TB_TEST(test_name == "probe_ibc_retry", "", test_probe_ibc_retry();)
`endif
