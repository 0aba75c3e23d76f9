`ifndef ACG_TB_COMPLETER_B

  localparam longint unsigned PROBE_OFFSET = 64'h70_0000;
  localparam int unsigned PROBE_ID = 20;
  localparam logic [AXI_BURST_W-1:0] BURST_RESERVED = 2'b11;

  function automatic logic [511:0] probe_peek(longint unsigned addr, int unsigned bytes);
    logic [511:0] value;
    value = '0;
    for (int unsigned i = 0; i < bytes; i++) value[i*8+:8] = memories[1].peek(addr + i);
    return value;
  endfunction

  function automatic logic [127:0] probe_mask(int unsigned bytes);
    return bytes >= 16 ? '1 : (128'd1 << (8 * bytes)) - 1;
  endfunction

  function automatic string probe_burst_name(int unsigned burst);
    case (burst)
      BURST_FIXED: return "FIXED";
      BURST_INCR: return "INCR";
      BURST_WRAP: return "WRAP";
      default: return "reserved";
    endcase
  endfunction

  // first request header that node A sent since hdr_events was emptied
  function automatic void probe_first_request(output hdr_event_t request);
    foreach (hdr_events[k])
      if (hdr_events[k].monitor == NODE_A && hdr_events[k].opcode < OP_READ_RESP) begin
        request = hdr_events[k];
        return;
      end
  endfunction

  // the R beat of an atomic holds the old value on the lanes of its address and zero in every
  // chunk outside its aligned window
  function automatic void probe_check_r(acg_tb_txn txn, logic [127:0] old, int unsigned bytes,
                                        string what);
    int unsigned lane;
    int unsigned window_low;
    int unsigned window_high;
    logic [127:0] got;
    if (txn.rresp.size() != 1 || txn.rresp[0] != RESP_OKAY) begin
      tb_error($sformatf("%s: %s answered %0d R beats, expected one with OKAY", what,
                         txn.describe(), txn.rresp.size()));
      return;
    end
    lane = int'(txn.addr % LANE_BYTES);
    got = '0;
    for (int unsigned i = 0; i < bytes; i++) got[i*8+:8] = txn.rdata[0][(lane+i)*8+:8];
    tb_check(got == old, $sformatf("%s: %s returned %h, memory held %h", what, txn.describe(),
                                   got, old));
    window_low = int'((txn.addr & ~((64'd1 << txn.size) - 1)) % LANE_BYTES);
    window_high = window_low + (1 << txn.size) - 1;
    for (int unsigned chunk = 0; chunk < LANE_BYTES / 16; chunk++)
      if (chunk * 16 + 15 < window_low || chunk * 16 > window_high)
        tb_check(txn.rdata[0][chunk*128+:128] == '0,
                 $sformatf("%s: %s R chunk %0d outside the window is %h", what, txn.describe(),
                           chunk, txn.rdata[0][chunk*128+:128]));
  endfunction

  // an atomic that breaks the AXI5 rules is answered SLVERR at node A, with a zero R beat when
  // its operation returns data, sends nothing, changes nothing and is logged with cause 5
  task automatic probe_illegal(acg_tb_txn txn, string what);
    longint unsigned span;
    logic [511:0] span_bytes;
    int unsigned sent;
    span = txn.addr & ~64'h3F;
    span_bytes = probe_peek(span, 64);
    hdr_events = {};
    issue(0, txn);
    wait_idle(0, 20000);
    quiet(50);
    $display("[%0d] %s: %s answered BRESP %0d, %0d R beats", cycle, what, txn.describe(),
             txn.bresp, txn.rresp.size());
    tb_check(txn.got_b && txn.bresp == RESP_SLVERR,
             $sformatf("%s: %s answered BRESP %0d, expected SLVERR", what, txn.describe(),
                       txn.bresp));
    if (txn.expects_r())
      tb_check(txn.rresp.size() == 1 && txn.rresp[0] == RESP_SLVERR && txn.rdata[0] == '0,
               $sformatf("%s: %s gave %0d R beats, expected one SLVERR beat of zeros", what,
                         txn.describe(), txn.rresp.size()));
    sent = requests_sent(NODE_A);
    tb_check(sent == 0, $sformatf("%s: %s sent %0d requests, expected none", what,
                                  txn.describe(), sent));
    tb_check(probe_peek(span, 64) == span_bytes,
             $sformatf("%s: %s changed node B's memory", what, txn.describe()));
    check_log(0, ERR_AXI_PROTOCOL, 1, 0, CAUSE_AXI_ATOMIC, AXI_RECORD_MASK, axi_record(txn), what);
  endtask

  // AtomicCompare at one half of its window, with the compare value equal or not
  task automatic probe_compare(int unsigned size, longint unsigned window, bit upper,
                               logic [AXI_BURST_W-1:0] burst, bit hit);
    int unsigned total;
    int unsigned half;
    int unsigned sent;
    int unsigned responses;
    longint unsigned addr;
    longint unsigned other;
    logic [127:0] compare;
    logic [127:0] swap;
    logic [127:0] original;
    logic [127:0] other_original;
    logic [127:0] final_value;
    string what;
    hdr_event_t request;
    acg_tb_txn txn;
    total = 1 << size;
    half = total / 2;
    addr = window + (upper ? half : 0);
    other = upper ? window : window + half;
    what = $sformatf("compare %0d bytes %s half %s", total, upper ? "upper" : "lower",
                     probe_burst_name(burst));
    original = probe_peek(addr, half);
    other_original = probe_peek(other, half);
    compare = hit ? original : ~original & probe_mask(half);
    swap = {$urandom, $urandom, $urandom, $urandom} & probe_mask(half);
    if (swap == original) swap ^= 128'd1;
    txn = g_node[0].u_mgr.make_atomic(PROBE_ID, addr, size, ATOP_COMPARE, compare, swap);
    txn.burst = burst;

    // INCR at either half and WRAP at the upper half are executed
    if (burst != BURST_INCR && !(burst == BURST_WRAP && upper)) begin
      probe_illegal(txn, what);
      return;
    end
    hdr_events = {};
    issue(0, txn);
    wait_idle(0, 20000);
    quiet(20);
    $display("[%0d] %s at %h, compare value %s, BRESP %0d", cycle, what, addr,
             hit ? "equal" : "differs", txn.bresp);
    tb_check(txn.got_b && txn.bresp == RESP_OKAY,
             $sformatf("%s: %s answered BRESP %0d, expected OKAY", what, txn.describe(),
                       txn.bresp));
    probe_check_r(txn, original, half, what);

    // the addressed half swapped on a match, the other half untouched
    final_value = probe_peek(addr, half);
    tb_check(final_value == (hit ? swap : original),
             $sformatf("%s: addressed half holds %h, expected %h", what, final_value,
                       hit ? swap : original));
    tb_check(probe_peek(other, half) == other_original,
             $sformatf("%s: other half changed from %h to %h", what, other_original,
                       probe_peek(other, half)));

    // one request with the chunks of the window; the response of a 32-byte compare carries
    // only the chunk of the addressed half
    sent = requests_sent(NODE_A);
    probe_first_request(request);
    tb_check(sent == 1, $sformatf("%s: %0d requests sent, expected one", what, sent));
    if (sent == 0) return;
    tb_check(request.opcode == OP_ATOMIC_COMPARE && request.addr == ADDR_W'(addr) &&
             header_field(request.header, 85, 4) == (window % BLOCK_BYTES) / 16 &&
             header_field(request.header, 89, 4) == (window % BLOCK_BYTES + total - 1) / 16 &&
             header_field(request.header, 95, 3) == size,
             $sformatf("%s: request opcode %h addr %h chunks %0d to %0d size %0d", what,
                       request.opcode, request.addr, header_field(request.header, 85, 4),
                       header_field(request.header, 89, 4), header_field(request.header, 95, 3)));
    responses = 0;
    foreach (hdr_events[k]) begin
      int unsigned first_chunk;
      int unsigned last_chunk;
      if (hdr_events[k].monitor != 2 || hdr_events[k].tag != request.tag) continue;
      responses++;
      first_chunk = size == 5 ? (addr % BLOCK_BYTES) / 16 : (window % BLOCK_BYTES) / 16;
      last_chunk = size == 5 ? first_chunk : (window % BLOCK_BYTES + total - 1) / 16;
      tb_check(hdr_events[k].opcode == OP_ATOMIC_RESP &&
               header_field(hdr_events[k].header, 85, 4) == first_chunk &&
               header_field(hdr_events[k].header, 89, 4) == last_chunk,
               $sformatf("%s: response opcode %h chunks %0d to %0d, expected %h, %0d to %0d",
                         what, hdr_events[k].opcode, header_field(hdr_events[k].header, 85, 4),
                         header_field(hdr_events[k].header, 89, 4), OP_ATOMIC_RESP, first_chunk,
                         last_chunk));
    end
    tb_check(responses == 1, $sformatf("%s: %0d responses seen, expected one", what, responses));
  endtask

  task automatic test_axi_compare_halves();
    longint unsigned blocks[$];
    record_headers = 1;
    irq_allowed[0] |= irq_bit(IRQ_AXI_PROTOCOL);
    for (int unsigned size = 1; size <= 5; size++) begin
      int unsigned total;
      longint unsigned block;
      longint unsigned window;
      total = 1 << size;
      block = REMOTE_BASE[1] + PROBE_OFFSET + 64'h100 * size;
      blocks.push_back(block);
      window = block + (($urandom % BLOCK_BYTES) & ~(total - 1));
      probe_compare(size, window, 0, BURST_INCR, 1);
      probe_compare(size, window, 0, BURST_INCR, 0);
      probe_compare(size, window, 1, BURST_INCR, 1);
      probe_compare(size, window, 1, BURST_INCR, 0);
      probe_compare(size, window, 1, BURST_WRAP, 1);
      log_must_be_empty(0, ERR_AXI_PROTOCOL, $sformatf("compare %0d bytes executed", total));
      probe_compare(size, window, 0, BURST_WRAP, 1);
      probe_compare(size, window, 0, BURST_FIXED, 1);
      probe_compare(size, window, 1, BURST_FIXED, 1);
      probe_compare(size, window, 0, BURST_RESERVED, 1);
      probe_compare(size, window, 1, BURST_RESERVED, 1);

      // a compare value not aligned to half the window, once with each burst type
      if (size >= 2) begin
        acg_tb_txn txn;
        for (int burst = 0; burst < 3; burst++) begin
          txn = g_node[0].u_mgr.make_atomic(PROBE_ID, window + total / 2 + 1, size,
                                            ATOP_COMPARE, 128'h1, 128'h2);
          txn.burst = burst;
          probe_illegal(txn, $sformatf("compare %0d bytes misaligned %s", total,
                                       probe_burst_name(burst)));
        end
      end
    end

    // outbound sizes that AXI5 does not give AtomicCompare
    for (int unsigned size = 0; size < 8; size++) begin
      acg_tb_txn txn;
      if (size >= 1 && size <= 5) continue;
      txn = g_node[0].u_mgr.make_atomic(PROBE_ID, blocks[0], size, ATOP_COMPARE, 128'h1, 128'h2);
      probe_illegal(txn, $sformatf("compare size %0d", size));
    end
    record_headers = 0;
    check_irq_source(0, IRQ_AXI_PROTOCOL, "compare halves");

    foreach (blocks[i]) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_read(i, blocks[i], 1, 7, BURST_INCR);
      issue(0, txn);
    end
    wait_idle(0, 20000);
  endtask

  // AtomicStore, AtomicLoad and AtomicSwap executed at every size with each endianness
  task automatic probe_legal(logic [AXI_ATOP_W-1:0] atop, longint unsigned addr,
                             int unsigned size);
    int unsigned bytes;
    int unsigned sent;
    logic [127:0] operand;
    logic [127:0] original;
    logic [127:0] expected;
    logic [127:0] final_value;
    logic [OPCODE_W-1:0] opcode;
    string what;
    hdr_event_t request;
    acg_tb_txn txn;
    bytes = 1 << size;
    what = $sformatf("atop %b size %0d", atop, bytes);
    operand = {$urandom, $urandom, $urandom, $urandom} & probe_mask(bytes);
    original = probe_peek(addr, bytes);
    txn = g_node[0].u_mgr.make_atomic(PROBE_ID, addr, size, atop, operand, '0);
    hdr_events = {};
    issue(0, txn);
    wait_idle(0, 20000);
    quiet(20);
    $display("[%0d] %s at %h: BRESP %0d, %0d R beats", cycle, what, addr, txn.bresp,
             txn.rresp.size());
    tb_check(txn.got_b && txn.bresp == RESP_OKAY,
             $sformatf("%s: %s answered BRESP %0d, expected OKAY", what, txn.describe(),
                       txn.bresp));
    if (txn.expects_r()) probe_check_r(txn, original, bytes, what);
    else tb_check(txn.rresp.size() == 0, $sformatf("%s: AtomicStore got an R beat", what));
    expected = atomic_result(atop, bytes, original, operand, '0);
    final_value = probe_peek(addr, bytes);
    tb_check(final_value == expected,
             $sformatf("%s: memory %h after the operation on %h with %h, expected %h", what,
                       final_value, original, operand, expected));
    opcode = atop[5:4] == ATOP_STORE ? OP_ATOMIC_STORE :
        atop[5:4] == ATOP_LOAD ? OP_ATOMIC_LOAD : OP_ATOMIC_SWAP;
    sent = requests_sent(NODE_A);
    probe_first_request(request);
    tb_check(sent == 1 && request.opcode == opcode && request.addr == ADDR_W'(addr) &&
             header_field(request.header, 95, 3) == size &&
             header_field(request.header, 98, 6) == atop,
             $sformatf("%s: %0d requests, opcode %h addr %h size %0d atop %b", what, sent,
                       request.opcode, request.addr, header_field(request.header, 95, 3),
                       header_field(request.header, 98, 6)));
  endtask

  task automatic test_axi_atomic_rules();
    longint unsigned base;
    int unsigned block;
    record_headers = 1;
    irq_allowed[0] |= irq_bit(IRQ_AXI_PROTOCOL);
    base = REMOTE_BASE[1] + PROBE_OFFSET + 64'h1_0000;
    block = 0;
    for (int kind = 0; kind < 3; kind++) begin
      for (int big = 0; big < (kind == 2 ? 1 : 2); big++) begin
        for (int unsigned size = 0; size < 4; size++) begin
          logic [AXI_ATOP_W-1:0] atop;
          longint unsigned addr;
          int unsigned bytes;
          bytes = 1 << size;
          case (kind)
            0: atop = {ATOP_STORE, 1'(big), 3'(size + 4 * big)};
            1: atop = {ATOP_LOAD, 1'(big), 3'(size + 4 * big)};
            default: atop = ATOP_SWAP;
          endcase
          addr = base + 64'h100 * block + (($urandom % 112) & ~(bytes - 1));
          block++;
          probe_legal(atop, addr, size);

          // every address inside the operand that is not aligned to it
          for (int unsigned offset = 1; offset < bytes; offset++) begin
            acg_tb_txn txn;
            txn = g_node[0].u_mgr.make_atomic(PROBE_ID, addr + offset, size, atop,
                                              128'h1, '0);
            probe_illegal(txn, $sformatf("atop %b size %0d offset %0d", atop, bytes, offset));
          end
        end
      end
    end
    log_must_be_empty(0, ERR_AXI_PROTOCOL, "atomic rules");

    // operand sizes of 16 and 32 bytes, and every burst type but INCR, for each operation
    for (int kind = 0; kind < 3; kind++) begin
      logic [AXI_ATOP_W-1:0] atop;
      longint unsigned addr;
      acg_tb_txn txn;
      atop = kind == 0 ? {ATOP_STORE, 4'd0} : kind == 1 ? {ATOP_LOAD, 4'd8} : ATOP_SWAP;
      addr = base + 64'h100 * block;
      block++;
      for (int unsigned size = 4; size < 6; size++) begin
        txn = g_node[0].u_mgr.make_atomic(PROBE_ID, addr + 64'h40, size, atop, 128'h1, '0);
        probe_illegal(txn, $sformatf("atop %b size %0d", atop, 1 << size));
      end
      for (int burst = 0; burst < 4; burst++) begin
        if (burst == BURST_INCR) continue;
        txn = g_node[0].u_mgr.make_atomic(PROBE_ID, addr + 64'h8, 2, atop, 128'h1, '0);
        txn.burst = burst;
        probe_illegal(txn, $sformatf("atop %b %s", atop, probe_burst_name(burst)));
      end
    end

    // an AtomicStore of two and of four W beats, as its AWLEN gives them
    for (int unsigned len = 1; len < 4; len += 2) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_atomic(PROBE_ID, base + 64'h100 * block + 64'h10, 3,
                                        {ATOP_STORE, 4'd0}, 128'h1, '0);
      txn.len = len;
      for (int unsigned beat = 0; beat < len; beat++) begin
        txn.wdata.push_back(txn.wdata[0]);
        txn.wstrb.push_back(txn.wstrb[0]);
      end
      probe_illegal(txn, $sformatf("AtomicStore awlen %0d", len));
    end
    record_headers = 0;
    check_irq_source(0, IRQ_AXI_PROTOCOL, "atomic rules");

    for (int unsigned i = 0; i <= block; i++) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_read(i % 16, base + 64'h100 * i, 1, 7, BURST_INCR);
      issue(0, txn);
    end
    wait_idle(0, 20000);
  endtask

  // let exactly one W beat of node A through
  task automatic probe_w_beat();
    g_node[0].u_mgr.valid_gap_pct = 0;
    wait (g_node[0].s_wvalid);
    g_node[0].u_mgr.valid_gap_pct = 100;
    do @(negedge clk); while (!(g_node[0].s_wvalid && g_node[0].s_wready));
    @(posedge clk);
  endtask

  // a write answered locally is logged only after its last W beat and before its B
  task automatic probe_write_beats(acg_tb_txn txn, err_class_e log_class, int unsigned cause,
                                   string what);
    int unsigned gap;
    longint unsigned start;
    gap = g_node[0].u_mgr.valid_gap_pct;
    g_node[0].u_mgr.bready_pct = 0;
    g_node[0].u_mgr.valid_gap_pct = 0;
    issue(0, txn);
    wait (g_node[0].s_awvalid);
    g_node[0].u_mgr.valid_gap_pct = 100;
    while (txn.t_accept == NEVER) @(posedge clk);
    for (int unsigned beat = 0; beat < txn.len; beat++) begin
      quiet(64);
      log_must_be_empty(0, log_class, $sformatf("%s before W beat %0d", what, beat));
      probe_w_beat();
    end
    quiet(64);
    log_must_be_empty(0, log_class, $sformatf("%s before the last W beat", what));
    probe_w_beat();
    $display("[%0d] %s: last W beat taken", cycle, what);
    start = cycle;
    while (!g_node[0].s_bvalid && cycle - start < 2000) @(posedge clk);
    $display("[%0d] %s: BVALID %0d, held by BREADY low", cycle, what, g_node[0].s_bvalid);
    tb_check(g_node[0].s_bvalid && !txn.got_b,
             $sformatf("%s: no B within 2,000 cycles of the last W beat", what));
    check_log(0, log_class, 1, 0, cause, AXI_RECORD_MASK, axi_record(txn),
              $sformatf("%s at BVALID", what));
    g_node[0].u_mgr.bready_pct = 80;
    g_node[0].u_mgr.valid_gap_pct = gap;
    wait_idle(0, 20000);
    log_must_be_empty(0, log_class, $sformatf("%s after the B", what));
  endtask

  // requests answered locally on one ID wait behind a remote request that node B's memory
  // holds, while later ones on another ID may be answered at once
  task automatic probe_order_round(bit write);
    longint unsigned held;
    longint unsigned start;
    string what;
    acg_tb_txn remote;
    acg_tb_txn first_bad;
    acg_tb_txn first_miss;
    acg_tb_txn second_bad;
    acg_tb_txn second_miss;
    what = write ? "write order" : "read order";
    held = REMOTE_BASE[1] + PROBE_OFFSET + (write ? 64'h2_0000 : 64'h2_1000);
    g_node[1].u_mem.hold_low = held;
    g_node[1].u_mem.hold_high = held + BLOCK_BYTES - 1;
    g_node[1].u_mem.hold_range = 1;
    if (write) begin
      remote = g_node[0].u_mgr.make_write(1, held, 1, 7, BURST_INCR, 0);
      first_bad = g_node[0].u_mgr.make_write(1, REMOTE_BASE[1] + PROBE_OFFSET + 64'h3F80, 1, 7,
                                             BURST_INCR, 0);
      first_miss = g_node[0].u_mgr.make_write(1, MISS_BASE + 64'h100, 1, 7, BURST_INCR, 0);
      second_bad = g_node[0].u_mgr.make_write(2, REMOTE_BASE[1] + PROBE_OFFSET + 64'h4020, 3, 6,
                                              BURST_WRAP, 0);
      second_miss = g_node[0].u_mgr.make_write(2, MISS_BASE + 64'h1200, 0, 7, BURST_INCR, 0);
    end else begin
      remote = g_node[0].u_mgr.make_read(1, held, 1, 7, BURST_INCR);
      first_bad = g_node[0].u_mgr.make_read(1, REMOTE_BASE[1] + PROBE_OFFSET + 64'h5040, 2, 6,
                                            BURST_WRAP);
      first_miss = g_node[0].u_mgr.make_read(1, MISS_BASE + 64'h2100, 1, 7, BURST_INCR);
      second_bad = g_node[0].u_mgr.make_read(2, REMOTE_BASE[1] + PROBE_OFFSET + 64'h6000, 0, 7,
                                             BURST_RESERVED);
      second_miss = g_node[0].u_mgr.make_read(2, MISS_BASE + 64'h3300, 0, 7, BURST_INCR);
    end
    first_bad.axi_violation = 1;
    second_bad.axi_violation = 1;
    issue(0, remote);
    start = cycle;
    while ((write ? g_node[1].u_mem.held_writes : g_node[1].u_mem.held_reads) == 0 &&
           cycle - start < 5000)
      @(posedge clk);
    issue(0, first_bad);
    issue(0, first_miss);
    issue(0, second_bad);
    issue(0, second_miss);

    // answers on the second ID may come at once or wait behind the held one, as AXI allows;
    // either way the reports follow acceptance, so the first one of each log is on the held ID
    start = cycle;
    while ((second_bad.t_done == NEVER || second_miss.t_done == NEVER) && cycle - start < 3000)
      @(posedge clk);
    tb_check(remote.t_done == NEVER && first_bad.t_done == NEVER && first_miss.t_done == NEVER,
             $sformatf("%s: the held request or one behind it was answered", what));
    if (second_bad.t_done != NEVER && second_miss.t_done != NEVER) begin
      $display("[%0d] %s: second ID answered at %0d and %0d, first ID still held", cycle, what,
               second_bad.t_done, second_miss.t_done);
      check_log(0, ERR_AXI_PROTOCOL, 2, 0, write ? CAUSE_AXI_4K : CAUSE_AXI_WRAP_LENGTH,
                AXI_RECORD_MASK, axi_record(first_bad), $sformatf("%s while held", what));
      check_log(0, ERR_DECERR, 2, 0, CAUSE_DECERR_MISS, AXI_RECORD_MASK, axi_record(first_miss),
                $sformatf("%s while held", what));
      g_node[1].u_mem.hold_range = 0;
      wait_idle(0, 20000);
      log_must_be_empty(0, ERR_AXI_PROTOCOL, $sformatf("%s after release", what));
      log_must_be_empty(0, ERR_DECERR, $sformatf("%s after release", what));
    end else begin
      $display("[%0d] %s: second ID waits behind the first", cycle, what);
      g_node[1].u_mem.hold_range = 0;
      wait_idle(0, 20000);
      check_log(0, ERR_AXI_PROTOCOL, 2, 0, write ? CAUSE_AXI_4K : CAUSE_AXI_WRAP_LENGTH,
                AXI_RECORD_MASK, axi_record(first_bad), $sformatf("%s after release", what));
      check_log(0, ERR_DECERR, 2, 0, CAUSE_DECERR_MISS, AXI_RECORD_MASK, axi_record(first_miss),
                $sformatf("%s after release", what));
    end
    g_node[1].u_mem.hold_low = NEVER;
    g_node[1].u_mem.hold_high = 0;
  endtask

  task automatic test_axi_log_order();
    acg_tb_txn txn;
    logic [SLOT_W-1:0] expected;
    model.axi_violation_resp = AXI_VIOLATION_RESP;
    irq_allowed[0] |= irq_bit(IRQ_AXI_PROTOCOL);
    probe_order_round(0);
    probe_order_round(1);

    // reserved burst type over four W beats, and a window miss over three
    txn = g_node[0].u_mgr.make_write(3, REMOTE_BASE[1] + PROBE_OFFSET + 64'h7000, 3, 7,
                                     BURST_RESERVED, 0);
    txn.axi_violation = 1;
    probe_write_beats(txn, ERR_AXI_PROTOCOL, CAUSE_AXI_RESERVED_BURST, "reserved burst write");
    txn = g_node[0].u_mgr.make_write(4, MISS_BASE + 64'h4000, 2, 7, BURST_INCR, 0);
    probe_write_beats(txn, ERR_DECERR, CAUSE_DECERR_MISS, "window miss write");

    // an illegal atomic is a one-beat write
    txn = g_node[0].u_mgr.make_atomic(5, REMOTE_BASE[1] + PROBE_OFFSET + 64'h7104, 3,
                                      {ATOP_LOAD, 4'd0}, 128'h1, '0);
    probe_write_beats(txn, ERR_AXI_PROTOCOL, CAUSE_AXI_ATOMIC, "misaligned AtomicLoad");

    // WLAST on the first of two beats is reported as that beat is taken, and the 4 KB crossing
    // only after the second, whose missing WLAST is reported too
    txn = g_node[0].u_mgr.make_write(6, REMOTE_BASE[1] + PROBE_OFFSET + 64'h7F80, 1, 7,
                                     BURST_INCR, 0);
    txn.axi_violation = 1;
    txn.wlast_beat = 0;
    issue(0, txn);
    wait_idle(0, 20000);
    quiet(50);
    expected = axi_record(txn);
    expected[88:80] = 9'd2;
    expected[96] = 1'b1;
    check_log(0, ERR_AXI_PROTOCOL, 3, 0, CAUSE_AXI_WLAST,
              AXI_RECORD_MASK & ~{80'd0, 48'hFFFF_FFFF_FFFF}, expected,
              "early WLAST on a 4 KB crossing write");
    check_irq_source(0, IRQ_AXI_PROTOCOL, "log order");
    check_irq_source(0, IRQ_DECERR, "log order");
  endtask

  // a burst on a window hit, executed or answered locally with the cause given (0 executed)
  task automatic probe_burst(bit write, longint unsigned addr, int unsigned len,
                             int unsigned size, int unsigned burst, int unsigned cause);
    int unsigned sent;
    string what;
    acg_tb_txn txn;
    txn = write ? g_node[0].u_mgr.make_write(PROBE_ID, addr, len, size, burst, 1) :
        g_node[0].u_mgr.make_read(PROBE_ID, addr, len, size, burst);
    txn.axi_violation = cause != 0;
    what = $sformatf("%s %s size %0d, %0d beats at page offset %h", write ? "write" : "read",
                     probe_burst_name(burst), 1 << size, len + 1, addr % 4096);
    hdr_events = {};
    issue(0, txn);
    wait_idle(0, 20000);
    quiet(50);
    sent = requests_sent(NODE_A);
    $display("[%0d] %s: %0d requests sent, status %0d", cycle, what, sent,
             write ? txn.bresp : txn.rresp.size() != 0 ? txn.rresp[0] : 2'bxx);
    if (write)
      tb_check(txn.got_b && txn.bresp == (cause == 0 ? RESP_OKAY : RESP_SLVERR),
               $sformatf("%s: BRESP %0d", what, txn.bresp));
    else
      foreach (txn.rresp[beat])
        tb_check(txn.rresp[beat] == (cause == 0 ? RESP_OKAY : RESP_SLVERR),
                 $sformatf("%s: beat %0d RRESP %0d", what, beat, txn.rresp[beat]));
    if (cause == 0) begin
      tb_check(sent != 0, $sformatf("%s: executed burst sent no request", what));
      log_must_be_empty(0, ERR_AXI_PROTOCOL, what);
    end else begin
      tb_check(sent == 0, $sformatf("%s: %0d requests sent, expected none", what, sent));
      check_log(0, ERR_AXI_PROTOCOL, 1, 0, cause, AXI_RECORD_MASK, axi_record(txn), what);
    end
  endtask

  // a violation that also hits no window is answered DECERR and logged in both classes
  task automatic probe_miss_violation(acg_tb_txn txn, int unsigned cause, string what);
    logic [31:0] decerr_info;
    logic [31:0] protocol_info;
    logic [SLOT_W-1:0] decerr_data;
    logic [SLOT_W-1:0] protocol_data;
    int unsigned sent;
    hdr_events = {};
    issue(0, txn);
    wait_idle(0, 20000);
    quiet(50);
    if (txn.expects_b())
      tb_check(txn.got_b && txn.bresp == RESP_DECERR, $sformatf("%s: BRESP %0d", what,
                                                               txn.bresp));
    foreach (txn.rresp[beat])
      tb_check(txn.rresp[beat] == RESP_DECERR && txn.rdata[beat] == '0,
               $sformatf("%s: beat %0d RRESP %0d", what, beat, txn.rresp[beat]));
    sent = requests_sent(NODE_A);
    tb_check(sent == 0, $sformatf("%s: %0d requests sent, expected none", what, sent));
    read_log(0, ERR_DECERR, decerr_info, decerr_data);
    read_log(0, ERR_AXI_PROTOCOL, protocol_info, protocol_data);
    $display("[%0d] %s: DECERR log count %0d cause %0d, AXI_PROTOCOL log count %0d cause %0d",
             cycle, what, decerr_info[31:16], decerr_info[3:0], protocol_info[31:16],
             protocol_info[3:0]);
    tb_check(decerr_info[31:16] == 1 && decerr_info[3:0] == 4'(CAUSE_DECERR_MISS) &&
             (decerr_data & AXI_RECORD_MASK) == (axi_record(txn) & AXI_RECORD_MASK),
             $sformatf("%s: DECERR log %h %h", what, decerr_info, decerr_data));
    tb_check(protocol_info[31:16] == 1 && protocol_info[3:0] == 4'(cause) &&
             (protocol_data & AXI_RECORD_MASK) == (axi_record(txn) & AXI_RECORD_MASK),
             $sformatf("%s: AXI_PROTOCOL log %h %h", what, protocol_info, protocol_data));
    apb_write(0, log_base(ERR_DECERR), 32'hFFFF_FFFF);
    apb_write(0, log_base(ERR_AXI_PROTOCOL), 32'hFFFF_FFFF);
  endtask

  task automatic test_axi_burst_edges();
    longint unsigned page;
    acg_tb_txn txn;
    record_headers = 1;
    model.axi_violation_resp = AXI_VIOLATION_RESP;
    irq_allowed[0] |= irq_bit(IRQ_AXI_PROTOCOL);
    page = REMOTE_BASE[1] + PROBE_OFFSET + 64'h8000;

    // unaligned INCR starts whose aligned span ends on the 4 KB boundary are legal, and one
    // beat more crosses it
    probe_burst(0, page + 64'hFFD, 0, 2, BURST_INCR, 0);
    probe_burst(1, page + 64'hFFA, 1, 2, BURST_INCR, 0);
    probe_burst(0, page + 64'hF81, 0, 7, BURST_INCR, 0);
    probe_burst(1, page + 64'hF95, 1, 6, BURST_INCR, 0);
    probe_burst(0, page + 64'hF8F, 3, 5, BURST_INCR, 0);
    probe_burst(1, page + 64'hFF1, 0, 4, BURST_INCR, 0);
    probe_burst(0, page + 64'hFFD, 1, 2, BURST_INCR, CAUSE_AXI_4K);
    probe_burst(1, page + 64'hF95, 2, 6, BURST_INCR, CAUSE_AXI_4K);
    probe_burst(0, page + 64'hF81, 1, 7, BURST_INCR, CAUSE_AXI_4K);

    // bursts of 256 beats and bursts that fill a whole page
    probe_burst(0, page, 255, 4, BURST_INCR, 0);
    probe_burst(1, page + 64'h1000, 255, 4, BURST_INCR, 0);
    probe_burst(0, page + 64'hF00, 255, 0, BURST_INCR, 0);
    probe_burst(1, page + 64'h2E01, 255, 0, BURST_INCR, 0);
    probe_burst(1, page + 64'h3000, 31, 7, BURST_INCR, 0);
    probe_burst(0, page + 64'h3000, 31, 7, BURST_INCR, 0);
    probe_burst(0, page + 64'h1011, 255, 4, BURST_INCR, CAUSE_AXI_4K);

    // violations that also hit no window
    txn = g_node[0].u_mgr.make_read(PROBE_ID, MISS_BASE + 64'h100, 0, 7, BURST_RESERVED);
    txn.axi_violation = 1;
    probe_miss_violation(txn, CAUSE_AXI_RESERVED_BURST, "reserved burst read on a miss");
    txn = g_node[0].u_mgr.make_write(PROBE_ID, MISS_BASE + 64'hF80, 1, 7, BURST_INCR, 0);
    txn.axi_violation = 1;
    probe_miss_violation(txn, CAUSE_AXI_4K, "4 KB crossing write on a miss");
    txn = g_node[0].u_mgr.make_atomic(PROBE_ID, MISS_BASE + 64'h204, 3, {ATOP_LOAD, 4'd0},
                                      128'h1, '0);
    probe_miss_violation(txn, CAUSE_AXI_ATOMIC, "misaligned AtomicLoad on a miss");
    record_headers = 0;
    irq_allowed[0] |= irq_bit(IRQ_DECERR);
  endtask

  `ACG_TB_TEST(test_name == "axi_compare_halves", "",
               test_axi_compare_halves();)
  `ACG_TB_TEST(test_name == "axi_atomic_rules", "",
               test_axi_atomic_rules();)
  `ACG_TB_TEST(test_name == "axi_log_order", "",
               test_axi_log_order();)
  `ACG_TB_TEST(test_name == "axi_burst_edges", "",
               test_axi_burst_edges();)

`endif
