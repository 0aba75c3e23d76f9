  `define ACG_TB_ON_NODE(NODE, STMT) \
    if ((NODE) == 0) g_node[0].STMT; \
    else g_node[1].STMT;
  `define ACG_TB_NODE_VALUE(NODE, EXPR) ((NODE) == 0 ? g_node[0].EXPR : g_node[1].EXPR)

  localparam logic [11:0] REG_REPLAY_LIMIT = 12'h028;
  localparam logic [11:0] REG_ATOMIC_RETRY_LIMIT = 12'h038;
  localparam logic [11:0] REG_ADMIT_LIMIT = 12'h100;
  localparam logic [11:0] REG_ERR_LOG = 12'h800;
  localparam logic [11:0] REG_COUNTER = 12'hA00;
  localparam logic [11:0] REG_ADMIT_STALL = 12'hB00;
  localparam logic [31:0] IRQ_ENABLE_MASK = 32'h3FFF;
  localparam logic [31:0] IRQ_ENABLE_DEFAULT = 32'h3F;
  // a link fault may also cut a flit, leave a gap and fail requests at the completer
  localparam logic [31:0] LINK_FAULT_SIDE_EFFECTS = 32'h1 | (32'h1 << 7) | (32'h1 << 10);

  // cause codes of each log class, from the section "Error log contents" of the register
  // chapter; a cause of 16 is not compared
  localparam int unsigned CAUSE_NONE = 16;
  localparam int unsigned CAUSE_CRC_BAD = 1;
  localparam int unsigned CAUSE_CRC_FEC = 2;
  localparam int unsigned CAUSE_NAK_GAP = 1;
  localparam int unsigned CAUSE_DOWN_REPLAY_LIMIT = 1;
  localparam int unsigned CAUSE_DOWN_PROTOCOL = 2;
  localparam int unsigned CAUSE_DOWN_OVERFLOW = 3;
  localparam int unsigned CAUSE_DOWN_PEER_RESET = 4;
  localparam int unsigned CAUSE_OVERFLOW_REQ_HDR = 1;
  localparam int unsigned CAUSE_TIMEOUT = 1;
  localparam int unsigned CAUSE_LATE = 1;
  localparam int unsigned CAUSE_DECERR_MISS = 1;
  localparam int unsigned CAUSE_DECERR_NODE = 2;
  localparam int unsigned CAUSE_SLVERR_ILLEGAL = 1;
  localparam int unsigned CAUSE_SLVERR_RETRY = 3;
  localparam int unsigned CAUSE_AXI_RESERVED_BURST = 1;
  localparam int unsigned CAUSE_AXI_WRAP_LENGTH = 2;
  localparam int unsigned CAUSE_AXI_WRAP_ALIGN = 3;
  localparam int unsigned CAUSE_AXI_4K = 4;
  localparam int unsigned CAUSE_AXI_ATOMIC = 5;
  localparam int unsigned CAUSE_AXI_WLAST = 6;
  localparam logic [AXI_RESP_W-1:0] AXI_VIOLATION_RESP = RESP_SLVERR;

  // AXI request record of the DECERR and AXI_PROTOCOL logs
  localparam logic [SLOT_W-1:0] AXI_RECORD_MASK = {31'd0, 1'b1, 7'd0, 9'h1FF, 2'd0, 6'h3F, 2'd3,
                                                  2'd3, 1'd0, 3'd7, 64'hFFFF_FFFF_FFFF_FFFF};

  function automatic logic [SLOT_W-1:0] axi_record(acg_tb_txn txn);
    logic [SLOT_W-1:0] record;
    record = '0;
    record[47:0] = 48'(txn.addr);
    record[55:48] = 8'(txn.id);
    record[63:56] = 8'(txn.len);
    record[66:64] = 3'(txn.size);
    record[69:68] = 2'(txn.burst);
    record[70] = txn.kind != TXN_READ;
    record[71] = txn.kind == TXN_ATOMIC;
    record[77:72] = txn.atop;
    return record;
  endfunction

  // a nak record: expected and received sequence numbers and the nak count sent
  localparam logic [SLOT_W-1:0] NAK_RECORD_MASK = '1;

  function automatic logic [SLOT_W-1:0] nak_record(logic [SEQ_W-1:0] expected,
                                                   logic [SEQ_W-1:0] received,
                                                   logic [NAK_W-1:0] count);
    logic [SLOT_W-1:0] record;
    record = '0;
    record[15:0] = 16'(expected);
    record[31:16] = 16'(received);
    record[39:32] = 8'(count);
    return record;
  endfunction

  // a timed-out tag: tag, generation, destination, AXI ID, and whether R and B are owed
  localparam logic [SLOT_W-1:0] TIMEOUT_RECORD_MASK = ~{104'd0, 8'hFF, 16'd0};

  function automatic logic [SLOT_W-1:0] timeout_record(int unsigned tag, int dst,
                                                       acg_tb_txn txn);
    logic [SLOT_W-1:0] record;
    record = '0;
    record[15:0] = 16'(tag);
    record[31:24] = 8'(dst);
    record[39:32] = 8'(txn.id);
    record[40] = txn.expects_r();
    record[41] = txn.expects_b();
    return record;
  endfunction

  typedef enum int {
    CNT_FLIT_TX_PAYLOAD,
    CNT_FLIT_TX_CONTROL,
    CNT_FLIT_TX_INIT,
    CNT_FLIT_RX_PAYLOAD,
    CNT_FLIT_RX_CONTROL,
    CNT_FLIT_RX_INIT,
    CNT_REPLAYS,
    CNT_NAKS_SENT,
    CNT_NAKS_RECEIVED,
    CNT_CRC_ERRORS,
    CNT_TIMEOUTS,
    CNT_LATE_RESPONSES,
    CNT_WIDTH_CHANGES,
    CNT_CYCLES_X4,
    CNT_CYCLES_X2,
    CNT_CYCLES_X1,
    CNT_CYCLES_IDLE,
    CNT_RSP_DROPPED,
    CNT_COUNT
  } counter_e;

  // counters of both nodes and the testbench's own counts beside them
  logic [31:0] counter_base[2][CNT_COUNT];
  longint unsigned expect_base[2][CNT_COUNT];

  function automatic string counter_name(int index);
    counter_e which;
    which = counter_e'(index);
    return which.name();
  endfunction

  function automatic logic [31:0] irq_bit(int unsigned index);
    return 32'd1 << index;
  endfunction

  function automatic bit irq_of(int node);
    return `ACG_TB_NODE_VALUE(node, irq);
  endfunction

  function automatic logic [11:0] log_base(err_class_e log_class);
    return REG_ERR_LOG + 12'(32 * int'(log_class));
  endfunction

  // what the testbench counted for each counter, from the monitors, the channels and the PCS
  function automatic longint unsigned expected_count(int node, counter_e which);
    int peer;
    peer = 1 - node;
    case (which)
      CNT_FLIT_TX_PAYLOAD: return `ACG_TB_NODE_VALUE(node, u_mon_tx.flits_payload) +
          `ACG_TB_NODE_VALUE(node, u_mon_tx.flits_cut);
      CNT_FLIT_TX_CONTROL: return `ACG_TB_NODE_VALUE(node, u_mon_tx.flits_control);
      CNT_FLIT_TX_INIT: return `ACG_TB_NODE_VALUE(node, u_mon_tx.flits_init);
      CNT_FLIT_RX_PAYLOAD: return `ACG_TB_NODE_VALUE(node, u_mon_rx.flits_payload);
      CNT_FLIT_RX_CONTROL: return `ACG_TB_NODE_VALUE(node, u_mon_rx.flits_control);
      CNT_FLIT_RX_INIT: return `ACG_TB_NODE_VALUE(node, u_mon_rx.flits_init);
      // the channel into the peer follows this node's transmit stream
      CNT_REPLAYS: return `ACG_TB_NODE_VALUE(peer, u_chan.replay_runs);
      CNT_NAKS_SENT: return `ACG_TB_NODE_VALUE(peer, u_chan.nak_changes);
      CNT_NAKS_RECEIVED: return `ACG_TB_NODE_VALUE(node, u_chan.nak_changes);
      CNT_CRC_ERRORS: return `ACG_TB_NODE_VALUE(node, u_mon_rx.crc_bad) +
          `ACG_TB_NODE_VALUE(node, u_mon_rx.fec_flits);
      CNT_WIDTH_CHANGES: return `ACG_TB_NODE_VALUE(node, u_pcs.changes);
      CNT_CYCLES_X4: return `ACG_TB_NODE_VALUE(node, u_pcs.lane_cycles[4]);
      CNT_CYCLES_X2: return `ACG_TB_NODE_VALUE(node, u_pcs.lane_cycles[2]);
      CNT_CYCLES_X1: return `ACG_TB_NODE_VALUE(node, u_pcs.lane_cycles[1]);
      CNT_CYCLES_IDLE: return `ACG_TB_NODE_VALUE(node, u_pcs.lane_cycles[0]);
      default: return 0;
    endcase
  endfunction

  task automatic counter_read(int node, counter_e which, output logic [31:0] value);
    logic [31:0] data;
    bit error;
    apb_access(node, 1'b0, REG_COUNTER + 12'(4 * int'(which)), '0, data, error);
    tb_check(!error, $sformatf("node %0d counter %s: PSLVERR", node, counter_name(which)));
    value = data;
  endtask

  // a counter and the testbench's count read together, at a quiet point or within a tolerance
  task automatic counters_snapshot(int node);
    for (int k = 0; k < CNT_COUNT; k++) begin
      expect_base[node][k] = expected_count(node, counter_e'(k));
      counter_read(node, counter_e'(k), counter_base[node][k]);
    end
  endtask

  task automatic counter_check(int node, counter_e which, longint unsigned expected,
                               longint unsigned tolerance, string what);
    logic [31:0] value;
    logic [31:0] grown;
    longint unsigned difference;
    counter_read(node, which, value);
    grown = value - counter_base[node][which];
    difference = longint'(grown) > longint'(expected) ? grown - expected : expected - grown;
    $display("FIGURE counter node %s %s %0d, testbench %0d", node == 0 ? "A" : "B",
             counter_name(which), grown, expected);
    tb_check(difference <= tolerance,
             $sformatf("%s: node %0d counter %s grew by %0d, testbench counted %0d (tolerance %0d)",
                       what, node, counter_name(which), grown, expected, tolerance));
  endtask

  // the counter against the growth of the testbench's own count since the snapshot
  task automatic counter_follows(int node, counter_e which, longint unsigned tolerance,
                                 string what);
    counter_check(node, which, expected_count(node, which) - expect_base[node][which], tolerance,
                  what);
  endtask

  // one interrupt source: set, o_irq only when enabled, a zero written leaves it, a one clears it
  task automatic check_irq_source(int node, int unsigned index, string what);
    logic [31:0] status;
    logic [31:0] enable;
    bit error;
    apb_access(node, 1'b0, REG_IRQ_STATUS, '0, status, error);
    $display("[%0d] %s: node %0d IRQ_STATUS %h", cycle, what, node, status);
    tb_check(!error && status[index], $sformatf("%s: node %0d IRQ_STATUS %h, bit %0d not set",
                                                what, node, status, index));
    if (!status[index]) return;
    apb_read(node, REG_IRQ_ENABLE, enable);
    apb_write(node, REG_IRQ_ENABLE, 32'd0);
    repeat (2) @(posedge clk);
    tb_check(!irq_of(node), $sformatf("%s: node %0d o_irq high with IRQ_ENABLE zero", what, node));
    apb_write(node, REG_IRQ_ENABLE, irq_bit(index));
    repeat (2) @(posedge clk);
    tb_check(irq_of(node), $sformatf("%s: node %0d o_irq low with bit %0d set and enabled", what,
                                     node, index));
    apb_write(node, REG_IRQ_STATUS, 32'd0);
    apb_access(node, 1'b0, REG_IRQ_STATUS, '0, status, error);
    tb_check(status[index], $sformatf("%s: node %0d bit %0d cleared by writing zeros", what, node,
                                      index));
    apb_write(node, REG_IRQ_STATUS, irq_bit(index));
    apb_access(node, 1'b0, REG_IRQ_STATUS, '0, status, error);
    tb_check(!status[index], $sformatf("%s: node %0d bit %0d still set after writing one", what,
                                       node, index));
    repeat (2) @(posedge clk);
    tb_check(!irq_of(node), $sformatf("%s: node %0d o_irq high after the clear", what, node));
    apb_write(node, REG_IRQ_ENABLE, enable);
  endtask

  task automatic irq_must_be_clear(int node, int unsigned index, string what);
    logic [31:0] status;
    bit error;
    apb_access(node, 1'b0, REG_IRQ_STATUS, '0, status, error);
    tb_check(!status[index], $sformatf("%s: node %0d IRQ_STATUS %h, bit %0d must stay clear",
                                       what, node, status, index));
  endtask

  task automatic read_log(int node, err_class_e log_class, output logic [31:0] info,
                          output logic [SLOT_W-1:0] data);
    bit error;
    logic [31:0] value;
    apb_access(node, 1'b0, log_base(log_class), '0, info, error);
    tb_check(!error, $sformatf("node %0d log %s: PSLVERR", node, log_class.name()));
    for (int word = 0; word < 4; word++) begin
      apb_access(node, 1'b0, log_base(log_class) + 12'(4 + 4 * word), '0, value, error);
      tb_check(!error, $sformatf("node %0d log %s data %0d: PSLVERR", node, log_class.name(),
                                 word));
      data[32*word+:32] = value;
    end
  endtask

  // the first report with its count; a cause of 16 or more and a zero mask check nothing
  task automatic check_log(int node, err_class_e log_class, int unsigned count, bit at_least,
                           int unsigned cause, logic [SLOT_W-1:0] mask,
                           logic [SLOT_W-1:0] data_expected, string what);
    logic [31:0] info;
    logic [SLOT_W-1:0] data;
    read_log(node, log_class, info, data);
    $display("FIGURE log node %s %s cause %0d slot %0d count %0d data %h", node == 0 ? "A" : "B",
             log_class.name(), info[3:0], info[11:8], info[31:16], data);
    if (at_least)
      tb_check(info[31:16] >= count, $sformatf("%s: node %0d log %s count %0d, expected at least %0d",
                                               what, node, log_class.name(), info[31:16], count));
    else
      tb_check(info[31:16] == count, $sformatf("%s: node %0d log %s count %0d, expected %0d", what,
                                               node, log_class.name(), info[31:16], count));
    if (cause < 16)
      tb_check(info[3:0] == 4'(cause), $sformatf("%s: node %0d log %s cause %0d, expected %0d",
                                                 what, node, log_class.name(), info[3:0], cause));
    tb_check((data & mask) == (data_expected & mask),
             $sformatf("%s: node %0d log %s data %h, expected %h under mask %h", what, node,
                       log_class.name(), data, data_expected, mask));
    // a write empties this log only
    apb_write(node, log_base(log_class), 32'hFFFF_FFFF);
    read_log(node, log_class, info, data);
    tb_check(info == '0 && data == '0, $sformatf("%s: node %0d log %s holds %h %h after a clear",
                                                 what, node, log_class.name(), info, data));
  endtask

  task automatic log_must_be_empty(int node, err_class_e log_class, string what);
    logic [31:0] info;
    logic [SLOT_W-1:0] data;
    read_log(node, log_class, info, data);
    tb_check(info == '0, $sformatf("%s: node %0d log %s holds %h", what, node, log_class.name(),
                                   info));
  endtask

  // transaction header fields, as the interface specification lays them out
  function automatic logic [SLOT_W-1:0] header_bits(logic vc, logic [OPCODE_W-1:0] opcode,
                                                    int src, int dst, longint unsigned addr);
    logic [SLOT_W-1:0] bits;
    bits = '0;
    bits[0] = vc;
    bits[4:1] = opcode;
    bits[10:5] = 6'(src);
    bits[16:11] = 6'(dst);
    bits[76:29] = 48'(addr);
    return bits;
  endfunction

  localparam logic [SLOT_W-1:0] HEADER_ROUTE_MASK = {51'd0, 48'hFFFF_FFFF_FFFF, 12'd0, 17'h1_FFFF};
  localparam logic [SLOT_W-1:0] HEADER_TAG_MASK = {99'd0, 9'h1FF, 17'd0};

  task automatic quiet(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic single_read(int node, int unsigned id, longint unsigned addr, bit may_fail,
                             output acg_tb_txn txn);
    txn = `ACG_TB_NODE_VALUE(node, u_mgr.make_read(id, addr, 1, 7, BURST_INCR));
    txn.may_fail = may_fail;
    issue(node, txn);
  endtask

  task automatic single_write(int node, int unsigned id, longint unsigned addr, bit may_fail,
                              output acg_tb_txn txn);
    txn = `ACG_TB_NODE_VALUE(node, u_mgr.make_write(id, addr, 1, 7, BURST_INCR, 0));
    txn.may_fail = may_fail;
    issue(node, txn);
  endtask

  task automatic wait_hits(int into, int unsigned hits, longint unsigned limit, string what);
    longint unsigned start;
    start = cycle;
    while (`ACG_TB_NODE_VALUE(into, u_chan.directive_hits) < hits && cycle - start < limit)
      @(posedge clk);
    tb_check(`ACG_TB_NODE_VALUE(into, u_chan.directive_hits) >= hits,
             $sformatf("%s: the aimed impairment into node %0d never met its flit", what, into));
  endtask

  // a CRC error, an FEC-flagged flit and a lost flit from node A under traffic
  task automatic test_csr_crc_nak();
    logic [SLOT_W-1:0] crc_header;
    logic [SLOT_W-1:0] fec_header;
    logic [SLOT_W-1:0] gap_header;
    int unsigned naks_before;
    int unsigned crc_before;
    logic [NAK_W-1:0] nak_count;
    quiet(3000);
    counters_snapshot(0);
    counters_snapshot(1);
    naks_before = g_node[0].u_chan.nak_changes;
    crc_before = g_node[1].u_mon_rx.crc_bad + g_node[1].u_mon_rx.fec_flits;
    traffic_stop = 0;
    fork
      full_traffic(0, 50);
      begin
        quiet(2000);
        nak_count = g_node[0].u_chan.nak_last;
        g_node[1].u_chan.add_corrupt(g_node[1].u_chan.seq_newest + 12'd30, 0, 1);
        wait_hits(1, 1, 20000, "crc_nak");
        crc_header = g_node[1].u_chan.hit_header;
        while (g_node[1].u_chan.after_hit_wanted) @(posedge clk);
        gap_header = g_node[1].u_chan.after_hit_header;
        quiet(3000);
        g_node[1].u_chan.add_fec(g_node[1].u_chan.seq_newest + 12'd30, 0, 1);
        wait_hits(1, 2, 20000, "crc_nak");
        fec_header = g_node[1].u_chan.hit_header;
        quiet(3000);
        g_node[1].u_chan.add_drop(g_node[1].u_chan.seq_newest + 12'd30, 0, 1);
        wait_hits(1, 3, 20000, "crc_nak");
        quiet(3000);
        traffic_stop = 1;
      end
    join
    wait_idle(0, 40000);
    quiet(3000);
    report_channels();

    // node B discarded two flits and sent one nak for each of the three gaps
    tb_check(g_node[1].u_mon_rx.crc_bad + g_node[1].u_mon_rx.fec_flits - crc_before == 2,
             "crc_nak: the receive monitor did not see exactly two damaged flits");
    check_irq_source(1, IRQ_CRC_ERROR, "crc_nak");
    check_irq_source(1, IRQ_NAK, "crc_nak");
    check_log(1, ERR_CRC, 2, 0, CAUSE_CRC_BAD, '1, crc_header, "crc_nak");
    tb_check(fec_header != crc_header, "crc_nak: the FEC flit was the damaged one");
    // the gap is seen on the next payload flit after the damaged one
    check_log(1, ERR_NAK, g_node[0].u_chan.nak_changes - naks_before, 0, CAUSE_NAK_GAP,
              NAK_RECORD_MASK, nak_record(crc_header[13:2], gap_header[13:2], nak_count + 1'b1),
              "crc_nak");
    tb_check(g_node[0].u_chan.nak_changes - naks_before == 3,
             $sformatf("crc_nak: node B changed its nak count %0d times for three gaps",
                       g_node[0].u_chan.nak_changes - naks_before));
    counter_follows(1, CNT_CRC_ERRORS, 0, "crc_nak");
    counter_follows(1, CNT_NAKS_SENT, 0, "crc_nak");
    counter_follows(0, CNT_NAKS_RECEIVED, 0, "crc_nak");
    counter_follows(0, CNT_REPLAYS, 0, "crc_nak");
    counter_follows(1, CNT_FLIT_RX_PAYLOAD, 0, "crc_nak");
    counter_follows(0, CNT_FLIT_TX_PAYLOAD, 0, "crc_nak");

    // an FEC flag alone is a CRC-class report of its own cause
    g_node[1].u_chan.add_fec(g_node[1].u_chan.seq_newest + 12'd1, 0, 1);
    fork
      for (int i = 0; i < 8; i++) begin
        acg_tb_txn txn;
        single_read(0, i, REMOTE_BASE[1] + 64'h100 * i, 0, txn);
      end
    join
    wait_idle(0, 40000);
    quiet(3000);
    check_log(1, ERR_CRC, 1, 0, CAUSE_CRC_FEC, '1, g_node[1].u_chan.hit_header, "crc_nak fec");
    log_must_be_empty(0, ERR_CRC, "crc_nak");
    log_must_be_empty(0, ERR_NAK, "crc_nak");
    irq_must_be_clear(0, IRQ_CRC_ERROR, "crc_nak");
  endtask

  // every flit, nak, replay and error counter against the monitors and channels at quiet points
  task automatic test_csr_counters();
    int unsigned tolerance;
    knobs_set_by_test(test_label, "flip drop dup");
    link_knobs();
    quiet(3000);
    counters_snapshot(0);
    counters_snapshot(1);
    // node A's flits are damaged, dropped and duplicated, node B's only duplicated
    g_node[1].u_chan.flip_pct = plusarg_int("into_b_flip", 2);
    g_node[1].u_chan.drop_pct = plusarg_int("into_b_drop", 1);
    g_node[1].u_chan.dup_pct = plusarg_int("into_b_dup", 1);
    g_node[0].u_chan.dup_pct = plusarg_int("into_a_dup", 1);
    traffic_both(plusarg_int("traffic", 400));
    wait_idle(0, 60000);
    wait_idle(1, 60000);
    g_node[1].u_chan.flip_pct = 0;
    g_node[1].u_chan.drop_pct = 0;
    g_node[1].u_chan.dup_pct = 0;
    g_node[0].u_chan.dup_pct = 0;
    quiet(4000);
    report_channels();
    tb_check(g_node[1].u_chan.flits_flipped != 0 && g_node[1].u_chan.flits_dropped != 0 &&
             g_node[1].u_chan.flits_duplicated != 0 && g_node[0].u_chan.flits_duplicated != 0,
             "counters: an impairment never happened");
    // the width counters run all the time, so they are compared within a few cycles
    tolerance = plusarg_int("cycle_tolerance", 16);
    for (int node = 0; node < 2; node++) begin
      for (int k = 0; k < CNT_COUNT; k++) begin
        counter_e which;
        which = counter_e'(k);
        if (which >= CNT_CYCLES_X4 && which <= CNT_CYCLES_IDLE)
          counter_follows(node, which, tolerance, "counters");
        else if (which == CNT_TIMEOUTS || which == CNT_LATE_RESPONSES || which == CNT_RSP_DROPPED)
          counter_check(node, which, 0, 0, "counters");
        else counter_follows(node, which, 0, "counters");
      end
    end

    // a write clears one counter only
    for (int node = 0; node < 2; node++) begin
      logic [31:0] previous;
      logic [31:0] later;
      logic [31:0] other;
      counter_read(node, CNT_FLIT_RX_PAYLOAD, other);
      counter_read(node, CNT_FLIT_TX_PAYLOAD, previous);
      apb_write(node, REG_COUNTER + 12'(4 * CNT_FLIT_TX_PAYLOAD), 32'h1234_5678);
      counter_read(node, CNT_FLIT_TX_PAYLOAD, later);
      tb_check(previous != 0 && later == 0,
               $sformatf("counters: node %0d FLIT_TX_PAYLOAD %0d, then %0d after a write", node,
                         previous, later));
      counter_read(node, CNT_FLIT_RX_PAYLOAD, later);
      tb_check(later == other, $sformatf("counters: node %0d FLIT_RX_PAYLOAD %0d changed to %0d by the clear of another counter",
                                         node, other, later));
      apb_write(node, REG_COUNTER + 12'(4 * CNT_CYCLES_X4), 32'd0);
      counter_read(node, CNT_CYCLES_X4, later);
      tb_check(later < tolerance, $sformatf("counters: node %0d CYCLES_X4 %0d soon after a clear",
                                            node, later));
    end
    // clears and counts continue
    counters_snapshot(0);
    counters_snapshot(1);
    traffic_both(40);
    wait_idle(0, 40000);
    wait_idle(1, 40000);
    quiet(3000);
    for (int node = 0; node < 2; node++) begin
      counter_follows(node, CNT_FLIT_TX_PAYLOAD, 0, "counters after clear");
      counter_follows(node, CNT_FLIT_RX_PAYLOAD, 0, "counters after clear");
      counter_follows(node, CNT_CYCLES_X4, tolerance, "counters after clear");
    end
  endtask

  // APB accesses in the first cycle after each reset, one node at a time and both together
  task automatic first_cycle_access(int node, bit write, logic [11:0] addr, logic [31:0] wdata,
                                    logic [31:0] expected, string what);
    logic [31:0] value;
    bit error;
    pause_poll(node);
    fork
      hold_reset(node != 1, node != 0, 16);
    join
    // hold_reset returns on the releasing edge, so the setup phase is the first cycle
    apb_access(node, write, addr, wdata, value, error);
    if (!write)
      tb_check(value == expected && !error,
               $sformatf("%s: node %0d read of %h in the first cycle after reset gave %h error %0d, expected %h",
                         what, node, addr, value, error, expected));
    else tb_check(!error, $sformatf("%s: node %0d write of %h in the first cycle after reset: PSLVERR",
                                    what, node, addr));
    resume_poll(node);
  endtask

  task automatic test_csr_first_access();
    int unsigned rises[2];
    logic [31:0] value;
    watch_links();
    traffic_both(40);
    wait_idle(0, 20000);
    wait_idle(1, 20000);
    quiet(2000);
    for (int node = 0; node < 2; node++) begin
      int peer;
      peer = 1 - node;
      rises[0] = link_rises[0];
      rises[1] = link_rises[1];
      model.clear_windows(node);
      first_cycle_access(node, 1'b0, REG_ID, '0, ID_VALUE, "first_access");
      first_cycle_access(node, 1'b0, REG_COUNTER + 12'(4 * CNT_FLIT_TX_PAYLOAD), '0, 32'd0,
                         "first_access");
      first_cycle_access(node, 1'b0, log_base(ERR_LINK_DOWN), '0, 32'd0, "first_access");
      first_cycle_access(node, 1'b1, REG_IRQ_ENABLE, 32'hFFFF_FFFF, '0, "first_access");
      apb_read(node, REG_IRQ_ENABLE, value);
      tb_check(value == IRQ_ENABLE_MASK,
               $sformatf("first_access: node %0d IRQ_ENABLE %h after a write of all ones in the first cycle",
                         node, value));
      program_node(node);
      wait_relink(rises[0], rises[1], 40000, "first_access");
      // the peer saw a new epoch, took the link down and logged why
      // a peer reset sets PEER_RESET rather than LINK_DOWN, and is logged as a link down
      check_irq_source(peer, IRQ_PEER_RESET, "first_access");
      irq_must_be_clear(peer, IRQ_LINK_DOWN, "first_access");
      check_log(peer, ERR_LINK_DOWN, 1, 0, CAUSE_DOWN_PEER_RESET, '0, '0, "first_access");
      irq_must_be_clear(node, IRQ_PEER_RESET, "first_access");
    end

    // both nodes together
    rises[0] = link_rises[0];
    rises[1] = link_rises[1];
    model.clear_windows(0);
    model.clear_windows(1);
    pause_poll(0);
    pause_poll(1);
    fork
      hold_reset(1, 1, 16);
    join
    fork
      begin
        logic [31:0] data;
        bit error;
        apb_access(0, 1'b0, REG_ID, '0, data, error);
        tb_check(data == ID_VALUE && !error, "first_access: node A ID after a reset of both");
      end
      begin
        logic [31:0] data;
        bit error;
        apb_access(1, 1'b0, log_base(ERR_CRC), '0, data, error);
        tb_check(data == 0 && !error, "first_access: node B CRC log after a reset of both");
      end
    join
    resume_poll(0);
    resume_poll(1);
    fork
      program_node(0);
      program_node(1);
    join
    wait_relink(rises[0], rises[1], 40000, "first_access both");
    stop_watching();
    traffic_both(100);
  endtask

  // node A's flits are all lost, its replays run out and it takes the link down
  task automatic test_csr_link_down();
    int unsigned rises[2];
    int unsigned falls;
    int unsigned replays_before;
    longint unsigned start;
    counters_snapshot(0);
    watch_links();
    apb_write(0, REG_REPLAY_LIMIT, plusarg_int("replay_limit", 2));
    rises[0] = link_rises[0];
    rises[1] = link_rises[1];
    falls = link_falls[0];
    replays_before = g_node[1].u_chan.replay_runs;
    fault_begin(0);
    fault_begin(1);
    g_node[1].u_chan.blackout = 1;
    for (int i = 0; i < 8; i++) begin
      acg_tb_txn txn;
      single_read(0, i, REMOTE_BASE[1] + 64'h100 * i, 1, txn);
    end
    start = cycle;
    while (link_falls[0] == falls && cycle - start < 40000) @(posedge clk);
    tb_check(link_falls[0] != falls, "link_down: node A never took the link down");
    $display("[%0d] link_down: node A down after %0d cycles of lost flits", cycle, cycle - start);
    g_node[1].u_chan.blackout = 0;
    wait_relink(rises[0], rises[1], 40000, "link_down");
    wait_idle(0, 40000);
    fault_end(0);
    fault_end(1);
    stop_watching();
    quiet(3000);
    report_channels();
    check_irq_source(0, IRQ_REPLAY_LIMIT, "link_down");
    check_irq_source(0, IRQ_LINK_DOWN, "link_down");
    check_irq_source(1, IRQ_PEER_RESET, "link_down");
    irq_must_be_clear(1, IRQ_LINK_DOWN, "link_down");
    check_log(0, ERR_REPLAY_LIMIT, 1, 0, CAUSE_DOWN_REPLAY_LIMIT, '0, '0, "link_down");
    check_log(0, ERR_LINK_DOWN, 1, 0, CAUSE_DOWN_REPLAY_LIMIT, '0, '0, "link_down");
    check_log(1, ERR_LINK_DOWN, 1, 0, CAUSE_DOWN_PEER_RESET, '0, '0, "link_down");
    tb_check(g_node[1].u_chan.replay_runs - replays_before >= plusarg_int("replay_limit", 2),
             $sformatf("link_down: node A replayed %0d times before going down",
                       g_node[1].u_chan.replay_runs - replays_before));
    counter_follows(0, CNT_REPLAYS, 0, "link_down");
    irq_allowed[0] = LINK_FAULT_SIDE_EFFECTS;
    irq_allowed[1] = LINK_FAULT_SIDE_EFFECTS;
    traffic_both(100);
  endtask

  // responses arrive after their tags timed out, with both logs and counters
  task automatic test_csr_timeout();
    acg_tb_txn late[$];
    int unsigned count;
    int unsigned responses_before;
    longint unsigned start;
    logic [SLOT_W-1:0] expected;
    int unsigned first_tag;
    knobs_set_by_test(test_label, "mem_lat_min mem_lat_max");
    count = plusarg_int("late", 8);
    quiet(1000);
    counters_snapshot(0);
    apb_write(0, REG_TAG_TIMEOUT, 1);
    g_node[1].u_mem.latency_min = 3000;
    g_node[1].u_mem.latency_max = 3000;
    responses_before = g_node[0].u_chan.response_headers;
    hdr_events = {};
    record_headers = 1;
    for (int i = 0; i < int'(count); i++) begin
      acg_tb_txn txn;
      if (i % 2 == 0) txn = g_node[0].u_mgr.make_read(i, REMOTE_BASE[1] + 64'h8000 + 64'h100 * i,
                                                      1, 7, BURST_INCR);
      else txn = g_node[0].u_mgr.make_write(i, REMOTE_BASE[1] + 64'h8000 + 64'h100 * i, 1, 7,
                                           BURST_INCR, 0);
      txn.must_fail = 1;
      late.push_back(txn);
      issue(0, txn);
      // the scanner takes up to 772 cycles to find an expired tag, so requests this far apart
      // time out in the order they were sent
      quiet(plusarg_int("late_gap", 1100));
    end
    wait_idle(0, 20000);
    start = cycle;
    while (g_node[0].u_chan.response_headers - responses_before < count && cycle - start < 20000)
      @(posedge clk);
    quiet(1000);
    g_node[1].u_mem.latency_min = 10;
    g_node[1].u_mem.latency_max = 60;
    apb_write(0, REG_TAG_TIMEOUT, 0);
    check_irq_source(0, IRQ_TAG_TIMEOUT, "timeout");
    check_irq_source(0, IRQ_LATE_RESPONSE, "timeout");
    record_headers = 0;
    first_tag = NUM_TAGS;
    foreach (hdr_events[k])
      if (first_tag == NUM_TAGS && hdr_events[k].monitor == 0 && hdr_events[k].opcode == OP_READ &&
          hdr_events[k].addr == ADDR_W'(late[0].addr))
        first_tag = hdr_events[k].tag;
    hdr_events = {};
    tb_check(first_tag < NUM_TAGS, "timeout: the first request was not seen on the link");
    check_log(0, ERR_TIMEOUT, count, 0, CAUSE_TIMEOUT, TIMEOUT_RECORD_MASK,
              timeout_record(first_tag, node_ids[1], late[0]), "timeout");
    expected = header_bits(VC_RSP, OP_READ_RESP, node_ids[1], node_ids[0], late[0].addr);
    expected[25:17] = TAG_W'(first_tag);
    check_log(0, ERR_LATE_RSP, count, 0, CAUSE_LATE, HEADER_ROUTE_MASK | HEADER_TAG_MASK, expected,
              "timeout");
    counter_check(0, CNT_TIMEOUTS, count, 0, "timeout");
    counter_check(0, CNT_LATE_RESPONSES, count, 0, "timeout");
    log_must_be_empty(1, ERR_TIMEOUT, "timeout");
    traffic_both(100);
  endtask

  // a flit that breaks the slot rules takes the link down, with the cause in the logs
  task automatic test_csr_malformed();
    int unsigned rises[2];
    watch_links();
    fork
      traffic_both(plusarg_int("traffic", 300));
      begin
        quiet(2000);
        fault_begin(0);
        fault_begin(1);
        rises[0] = link_rises[0];
        rises[1] = link_rises[1];
        g_node[1].u_chan.malform_after = 2;
        g_node[1].u_chan.malform_vc = 0;
        g_node[1].u_chan.malform_mode = 1;
        while (g_node[1].u_chan.malformed_count == 0) @(posedge clk);
        wait_relink(rises[0], rises[1], 40000, "malformed");
        fault_end(0);
        fault_end(1);
      end
    join
    wait_idle(0, 60000);
    wait_idle(1, 60000);
    stop_watching();
    quiet(2000);
    check_irq_source(1, IRQ_MALFORMED, "malformed");
    check_irq_source(1, IRQ_LINK_DOWN, "malformed");
    check_irq_source(0, IRQ_PEER_RESET, "malformed");
    check_log(1, ERR_MALFORMED, 1, 0, g_node[1].u_chan.expect_cause, '1,
              g_node[1].u_chan.expect_data, "malformed");
    check_log(1, ERR_LINK_DOWN, 1, 0, CAUSE_DOWN_PROTOCOL, '0, '0, "malformed");
    irq_must_be_clear(0, IRQ_LINK_DOWN, "malformed");
    check_log(0, ERR_LINK_DOWN, 1, 0, CAUSE_DOWN_PEER_RESET, '0, '0, "malformed");
    irq_allowed[0] = LINK_FAULT_SIDE_EFFECTS;
    irq_allowed[1] = LINK_FAULT_SIDE_EFFECTS;
  endtask

  // node A's reads wait at node B behind an admission limit of 1 and a hold limit of 4
  bit admit_watch;
  longint unsigned admit_held_cycles;
  int unsigned admit_arrived;
  int unsigned admit_issued;
  int unsigned admit_done;
  int unsigned admit_seen_events;

  always @(posedge clk) begin
    if (admit_watch) begin
      while (admit_seen_events < hdr_events.size()) begin
        if (hdr_events[admit_seen_events].monitor == 3 &&
            hdr_events[admit_seen_events].opcode == OP_READ)
          admit_arrived++;
        admit_seen_events++;
      end
      if (g_node[1].m_arvalid && g_node[1].m_arready) admit_issued++;
      if (g_node[1].m_rvalid && g_node[1].m_rready && g_node[1].m_rlast) admit_done++;
      if (admit_arrived > admit_issued && admit_issued > admit_done) admit_held_cycles++;
    end
  end

  task automatic test_csr_admit_hold();
    int unsigned reads;
    int unsigned latency;
    logic [31:0] stall;
    logic [31:0] other;
    longint unsigned tolerance;
    knobs_set_by_test(test_label, "mem_lat_min mem_lat_max");
    reads = plusarg_int("reads", 32);
    latency = plusarg_int("slow_latency", 300);
    quiet(1000);
    apb_write(1, REG_ADMIT_LIMIT + 12'(4 * node_ids[0]), 1);
    apb_write(1, REG_HOLD_LIMIT + 12'(4 * node_ids[0]), {8'd0, 8'd2, 6'd0, 10'd4});
    apb_write(1, REG_ADMIT_STALL + 12'(4 * node_ids[0]), 0);
    apb_read(1, REG_ADMIT_STALL + 12'(4 * node_ids[0]), stall);
    tb_check(stall == 0, $sformatf("admit_hold: ADMIT_STALL %0d with nothing waiting", stall));
    g_node[1].u_mem.latency_min = latency;
    g_node[1].u_mem.latency_max = latency;
    admit_held_cycles = 0;
    admit_arrived = 0;
    admit_issued = 0;
    admit_done = 0;
    hdr_events = {};
    admit_seen_events = 0;
    record_headers = 1;
    admit_watch = 1;
    for (int i = 0; i < int'(reads); i++) begin
      acg_tb_txn txn;
      single_read(0, i % 16, REMOTE_BASE[1] + 64'h100 * i, 0, txn);
    end
    wait_idle(0, 100000);
    quiet(200);
    admit_watch = 0;
    record_headers = 0;
    apb_read(1, REG_ADMIT_STALL + 12'(4 * node_ids[0]), stall);
    // the completer sees a request a few cycles after its flit and frees its slot a few cycles
    // after the last R beat, so each request may shift the count by a few cycles
    tolerance = 16 * reads;
    $display("FIGURE admit_stall node B source %0d: counter %0d, held at the ports %0d (%0d reads, latency %0d)",
             node_ids[0], stall, admit_held_cycles, reads, latency);
    tb_check(admit_issued == reads && admit_done == reads,
             $sformatf("admit_hold: %0d reads issued and %0d finished at node B's memory",
                       admit_issued, admit_done));
    tb_check(admit_held_cycles > longint'(reads - 1) * latency / 2,
             "admit_hold: the admission limit did not hold the source");
    tb_check(longint'(stall) + tolerance >= admit_held_cycles && stall <= admit_held_cycles + tolerance,
             $sformatf("admit_hold: ADMIT_STALL %0d, held %0d cycles at the ports (tolerance %0d)",
                       stall, admit_held_cycles, tolerance));
    apb_read(1, REG_ADMIT_STALL + 12'(4 * node_ids[1]), other);
    tb_check(other == 0, $sformatf("admit_hold: ADMIT_STALL of source %0d is %0d", node_ids[1],
                                   other));
    apb_read(1, REG_ADMIT_STALL, other);
    tb_check(other == 0 || node_ids[0] == 0,
             $sformatf("admit_hold: ADMIT_STALL of source 0 is %0d", other));
    apb_read(0, REG_ADMIT_STALL + 12'(4 * node_ids[1]), other);
    tb_check(other == 0, $sformatf("admit_hold: node A ADMIT_STALL of source %0d is %0d",
                                   node_ids[1], other));
    apb_write(1, REG_ADMIT_STALL + 12'(4 * node_ids[0]), 32'hFFFF_FFFF);
    apb_read(1, REG_ADMIT_STALL + 12'(4 * node_ids[0]), stall);
    tb_check(stall == 0, $sformatf("admit_hold: ADMIT_STALL %0d after a clear", stall));
    check_irq_source(1, IRQ_HOLD_EXCESS, "admit_hold");
    irq_must_be_clear(0, IRQ_HOLD_EXCESS, "admit_hold");
    apb_write(1, REG_ADMIT_LIMIT + 12'(4 * node_ids[0]), 128);
    apb_write(1, REG_HOLD_LIMIT + 12'(4 * node_ids[0]), {8'd0, 8'd128, 6'd0, 10'd512});
    g_node[1].u_mem.latency_min = 10;
    g_node[1].u_mem.latency_max = 60;
    traffic_both(100);
  endtask

  // window misses at node A's subordinate, then requests that node B's completer must refuse
  // because a window of node A names another node
  localparam int OTHER_NODE = 33;
  // length, has_mask, and the response and reserved fields, which the log gives as zero
  localparam logic [SLOT_W-1:0] DECERR_HEADER_MASK = {22'h3F_FFFF, 2'd3, 9'd0, 1'b1, 1'b0, 8'd0,
                                                     8'hFF, 77'd0};

  task automatic test_csr_decerr();
    acg_tb_txn first;
    acg_tb_txn txn;
    longint unsigned page;
    longint unsigned mask;
    logic [SLOT_W-1:0] expected;
    first = g_node[0].u_mgr.make_read(3, MISS_BASE + 64'h40, 2, 5, BURST_INCR);
    issue(0, first);
    wait_idle(0, 20000);
    txn = g_node[0].u_mgr.make_write(4, MISS_BASE + 64'h2000, 1, 7, BURST_INCR, 0);
    issue(0, txn);
    wait_idle(0, 20000);
    quiet(200);
    check_irq_source(0, IRQ_DECERR, "decerr miss");
    check_log(0, ERR_DECERR, 2, 0, CAUSE_DECERR_MISS, AXI_RECORD_MASK, axi_record(first),
              "decerr miss");
    irq_must_be_clear(1, IRQ_DECERR, "decerr miss");

    // window 1 of node A sends to node 33, which node B is not
    page = DISABLED_BASE >> WINDOW_LSB;
    mask = ~((REGION_BYTES >> WINDOW_LSB) - 1) & 64'hF_FFFF_FFFF;
    g_node[0].u_mon_tx.dst_id = -1;
    apb_write(0, REG_WINDOW + 12'h14, {1'b1, 17'd0, 6'(OTHER_NODE), 4'd0, page[35:32]});
    model.set_window(0, 1, 1, page, mask, OTHER_NODE);
    first = g_node[0].u_mgr.make_read(5, DISABLED_BASE + 64'h300, 1, 7, BURST_INCR);
    issue(0, first);
    wait_idle(0, 20000);
    txn = g_node[0].u_mgr.make_write(6, DISABLED_BASE + 64'h500, 1, 7, BURST_INCR, 0);
    issue(0, txn);
    wait_idle(0, 20000);
    quiet(500);
    apb_write(0, REG_WINDOW + 12'h14, {18'd0, 6'(node_ids[1]), 4'd0, page[35:32]});
    model.set_window(0, 1, 0, page, mask, node_ids[1]);
    g_node[0].u_mon_tx.dst_id = node_ids[1];
    tb_check(first.rresp.size() == 2 && first.rresp[0] == RESP_DECERR,
             "decerr: the read to another node was not answered DECERR");
    check_irq_source(1, IRQ_DECERR, "decerr node");
    expected = header_bits(VC_REQ, OP_READ, node_ids[0], OTHER_NODE, first.addr);
    expected[84:77] = 8'd255;
    check_log(1, ERR_DECERR, 2, 0, CAUSE_DECERR_NODE, HEADER_ROUTE_MASK | DECERR_HEADER_MASK,
              expected, "decerr node");
    // passing a remote DECERR on is not generating one
    irq_must_be_clear(0, IRQ_DECERR, "decerr node");
    traffic_both(100);
  endtask

  // the request that node A's window 1 sends to OTHER_NODE, as node B's DECERR log gives it
  function automatic logic [SLOT_W-1:0] other_node_header(longint unsigned addr);
    logic [SLOT_W-1:0] header;
    header = header_bits(VC_REQ, OP_READ, node_ids[0], OTHER_NODE, addr);
    header[84:77] = 8'd255;
    return header;
  endfunction

  // node A sends 256-byte reads to OTHER_NODE through its window 1 while node B's own manager
  // reads where no window hits, so that both sources of node B report DECERR in the same cycles
  task automatic decerr_streams(int unsigned count, longint unsigned offset,
                                output acg_tb_txn misses[$], output acg_tb_txn requests[$]);
    int unsigned arrived;
    misses = {};
    requests = {};
    arrived = 0;
    fork
      for (int unsigned i = 0; i < count; i++) begin
        acg_tb_txn txn;
        txn = g_node[0].u_mgr.make_read(i % 16, DISABLED_BASE + offset + 64'h100 * i, 1, 7,
                                        BURST_INCR);
        requests.push_back(txn);
        issue(0, txn);
      end
      begin
        // the misses start once the first request has reached node B
        while (arrived == 0) begin
          @(posedge clk);
          foreach (hdr_events[k])
            if (hdr_events[k].monitor == 3 && hdr_events[k].opcode == OP_READ) arrived++;
        end
        for (int unsigned i = 0; i < count; i++) begin
          acg_tb_txn txn;
          txn = g_node[1].u_mgr.make_read(16 + i % 16, MISS_BASE + offset + 64'h100 * i, 0, 7,
                                          BURST_INCR);
          misses.push_back(txn);
          issue(1, txn);
        end
      end
    join
    wait_idle(0, 40000);
    wait_idle(1, 40000);
  endtask

  // Each source reports a fixed number of cycles after its port event, and these delays differ
  // by far less than DECERR_SLACK cycles. More port events in the common span than the span has
  // cycles, with that slack, then put both reports in one cycle at least once.
  localparam int unsigned DECERR_SLACK = 64;

  task automatic check_decerr_overlap(acg_tb_txn misses[$], longint unsigned since, string what);
    longint unsigned arrivals[$];
    longint unsigned first;
    longint unsigned last;
    int unsigned events;
    foreach (hdr_events[k])
      if (hdr_events[k].monitor == 3 && hdr_events[k].opcode == OP_READ &&
          hdr_events[k].cycle >= since)
        arrivals.push_back(hdr_events[k].cycle);
    tb_check(arrivals.size() != 0 && misses.size() != 0, $sformatf("%s: no event seen", what));
    if (arrivals.size() == 0 || misses.size() == 0) return;
    first = arrivals[0] > misses[0].t_accept ? arrivals[0] : misses[0].t_accept;
    last = arrivals[$] < misses[$].t_accept ? arrivals[$] : misses[$].t_accept;
    events = 0;
    foreach (arrivals[k]) if (arrivals[k] >= first && arrivals[k] <= last) events++;
    foreach (misses[k]) if (misses[k].t_accept >= first && misses[k].t_accept <= last) events++;
    $display("FIGURE decerr_overlap %s: %0d requests in and %0d misses accepted, %0d of them in the %0d common cycles",
             what, arrivals.size(), misses.size(), events, last - first + 1);
    tb_check(last > first && events > last - first + 1 + 2 * DECERR_SLACK,
             $sformatf("%s: %0d events in %0d common cycles cannot force a shared cycle", what,
                       events, last - first + 1));
  endtask

  // window misses at node B's subordinate and requests to another node at node B's completer
  // meet in the same cycles; the DECERR log counts every report and keeps one
  task automatic test_csr_decerr_same_cycle();
    int unsigned count;
    longint unsigned page;
    longint unsigned mask;
    longint unsigned since;
    acg_tb_txn first;
    acg_tb_txn misses[$];
    acg_tb_txn requests[$];
    logic [31:0] info;
    logic [SLOT_W-1:0] data;
    bit matched;
    count = plusarg_int("reports", 1000);
    page = DISABLED_BASE >> WINDOW_LSB;
    mask = ~((REGION_BYTES >> WINDOW_LSB) - 1) & 64'hF_FFFF_FFFF;
    g_node[0].u_mon_tx.dst_id = -1;
    apb_write(0, REG_WINDOW + 12'h14, {1'b1, 17'd0, 6'(OTHER_NODE), 4'd0, page[35:32]});
    model.set_window(0, 1, 1, page, mask, OTHER_NODE);
    apb_write(1, log_base(ERR_DECERR), 32'd0);
    hdr_events = {};
    record_headers = 1;

    // a lone miss first, so that the first report is known
    first = g_node[1].u_mgr.make_read(2, MISS_BASE + 64'h80, 0, 7, BURST_INCR);
    issue(1, first);
    wait_idle(1, 20000);
    quiet(200);
    since = cycle;
    decerr_streams(count, 64'h0, misses, requests);
    quiet(500);
    check_decerr_overlap(misses, since, "decerr_same_cycle");
    tb_check(misses.size() == count && requests.size() == count,
             "decerr_same_cycle: not every request was made");
    foreach (requests[k])
      tb_check(requests[k].rresp.size() != 0 && requests[k].rresp[0] == RESP_DECERR,
               $sformatf("decerr_same_cycle: request %0d to another node not answered DECERR", k));
    check_irq_source(1, IRQ_DECERR, "decerr_same_cycle");
    check_log(1, ERR_DECERR, 1 + 2 * count, 0, CAUSE_DECERR_MISS, AXI_RECORD_MASK,
              axi_record(first), "decerr_same_cycle");

    // the log emptied while both sources report, so that its first entry comes from a shared
    // cycle; either report may be kept, but only one, whole
    hdr_events = {};
    since = cycle;
    fork
      decerr_streams(count / 4, 64'h10_0000, misses, requests);
      begin
        while (g_node[1].u_mgr.decerr_count < count + 1 + count / 8) @(posedge clk);
        apb_write(1, log_base(ERR_DECERR), 32'd0);
      end
    join
    quiet(500);
    check_decerr_overlap(misses, since, "decerr_same_cycle_clear");
    read_log(1, ERR_DECERR, info, data);
    $display("FIGURE log node B DECERR after the clear: cause %0d count %0d data %h", info[3:0],
             info[31:16], data);
    matched = 0;
    if (info[3:0] == 4'(CAUSE_DECERR_MISS))
      foreach (misses[k])
        if ((data & AXI_RECORD_MASK) == (axi_record(misses[k]) & AXI_RECORD_MASK)) matched = 1;
    if (info[3:0] == 4'(CAUSE_DECERR_NODE))
      foreach (requests[k])
        if ((data & (HEADER_ROUTE_MASK | DECERR_HEADER_MASK)) ==
            (other_node_header(requests[k].addr) & (HEADER_ROUTE_MASK | DECERR_HEADER_MASK)))
          matched = 1;
    tb_check(info[31:16] != 0 && matched,
             $sformatf("decerr_same_cycle: log after the clear holds cause %0d data %h, not one of the reports",
                       info[3:0], data));
    apb_write(1, log_base(ERR_DECERR), 32'd0);

    record_headers = 0;
    apb_write(0, REG_WINDOW + 12'h14, {18'd0, 6'(node_ids[1]), 4'd0, page[35:32]});
    model.set_window(0, 1, 0, page, mask, node_ids[1]);
    g_node[0].u_mon_tx.dst_id = node_ids[1];
    traffic_both(100);
  endtask

  // a read request from node A reaches node B with an opcode outside the request set
  task automatic test_csr_slverr();
    logic [SLOT_W-1:0] expected;
    fault_begin(0);
    fork
      traffic_both(plusarg_int("traffic", 100));
      begin
        quiet(500);
        g_node[1].u_chan.malform_after = 1;
        g_node[1].u_chan.malform_opcode = plusarg_int("bad_opcode", 6);
        g_node[1].u_chan.malform_mode = 5;
        // reads of node A's own until one of them has been altered
        for (int i = 0; i < 64 && g_node[1].u_chan.malformed_count == 0; i++) begin
          acg_tb_txn txn;
          single_read(0, 16 + i % 8, REMOTE_BASE[1] + 64'hA000 + 64'h100 * i, 1, txn);
          quiet(40);
        end
        tb_check(g_node[1].u_chan.malformed_count != 0, "slverr: no read request was altered");
        g_node[1].u_chan.malform_mode = 0;
        expected = g_node[1].u_chan.expect_data;
        $display("[%0d] slverr: request tag %0d to %h sent with opcode %h", cycle,
                 g_node[1].u_chan.malformed_owner.tag, g_node[1].u_chan.malformed_owner.addr,
                 g_node[1].u_chan.malformed_owner.opcode);
      end
    join
    wait_idle(0, 40000);
    wait_idle(1, 40000);
    fault_end(0);
    quiet(1000);
    tb_check(g_node[0].u_mgr.slverr_count != 0, "slverr: no request of node A answered SLVERR");
    check_irq_source(1, IRQ_SLVERR, "slverr");
    check_log(1, ERR_SLVERR, 1, 0, CAUSE_SLVERR_ILLEGAL, '1, expected, "slverr");
    irq_must_be_clear(1, IRQ_MALFORMED, "slverr");
    irq_must_be_clear(1, IRQ_LINK_DOWN, "slverr");
    irq_must_be_clear(0, IRQ_SLVERR, "slverr");
    log_must_be_empty(1, ERR_MALFORMED, "slverr");
  endtask

  // every exclusive write fails at node B, so each atomic runs out of retries
  task automatic test_csr_slverr_retry();
    acg_tb_txn atomics[$];
    int unsigned count;
    int unsigned fails_before;
    int unsigned limit;
    knobs_set_by_test(test_label, "excl excl_fail");
    count = plusarg_int("atomics", 3);
    limit = plusarg_int("retry_limit", 2);
    apb_write(1, REG_ATOMIC_RETRY_LIMIT, limit);
    g_node[1].u_mem.exclusive_enable = 1;
    g_node[1].u_mem.exclusive_fail_pct = 100;
    model.retry_can_fail = 1;
    fails_before = g_node[1].u_mem.exclusive_fails;
    for (int i = 0; i < int'(count); i++) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_atomic(20 + i, REMOTE_BASE[1] + ATOMIC_OFFSET + 64'h100 * i + 8,
                                        3, {ATOP_LOAD, 1'b0, AOP_ADD}, 128'h11, '0);
      atomics.push_back(txn);
      issue(0, txn);
      wait_idle(0, 20000);
    end
    quiet(200);
    g_node[1].u_mem.exclusive_fail_pct = 0;
    foreach (atomics[i])
      tb_check(atomics[i].got_b && atomics[i].bresp == RESP_SLVERR,
               $sformatf("slverr_retry: %s answered %0d, expected SLVERR after the retries",
                         atomics[i].describe(), atomics[i].bresp));
    $display("FIGURE slverr_retry exclusive writes failed %0d for %0d atomics, retry limit %0d",
             g_node[1].u_mem.exclusive_fails - fails_before, count, limit);
    tb_check(g_node[1].u_mem.exclusive_fails - fails_before == count * (limit + 1),
             $sformatf("slverr_retry: %0d exclusive writes failed, expected %0d",
                       g_node[1].u_mem.exclusive_fails - fails_before, count * (limit + 1)));
    // the register map counts this SLVERR as one the completer generates
    check_irq_source(1, IRQ_SLVERR, "slverr_retry");
    check_log(1, ERR_SLVERR, count, 0, CAUSE_SLVERR_RETRY, HEADER_ROUTE_MASK,
              header_bits(VC_REQ, OP_ATOMIC_LOAD, node_ids[0], node_ids[1], atomics[0].addr),
              "slverr_retry");
    irq_must_be_clear(0, IRQ_SLVERR, "slverr_retry");
    apb_write(1, REG_ATOMIC_RETRY_LIMIT, 4);
    traffic_both(100);
  endtask

  // bursts that break the AXI rules, answered at node A's subordinate
  task automatic test_csr_axi_protocol();
    acg_tb_txn bad[$];
    acg_tb_txn txn;
    int unsigned causes[$];
    logic [SLOT_W-1:0] expected;
    model.axi_violation_resp = AXI_VIOLATION_RESP;
    txn = g_node[0].u_mgr.make_read(2, REMOTE_BASE[1] + 64'hF80, 1, 7, BURST_INCR);
    bad.push_back(txn);
    causes.push_back(CAUSE_AXI_4K);
    txn = g_node[0].u_mgr.make_write(3, REMOTE_BASE[1] + 64'h200, 1, 7, 3, 0);
    bad.push_back(txn);
    causes.push_back(CAUSE_AXI_RESERVED_BURST);
    txn = g_node[0].u_mgr.make_read(4, REMOTE_BASE[1] + 64'h400, 2, 6, BURST_WRAP);
    bad.push_back(txn);
    causes.push_back(CAUSE_AXI_WRAP_LENGTH);
    txn = g_node[0].u_mgr.make_write(5, REMOTE_BASE[1] + 64'h640, 3, 6, BURST_WRAP, 0);
    txn.addr = REMOTE_BASE[1] + 64'h620;
    bad.push_back(txn);
    causes.push_back(CAUSE_AXI_WRAP_ALIGN);
    txn = g_node[0].u_mgr.make_atomic(6, REMOTE_BASE[1] + ATOMIC_OFFSET + 64'h4, 3,
                                      {ATOP_LOAD, 1'b0, AOP_ADD}, 128'h1, '0);
    bad.push_back(txn);
    causes.push_back(CAUSE_AXI_ATOMIC);
    foreach (bad[i]) begin
      bad[i].axi_violation = 1;
      issue(0, bad[i]);
      wait_idle(0, 20000);
      quiet(50);
      tb_check(bad[i].t_done != NEVER, $sformatf("axi_protocol: %s never answered",
                                                 bad[i].describe()));
      check_log(0, ERR_AXI_PROTOCOL, 1, 0, causes[i], AXI_RECORD_MASK, axi_record(bad[i]),
                "axi_protocol");
    end
    check_irq_source(0, IRQ_AXI_PROTOCOL, "axi_protocol");

    // WLAST on the first of two beats changes nothing but the log
    txn = g_node[0].u_mgr.make_write(7, REMOTE_BASE[1] + 64'h800, 1, 7, BURST_INCR, 0);
    txn.wlast_beat = 0;
    issue(0, txn);
    wait_idle(0, 20000);
    quiet(50);
    tb_check(txn.got_b && txn.bresp == RESP_OKAY,
             $sformatf("axi_protocol: write with an early WLAST answered %0d", txn.bresp));
    expected = axi_record(txn);
    expected[88:80] = 9'd2;
    expected[96] = 1'b1;
    // the first beat carries WLAST early and the second lacks it, so both are reported
    check_log(0, ERR_AXI_PROTOCOL, 2, 0, CAUSE_AXI_WLAST, AXI_RECORD_MASK, expected,
              "axi_protocol wlast");
    check_irq_source(0, IRQ_AXI_PROTOCOL, "axi_protocol wlast");
    irq_must_be_clear(1, IRQ_AXI_PROTOCOL, "axi_protocol");
    // the block read back shows the early WLAST wrote both beats
    txn = g_node[0].u_mgr.make_read(7, REMOTE_BASE[1] + 64'h800, 1, 7, BURST_INCR);
    issue(0, txn);
    wait_idle(0, 20000);
    traffic_both(100);
  endtask

  // node A's flit carries one request header more than node B granted
  task automatic test_csr_credit_overflow();
    int unsigned rises[2];
    logic [SLOT_W-1:0] expected;
    int unsigned slot;
    relink_with_grants(plusarg_int("grant_headers", 1), plusarg_int("grant_granules", 2));
    watch_links();
    fault_begin(0);
    fault_begin(1);
    rises[0] = link_rises[0];
    rises[1] = link_rises[1];
    g_node[1].u_chan.malform_after = 0;
    g_node[1].u_chan.malform_mode = 6;
    for (int i = 0; i < 64 && g_node[1].u_chan.malformed_count == 0; i++) begin
      acg_tb_txn txn;
      single_read(0, i % 8, REMOTE_BASE[1] + 64'h100 * i, 1, txn);
      quiet(300);
    end
    tb_check(g_node[1].u_chan.malformed_count != 0, "credit_overflow: no extra header was sent");
    g_node[1].u_chan.malform_mode = 0;
    expected = g_node[1].u_chan.expect_data;
    slot = g_node[1].u_chan.expect_slot;
    wait_relink(rises[0], rises[1], 40000, "credit_overflow");
    wait_idle(0, 40000);
    fault_end(0);
    fault_end(1);
    stop_watching();
    quiet(1000);
    check_irq_source(1, IRQ_CREDIT_OVERFLOW, "credit_overflow");
    check_irq_source(0, IRQ_PEER_RESET, "credit_overflow");
    begin
      logic [31:0] info;
      logic [SLOT_W-1:0] data;
      read_log(1, ERR_CREDIT_OVERFLOW, info, data);
      tb_check(info[11:8] == 4'(slot), $sformatf("credit_overflow: log slot %0d, the copy was in slot %0d",
                                                 info[11:8], slot));
    end
    check_log(1, ERR_CREDIT_OVERFLOW, 1, 0, CAUSE_OVERFLOW_REQ_HDR, '1, expected,
              "credit_overflow");
    check_log(1, ERR_LINK_DOWN, 1, 0, CAUSE_DOWN_OVERFLOW, '0, '0, "credit_overflow");
    irq_must_be_clear(0, IRQ_CREDIT_OVERFLOW, "credit_overflow");
    irq_allowed[0] = LINK_FAULT_SIDE_EFFECTS | irq_bit(IRQ_LINK_DOWN);
    irq_allowed[1] = LINK_FAULT_SIDE_EFFECTS | irq_bit(IRQ_LINK_DOWN) | irq_bit(IRQ_MALFORMED);
    traffic_both(60);
  endtask

  // review row RV2: node B's memory holds one range for many timeout periods while node A
  // keeps sending to it
  bit isolation_watch;
  int unsigned tags_in_flight;
  int unsigned writes_in_flight;
  int unsigned tags_in_flight_max;
  int unsigned writes_in_flight_max;
  int unsigned isolation_seen_events;
  logic [OPCODE_W-1:0] tag_opcode[NUM_TAGS];
  bit tag_open[NUM_TAGS];

  always @(posedge clk) begin
    if (isolation_watch) begin
      while (isolation_seen_events < hdr_events.size()) begin
        hdr_event_t seen;
        seen = hdr_events[isolation_seen_events];
        isolation_seen_events++;
        // node A's requests as sent, and the responses as they reach node A
        if (seen.monitor == 0 && seen.opcode < OP_READ_RESP) begin
          if (tag_open[seen.tag]) tb_error($sformatf("isolation: tag %0d sent while open", seen.tag));
          tag_open[seen.tag] = 1;
          tag_opcode[seen.tag] = seen.opcode;
          tags_in_flight++;
          if (seen.opcode != OP_READ) writes_in_flight++;
        end else if (seen.monitor == 2 && seen.opcode >= OP_READ_RESP && tag_open[seen.tag]) begin
          tag_open[seen.tag] = 0;
          tags_in_flight--;
          if (tag_opcode[seen.tag] != OP_READ) writes_in_flight--;
        end
      end
      if (tags_in_flight > tags_in_flight_max) tags_in_flight_max = tags_in_flight;
      if (writes_in_flight > writes_in_flight_max) writes_in_flight_max = writes_in_flight;
    end
  end

  task automatic test_csr_isolation();
    int unsigned request_limit;
    int unsigned write_limit;
    int unsigned held;
    int unsigned free_reads;
    longint unsigned hold_cycles;
    longint unsigned start;
    int unsigned slverr_before;
    acg_tb_txn held_txns[$];
    logic [31:0] timeouts;
    logic [31:0] late;
    logic [31:0] info;
    logic [SLOT_W-1:0] data;
    request_limit = plusarg_int("dst_limit", 64);
    write_limit = plusarg_int("dst_write_limit", 16);
    held = plusarg_int("held", 200);
    free_reads = plusarg_int("free_reads", 300);
    hold_cycles = plusarg_int("hold_cycles", 30000);
    quiet(1000);
    counters_snapshot(0);
    apb_write(0, REG_DST_LIMIT + 12'(4 * node_ids[1]),
              {8'd0, 8'(write_limit), 6'd0, 10'(request_limit)});
    apb_write(0, REG_TAG_TIMEOUT, plusarg_int("tag_timeout", 4));
    apb_write(1, REG_HOLD_LIMIT + 12'(4 * node_ids[0]),
              {8'd0, 8'(write_limit), 6'd0, 10'(request_limit)});
    g_node[1].u_mem.hold_low = REMOTE_BASE[1] + 64'h8000;
    g_node[1].u_mem.hold_high = REMOTE_BASE[1] + 64'h8FFF;
    g_node[1].u_mem.hold_range = 1;
    foreach (tag_open[t]) tag_open[t] = 0;
    tags_in_flight = 0;
    writes_in_flight = 0;
    tags_in_flight_max = 0;
    writes_in_flight_max = 0;
    hdr_events = {};
    isolation_seen_events = 0;
    record_headers = 1;
    isolation_watch = 1;
    slverr_before = g_node[0].u_mgr.slverr_count;
    start = cycle;
    fork
      for (int i = 0; i < int'(held); i++) begin
        acg_tb_txn txn;
        if (i % 2 == 0) single_read(0, i % 8, REMOTE_BASE[1] + 64'h8000 + 64'h100 * (i % 16), 1,
                                    txn);
        else single_write(0, 8 + i % 4, REMOTE_BASE[1] + 64'h8000 + 64'h100 * (i % 16), 1, txn);
        held_txns.push_back(txn);
      end
      for (int i = 0; i < int'(free_reads); i++) begin
        acg_tb_txn txn;
        single_read(0, 12 + i % 4, REMOTE_BASE[1] + 64'h100 * (i % 64), 0, txn);
      end
      g_node[1].u_mgr.random_traffic(plusarg_int("traffic", 100));
      begin
        repeat (hold_cycles) @(posedge clk);
        $display("[%0d] isolation: node B's memory releases the held range (%0d reads, %0d writes held)",
                 cycle, g_node[1].u_mem.held_reads, g_node[1].u_mem.held_writes);
        g_node[1].u_mem.hold_range = 0;
      end
    join
    wait_idle(0, 100000);
    wait_idle(1, 100000);
    quiet(3000);
    isolation_watch = 0;
    record_headers = 0;
    hdr_events = {};
    g_node[1].u_mem.hold_low = NEVER;
    g_node[1].u_mem.hold_high = 0;
    report_channels();
    $display("FIGURE isolation node A requests in flight to node B at most %0d of %0d, writes %0d of %0d",
             tags_in_flight_max, request_limit, writes_in_flight_max, write_limit);
    $display("FIGURE isolation requests answered SLVERR %0d, held at node B's memory: %0d reads %0d writes",
             g_node[0].u_mgr.slverr_count - slverr_before, g_node[1].u_mem.held_reads,
             g_node[1].u_mem.held_writes);
    tb_check(g_node[1].u_mem.held_reads != 0 && g_node[1].u_mem.held_writes != 0,
             "isolation: node B's memory held nothing");
    tb_check(tags_in_flight_max <= request_limit,
             $sformatf("isolation: %0d requests in flight to node B, limit %0d", tags_in_flight_max,
                       request_limit));
    tb_check(writes_in_flight_max <= write_limit,
             $sformatf("isolation: %0d write pieces in flight to node B, limit %0d",
                       writes_in_flight_max, write_limit));
    tb_check(tags_in_flight_max == request_limit,
             $sformatf("isolation: the request limit of %0d was never reached (%0d)", request_limit,
                       tags_in_flight_max));
    tb_check(tags_in_flight == 0, $sformatf("isolation: %0d requests never answered on the link",
                                            tags_in_flight));
    foreach (held_txns[i])
      tb_check(held_txns[i].t_done != NEVER, $sformatf("isolation: %s never answered",
                                                       held_txns[i].describe()));

    // every timeout answered SLVERR once, and every late response dropped and counted
    counter_read(0, CNT_TIMEOUTS, timeouts);
    counter_read(0, CNT_LATE_RESPONSES, late);
    timeouts -= counter_base[0][CNT_TIMEOUTS];
    late -= counter_base[0][CNT_LATE_RESPONSES];
    $display("FIGURE isolation timeouts %0d late responses %0d", timeouts, late);
    tb_check(timeouts == g_node[0].u_mgr.slverr_count - slverr_before,
             $sformatf("isolation: TIMEOUTS %0d, requests answered SLVERR %0d", timeouts,
                       g_node[0].u_mgr.slverr_count - slverr_before));
    tb_check(late == timeouts, $sformatf("isolation: LATE_RESPONSES %0d, TIMEOUTS %0d", late,
                                         timeouts));
    tb_check(timeouts >= request_limit,
             $sformatf("isolation: %0d timeouts, fewer than the request limit %0d", timeouts,
                       request_limit));
    read_log(0, ERR_TIMEOUT, info, data);
    tb_check(info[31:16] == (timeouts > 16'hFFFF ? 16'hFFFF : timeouts[15:0]),
             $sformatf("isolation: timeout log count %0d, TIMEOUTS %0d", info[31:16], timeouts));
    read_log(0, ERR_LATE_RSP, info, data);
    tb_check(info[31:16] == (late > 16'hFFFF ? 16'hFFFF : late[15:0]),
             $sformatf("isolation: late-response log count %0d, LATE_RESPONSES %0d", info[31:16],
                       late));
    // node A kept its limits, so node B saw no source past its share
    irq_must_be_clear(1, IRQ_HOLD_EXCESS, "isolation");
    check_irq_source(0, IRQ_TAG_TIMEOUT, "isolation");
    check_irq_source(0, IRQ_LATE_RESPONSE, "isolation");
    apb_write(0, log_base(ERR_TIMEOUT), 0);
    apb_write(0, log_base(ERR_LATE_RSP), 0);

    // the destination serves again at the reset limits
    apb_write(0, REG_TAG_TIMEOUT, 0);
    apb_write(0, REG_DST_LIMIT + 12'(4 * node_ids[1]), {8'd0, 8'd128, 6'd0, 10'd256});
    apb_write(1, REG_HOLD_LIMIT + 12'(4 * node_ids[0]), {8'd0, 8'd128, 6'd0, 10'd512});
    traffic_both(plusarg_int("after", 200));
  endtask

  // forced x4 to x1 and back, then the predictor, under full traffic with a damaging channel
  task automatic test_csr_width_errors();
    longint unsigned down;
    longint unsigned up;
    longint unsigned start;
    int unsigned changes[2];
    bit reached;
    link_knobs();
    quiet(2000);
    counters_snapshot(0);
    counters_snapshot(1);
    changes[0] = g_node[0].u_pcs.changes;
    changes[1] = g_node[1].u_pcs.changes;
    for (int n = 0; n < 2; n++) begin
      `ACG_TB_ON_NODE(n, u_chan.flip_pct = plusarg_int("flip", 1))
      `ACG_TB_ON_NODE(n, u_chan.drop_pct = plusarg_int("drop", 1))
      `ACG_TB_ON_NODE(n, u_chan.dup_pct = plusarg_int("dup", 1))
    end
    set_pm(pm_ctrl(0, 0, 0, WIDTH_X4), pm_ctrl(0, 0, 0, WIDTH_X4));
    traffic_stop = 0;
    fork
      full_traffic(0, 50);
      full_traffic(1, 50);
      begin
        quiet(3000);
        width_change(0, WIDTH_X1, pm_ctrl(0, 0, 1, WIDTH_X1), 0, 3 * WIDTH_CHANGE_LIMIT, down);
        quiet(4000);
        tb_check(lanes_settled(4'b0001), $sformatf("width_errors: lanes %b %b while held at x1",
                                                   lanes_of(0), lanes_of(1)));
        width_change(0, WIDTH_X4, pm_ctrl(0, 0, 1, WIDTH_X4), 0, 3 * WIDTH_CHANGE_LIMIT, up);
        quiet(3000);
        // the predictor narrows a quiet link and widens it again for a backlog
        set_pm(pm_ctrl(1, 0, 0, WIDTH_IDLE), pm_ctrl(1, 0, 0, WIDTH_IDLE));
        traffic_stop = 1;
      end
    join
    wait_lanes(4'b0001, plusarg_int("predict_limit", 60000), reached);
    tb_check(reached, $sformatf("width_errors: the predictor did not narrow a quiet link (%b %b)",
                                lanes_of(0), lanes_of(1)));
    start = cycle;
    traffic_stop = 0;
    fork
      full_traffic(0, 50);
      full_traffic(1, 50);
      begin
        wait_lanes(4'b1111, plusarg_int("predict_limit", 60000), reached);
        tb_check(reached, $sformatf("width_errors: the predictor did not widen for traffic (%b %b)",
                                    lanes_of(0), lanes_of(1)));
        $display("FIGURE width_errors predictor back at x4 %0d cycles after traffic resumed",
                 cycle - start);
        quiet(3000);
        traffic_stop = 1;
      end
    join
    wait_idle(0, 60000);
    wait_idle(1, 60000);
    for (int n = 0; n < 2; n++) begin
      `ACG_TB_ON_NODE(n, u_chan.flip_pct = 0)
      `ACG_TB_ON_NODE(n, u_chan.drop_pct = 0)
      `ACG_TB_ON_NODE(n, u_chan.dup_pct = 0)
    end
    set_pm(pm_ctrl(0, 0, 0, WIDTH_X4), pm_ctrl(0, 0, 0, WIDTH_X4));
    quiet(3000);
    report_channels();
    $display("FIGURE width_errors forced x4_to_x1 %0d x1_to_x4 %0d cycles (acknowledges)",
             figure(down), figure(up));
    tb_check(down != NEVER && up != NEVER, "width_errors: a forced change did not complete");
    tb_check(g_node[1].u_chan.replay_runs != 0 && g_node[0].u_chan.replay_runs != 0,
             "width_errors: no replay in one direction");
    for (int n = 0; n < 2; n++) begin
      int unsigned made;
      made = `ACG_TB_NODE_VALUE(n, u_pcs.changes) - changes[n];
      tb_check(made >= 4, $sformatf("width_errors: node %0d made %0d lane changes", n, made));
      counter_follows(n, CNT_WIDTH_CHANGES, 0, "width_errors");
      // each lane change may move the width counters by the cycles between the PCS lanes and
      // the width the block reports
      for (int k = CNT_CYCLES_X4; k <= CNT_CYCLES_IDLE; k++)
        counter_follows(n, counter_e'(k), 16 + 8 * made, "width_errors");
    end
  endtask

  // credit grant registers, their reset values and the pool each one grants
  localparam logic [11:0] REG_GRANT[NUM_CREDITS] = '{12'h010, 12'h014, 12'h018, 12'h01C};
  localparam logic [31:0] GRANT_RESET[NUM_CREDITS] = '{32'd512, 32'd128, 32'd512, 32'd256};

  task automatic grant_write(int node, int pool, logic [31:0] value, logic [3:0] strobe,
                             bit refused, string what);
    logic [31:0] unused;
    bit error;
    `ACG_TB_ON_NODE(node, u_apb.access(1'b1, REG_GRANT[pool], value, strobe, unused, error))
    $display("[%0d] %s: node %0d GRANT pool %0d write %h strobe %b, PSLVERR %0d", cycle, what,
             node, pool, value, strobe, error);
    tb_check(error == refused,
             $sformatf("%s: node %0d write of %h to GRANT pool %0d gave PSLVERR %0d, expected %0d",
                       what, node, value, pool, error, refused));
  endtask

  task automatic grant_expect(int node, int pool, logic [31:0] expected, string what);
    logic [31:0] value;
    bit error;
    apb_access(node, 1'b0, REG_GRANT[pool], '0, value, error);
    tb_check(!error && value == expected,
             $sformatf("%s: node %0d GRANT pool %0d read %h PSLVERR %0d, expected %h", what, node,
                       pool, value, error, expected));
  endtask

  // every first-error log empty, except the classes in allowed
  task automatic logs_clean(int node, logic [15:0] allowed, string what);
    if (`ACG_TB_NODE_VALUE(node, u_mgr.decerr_count) != 0) allowed[ERR_DECERR] = 1'b1;
    if (`ACG_TB_NODE_VALUE(node, u_mgr.illegal_atomics) != 0) allowed[ERR_AXI_PROTOCOL] = 1'b1;
    for (int k = 0; k <= int'(ERR_AXI_PROTOCOL); k++)
      if (!allowed[k]) log_must_be_empty(node, err_class_e'(k), what);
  endtask

  // grants written while the link runs are refused; after a reset, with CTRL.LINK_EN still
  // clear, they are taken and advertised in the next init flits
  task automatic test_grant_write_running();
    int node;
    int peer;
    int unsigned rises[2];
    logic [31:0] granted[NUM_CREDITS];
    logic [31:0] value;
    logic [15:0] peer_logs;
    bit error;
    node = plusarg_int("grant_node", 1);
    peer = 1 - node;
    granted = '{32'd64, 32'd16, 32'd64, 32'd32};

    fork
      traffic_both(plusarg_int("traffic", 400));
      begin
        while (outstanding_of(0) < 4 || outstanding_of(1) < 4) @(posedge clk);
        $display("[%0d] grant writes on node %0d with %0d and %0d requests open", cycle, node,
                 outstanding_of(0), outstanding_of(1));
        // each value differs from the reset one, so a write that is taken shows on read-back,
        // and lies above it, so that it can only loosen the credit check until the next reset
        for (int pool = 0; pool < NUM_CREDITS; pool++) begin
          grant_expect(node, pool, GRANT_RESET[pool], "running");
          grant_write(node, pool, GRANT_RESET[pool] + 32'd64, 4'hF, 1'b1, "running");
          grant_expect(node, pool, GRANT_RESET[pool], "running");
        end
        grant_write(node, 0, 32'h0000_00FF, 4'b0001, 1'b1, "running, one byte");
        grant_expect(node, 0, GRANT_RESET[0], "running, one byte");

        // The refusal covers the grants only. TAG_TIMEOUT resets to 0, so FFFF ticks, far beyond
        // the test, are written and read back before 0 is restored.
        apb_access(node, 1'b1, REG_TAG_TIMEOUT, 32'hFFFF, value, error);
        tb_check(!error, "grant_write_running: TAG_TIMEOUT write refused while the link runs");
        apb_access(node, 1'b0, REG_TAG_TIMEOUT, '0, value, error);
        tb_check(!error && value == 32'hFFFF,
                 $sformatf("grant_write_running: TAG_TIMEOUT reads %h after a write of FFFF while the link runs",
                           value));
        apb_access(node, 1'b1, REG_TAG_TIMEOUT, 32'd0, value, error);
        tb_check(outstanding_of(0) != 0 && outstanding_of(1) != 0,
                 "grant_write_running: traffic ended before the grant writes did");
      end
    join
    wait_idle(0, 60000);
    wait_idle(1, 60000);
    quiet(2000);
    check_irq(0);
    check_irq(1);
    logs_clean(0, '0, "grant_write_running");
    logs_clean(1, '0, "grant_write_running");

    // a reset of the node alone takes the link down and leaves CTRL.LINK_EN clear
    watch_links();
    rises[0] = link_rises[0];
    rises[1] = link_rises[1];
    pause_poll(node);
    model.clear_windows(node);
    `ACG_TB_ON_NODE(node, u_mgr.reset_state())
    hold_reset(node == 0, node == 1, 16);
    // hold_reset returns on the releasing edge, so this setup phase is the first cycle
    grant_write(node, 0, granted[0], 4'hF, 1'b0, "first cycle after reset");
    resume_poll(node);
    apb_access(node, 1'b0, REG_CTRL, '0, value, error);
    tb_check(!error && !value[0], $sformatf("grant_write_running: CTRL %h after reset", value));
    grant_expect(node, 0, granted[0], "link disabled");
    for (int pool = 1; pool < NUM_CREDITS; pool++) begin
      grant_expect(node, pool, GRANT_RESET[pool], "after reset");
      grant_write(node, pool, granted[pool], 4'hF, 1'b0, "link disabled");
      grant_expect(node, pool, granted[pool], "link disabled");
    end

    // refused again from the moment the link is enabled; the value is the one held, so a
    // write that slips through changes nothing that the init flits carry
    program_node(node);
    grant_write(node, 0, granted[0], 4'hF, 1'b1, "initializing");
    wait_relink(rises[0], rises[1], 40000, "grant_write_running");
    for (int pool = 0; pool < NUM_CREDITS; pool++)
      tb_check(`ACG_TB_NODE_VALUE(peer, u_mon_rx.grant[pool]) == CREDIT_W'(granted[pool]),
               $sformatf("grant_write_running: node %0d advertised %0d for pool %0d, written %0d",
                         node, `ACG_TB_NODE_VALUE(peer, u_mon_rx.grant[pool]), pool,
                         granted[pool]));

    // traffic under the new grants, which the credit check of tb_top follows
    traffic_both(plusarg_int("traffic_after", 300));
    wait_idle(0, 60000);
    wait_idle(1, 60000);
    stop_watching();
    tb_check(link_rises[0] - rises[0] == 1 && link_rises[1] - rises[1] == 1,
             $sformatf("grant_write_running: link came up %0d times on node A and %0d on node B",
                       link_rises[0] - rises[0], link_rises[1] - rises[1]));
    expect_irq(peer, irq_bit(IRQ_PEER_RESET), "grant_write_running");
    check_log(peer, ERR_LINK_DOWN, 1, 0, CAUSE_DOWN_PEER_RESET, '0, '0, "grant_write_running");
    // a flit that the reset cut reaches the peer as a CRC error, and the gap it leaves as a nak
    peer_logs = '0;
    if (`ACG_TB_NODE_VALUE(node, u_mon_tx.flits_cut) +
        `ACG_TB_NODE_VALUE(peer, u_chan.flits_truncated) != 0) begin
      peer_logs[ERR_CRC] = 1'b1;
      peer_logs[ERR_NAK] = 1'b1;
    end
    logs_clean(peer, peer_logs, "grant_write_running");
    logs_clean(node, '0, "grant_write_running");
  endtask

  // window 1 of node A as the window tests set it, page and mask over address bits 47:12
  typedef struct {
    bit enable;
    longint unsigned page;
    longint unsigned mask;
    int dst;
  } window_state_t;

  typedef enum int {
    ROUTE_MISS,
    ROUTE_PEER,
    ROUTE_OTHER
  } route_e;

  localparam logic [11:0] REG_WINDOW_1 = REG_WINDOW + 12'h10;
  localparam longint unsigned MOVED_BASE = 64'h5_0000_0000;
  localparam longint unsigned WIDE_OFFSET = 64'h100_0000;

  function automatic window_state_t window_state(bit enable, longint unsigned base,
                                                 longint unsigned bytes, int dst);
    window_state_t state;
    state.enable = enable;
    state.page = (base >> WINDOW_LSB) & 64'hF_FFFF_FFFF;
    state.mask = ~((bytes >> WINDOW_LSB) - 1) & 64'hF_FFFF_FFFF;
    state.dst = dst;
    return state;
  endfunction

  // words at offsets 0, 4, 8 and 12 of the window, as the register chapter lays them out
  function automatic logic [31:0] window_word(window_state_t state, int unsigned word);
    case (word)
      0: return state.page[31:0];
      1: return {state.enable, 17'd0, 6'(state.dst), 4'd0, state.page[35:32]};
      2: return state.mask[31:0];
      default: return {28'd0, state.mask[35:32]};
    endcase
  endfunction

  function automatic route_e window_route(window_state_t state, longint unsigned addr);
    longint unsigned page;
    page = (addr >> WINDOW_LSB) & 64'hF_FFFF_FFFF;
    if (!state.enable || (page & state.mask) != (state.page & state.mask)) return ROUTE_MISS;
    return state.dst == node_ids[1] ? ROUTE_PEER : ROUTE_OTHER;
  endfunction

  function automatic string route_name(route_e route);
    case (route)
      ROUTE_MISS: return "window miss";
      ROUTE_PEER: return "node B";
      default: return "another node";
    endcase
  endfunction

  // with no request in flight
  task automatic window_program(window_state_t state);
    apb_write(0, REG_WINDOW_1 + 12'h8, window_word(state, 2));
    apb_write(0, REG_WINDOW_1 + 12'hC, window_word(state, 3));
    apb_write(0, REG_WINDOW_1 + 12'h0, window_word(state, 0));
    apb_write(0, REG_WINDOW_1 + 12'h4, window_word(state, 1));
    model.set_window(0, 1, state.enable, state.page, state.mask, state.dst);
  endtask

  // One word written under traffic. The model takes the new window at the falling edge inside
  // the access phase, so a request accepted at the edge that ends the access phase sees it and
  // one accepted at the edge that ends the setup phase does not.
  task automatic window_write(int unsigned word, window_state_t new_state,
                              output longint unsigned access_end);
    logic [11:0] addr;
    addr = REG_WINDOW_1 + 12'(4 * word);
    fork
      apb_write(0, addr, window_word(new_state, word));
      begin
        do @(negedge clk);
        while (!(g_node[0].apb_psel && g_node[0].apb_penable && g_node[0].apb_paddr == addr));
        model.set_window(0, 1, new_state.enable, new_state.page, new_state.mask, new_state.dst);
      end
    join
    access_end = g_node[0].u_apb.released;
  endtask

  // Requests on one channel back to back while one word of window 1 changes. Each request must
  // take the window of its own handshake, so the handshakes in the setup and access phases of
  // the write are required, and the requests that the old window sent to a node must still be
  // open when the word changes.
  task automatic window_round(string what, window_state_t old_state, window_state_t new_state,
                              int unsigned word, bit writes, longint unsigned base);
    bit seen_setup;
    bit seen_access;
    int unsigned in_flight;
    int unsigned attempts;
    seen_setup = 0;
    seen_access = 0;
    in_flight = 0;
    attempts = 0;
    while (attempts < 8 && !(seen_setup && seen_access)) begin
      acg_tb_txn txns[$];
      longint unsigned access_end;
      int unsigned accepted_start;
      window_program(old_state);
      quiet(20);
      hdr_events = {};
      record_headers = 1;
      accepted_start = g_node[0].u_mgr.accepted_count;
      for (int i = 0; i < 40; i++) begin
        acg_tb_txn txn;
        longint unsigned addr;
        addr = base + 64'h1_0000 * attempts + 64'h100 * i;
        if (writes) txn = g_node[0].u_mgr.make_write(i % 16, addr, 0, 6, BURST_INCR, 0);
        else txn = g_node[0].u_mgr.make_read(i % 16, addr, 0, 6, BURST_INCR);
        txns.push_back(txn);
        issue(0, txn);
      end
      while (g_node[0].u_mgr.accepted_count < accepted_start + 12) @(posedge clk);
      window_write(word, new_state, access_end);
      wait_idle(0, 20000);
      quiet(300);
      record_headers = 0;

      foreach (txns[k]) begin
        acg_tb_txn txn;
        bit late;
        route_e route;
        logic [AXI_RESP_W-1:0] want;
        logic [AXI_RESP_W-1:0] got;
        int unsigned sent;
        int sent_dst;
        txn = txns[k];
        late = txn.t_accept >= access_end;
        route = window_route(late ? new_state : old_state, txn.addr);
        if (txn.t_accept == access_end - 1) seen_setup = 1;
        if (txn.t_accept == access_end) seen_access = 1;
        if (!late && route != ROUTE_MISS && txn.t_done > access_end) in_flight++;
        want = route == ROUTE_PEER ? RESP_OKAY : RESP_DECERR;
        got = writes ? txn.bresp : (txn.rresp.size() != 0 ? txn.rresp[0] : 2'bxx);
        tb_check(got === want,
                 $sformatf("%s: %s accepted at %0d, write ended at %0d, answered %0d, expected %0d (%s window, %s)",
                           what, txn.describe(), txn.t_accept, access_end, got, want,
                           late ? "new" : "old", route_name(route)));
        sent = 0;
        sent_dst = -1;
        foreach (hdr_events[e])
          if (hdr_events[e].monitor == 0 && hdr_events[e].opcode < OP_READ_RESP &&
              hdr_events[e].addr == ADDR_W'(txn.addr)) begin
            sent++;
            sent_dst = header_field(hdr_events[e].header, 11, 6);
          end
        if (route == ROUTE_MISS)
          tb_check(sent == 0, $sformatf("%s: %s accepted at %0d, write ended at %0d, %0d headers sent for a miss",
                                        what, txn.describe(), txn.t_accept, access_end, sent));
        else
          tb_check(sent == 1 && sent_dst == (route == ROUTE_PEER ? node_ids[1] : OTHER_NODE),
                   $sformatf("%s: %s accepted at %0d, write ended at %0d, %0d headers to %0d, expected one to %s",
                             what, txn.describe(), txn.t_accept, access_end, sent, sent_dst,
                             route_name(route)));
      end
      $display("[%0d] %s attempt %0d: write access phase ended at %0d, requests accepted from %0d to %0d",
               cycle, what, attempts, access_end, txns[0].t_accept, txns[txns.size()-1].t_accept);
      attempts++;
    end
    tb_check(seen_setup && seen_access,
             $sformatf("%s: no request accepted in the %s phase of the write after %0d attempts",
                       what, seen_setup ? "access" : "setup", attempts));
    if (window_route(old_state, base) != ROUTE_MISS)
      tb_check(in_flight != 0, $sformatf("%s: no request of the old window open at the write",
                                         what));
    $display("FIGURE window_write %s: %0d attempts, %0d requests of the old window answered after the write",
             what, attempts, in_flight);
  endtask

  // the enable, base and mask of window 1 change, or only its destination
  task automatic test_window_write_timing(bit destination);
    window_state_t off;
    window_state_t peer;
    window_state_t other;
    window_state_t moved;
    window_state_t narrow;
    window_state_t wide;
    int unsigned latency_min;
    int unsigned latency_max;
    off = window_state(0, DISABLED_BASE, REGION_BYTES, node_ids[1]);
    peer = window_state(1, DISABLED_BASE, REGION_BYTES, node_ids[1]);
    other = window_state(1, DISABLED_BASE, REGION_BYTES, OTHER_NODE);
    moved = window_state(1, MOVED_BASE, REGION_BYTES, node_ids[1]);
    narrow = peer;
    wide = window_state(1, DISABLED_BASE, 16 * REGION_BYTES, node_ids[1]);

    // responses from node B come long after the write, and requests go out back to back
    latency_min = g_node[1].u_mem.latency_min;
    latency_max = g_node[1].u_mem.latency_max;
    g_node[1].u_mem.latency_min = 300;
    g_node[1].u_mem.latency_max = 300;
    g_node[0].u_mgr.valid_gap_pct = 0;
    g_node[0].u_mgr.max_outstanding = 256;
    g_node[0].u_mon_tx.dst_id = -1;
    irq_allowed[1] |= irq_bit(IRQ_DECERR);

    if (destination) begin
      window_round("reads, destination to another node", peer, other, 1, 0, DISABLED_BASE);
      window_round("reads, destination back to node B", other, peer, 1, 0, DISABLED_BASE);
      window_round("writes, destination to another node", peer, other, 1, 1,
                   DISABLED_BASE + 64'h10_0000);
    end else begin
      window_round("reads, enable set", off, peer, 1, 0, DISABLED_BASE);
      window_round("reads, base moved away", peer, moved, 0, 0, DISABLED_BASE);
      window_round("reads, mask widened", narrow, wide, 2, 0, DISABLED_BASE + WIDE_OFFSET);
      window_round("reads, enable cleared", peer, off, 1, 0, DISABLED_BASE);
      window_round("writes, base moved here", moved, peer, 0, 1, DISABLED_BASE + 64'h10_0000);
      window_round("writes, enable cleared", peer, off, 1, 1, DISABLED_BASE + 64'h10_0000);
    end

    window_program(off);
    g_node[1].u_mem.latency_min = latency_min;
    g_node[1].u_mem.latency_max = latency_max;
    g_node[0].u_mgr.valid_gap_pct = plusarg_int("axi_gap", 20);
    g_node[0].u_mgr.max_outstanding = plusarg_int("outstanding", 32);
    g_node[0].u_mon_tx.dst_id = node_ids[1];
    traffic_both(plusarg_int("traffic", 100));
  endtask

  // requests valid on each node's manager port, and the reads that reach it
  bit port_watch;
  int unsigned port_requests[2];
  int unsigned port_foreign[2];
  int unsigned port_reads[2];

  initial begin
    port_watch = 0;
    foreach (port_requests[n]) begin
      port_requests[n] = 0;
      port_foreign[n] = 0;
      port_reads[n] = 0;
    end
  end

  // a node's manager port serves only its own memory region
  function automatic void port_step(int n, logic arvalid, logic arready, logic [ADDR_W-1:0] araddr,
                                    logic arlock, logic awvalid, logic [ADDR_W-1:0] awaddr,
                                    logic wvalid);
    if (!port_watch) return;
    if (arvalid || awvalid || wvalid) port_requests[n]++;
    if (arvalid && arready && !arlock) port_reads[n]++;
    if ((arvalid && (araddr < REMOTE_BASE[n] || araddr >= REMOTE_BASE[n] + REGION_BYTES)) ||
        (awvalid && (awaddr < REMOTE_BASE[n] || awaddr >= REMOTE_BASE[n] + REGION_BYTES))) begin
      if (port_foreign[n] < 4)
        tb_error($sformatf("node %0d manager port: %s at %h, outside the node's own memory at %h",
                           n, arvalid ? "AR" : "AW", arvalid ? araddr : awaddr, REMOTE_BASE[n]));
      port_foreign[n]++;
    end
  endfunction

  always @(posedge clk) begin
    port_step(0, g_node[0].m_arvalid, g_node[0].m_arready, g_node[0].m_araddr, g_node[0].m_arlock,
              g_node[0].m_awvalid, g_node[0].m_awaddr, g_node[0].m_wvalid);
    port_step(1, g_node[1].m_arvalid, g_node[1].m_arready, g_node[1].m_araddr, g_node[1].m_arlock,
              g_node[1].m_awvalid, g_node[1].m_awaddr, g_node[1].m_wvalid);
  end

  // pieces of a read as the interface specification cuts a burst
  function automatic int unsigned read_pieces(acg_tb_txn txn);
    int unsigned pieces;
    pieces = 0;
    for (int unsigned beat = 0; beat <= txn.len; beat++)
      if (g_node[0].u_mgr.piece_ends(txn, beat)) pieces++;
    return pieces;
  endfunction

  // reads that node A sends away never reach its own manager port
  task automatic test_remote_read_not_local();
    window_state_t other;
    acg_tb_txn txn;
    int unsigned pieces;
    int unsigned reads_start;
    other = window_state(1, DISABLED_BASE, REGION_BYTES, OTHER_NODE);
    g_node[0].u_mon_tx.dst_id = -1;
    irq_allowed[1] |= irq_bit(IRQ_DECERR);
    window_program(other);

    // node B silent: nothing may reach node A's manager port, and node B's port takes each read
    // piece sent to it once
    port_watch = 1;
    pieces = 0;
    for (int i = 0; i < plusarg_int("reads", 300); i++) begin
      longint unsigned addr;
      int unsigned len;
      int unsigned size;
      int unsigned burst;
      case (i % 8)
        6: begin
          txn = g_node[0].u_mgr.make_read(i % 16, DISABLED_BASE + 64'h100 * i, i % 2, 7,
                                          BURST_INCR);
        end
        7: begin
          txn = g_node[0].u_mgr.make_read(i % 16, MISS_BASE + 64'h100 * i, i % 2, 7, BURST_INCR);
        end
        default: begin
          g_node[0].u_mgr.random_burst(REMOTE_BASE[1], 64'h1_0000, addr, len, size, burst);
          txn = g_node[0].u_mgr.make_read(i % 16, addr, len, size, burst);
          pieces += read_pieces(txn);
        end
      endcase
      issue(0, txn);
    end
    wait_idle(0, 40000);
    quiet(200);
    $display("[%0d] remote reads: node A port %0d cycles with a request, node B port %0d reads for %0d pieces",
             cycle, port_requests[0], port_reads[1], pieces);
    tb_check(port_requests[0] == 0,
             $sformatf("remote_read_not_local: node A's manager port busy in %0d cycles while only node A sent",
                       port_requests[0]));
    tb_check(port_reads[1] == pieces,
             $sformatf("remote_read_not_local: node B's manager port took %0d reads for %0d read pieces",
                       port_reads[1], pieces));

    // both directions: each port serves only its own node's memory
    reads_start = port_reads[0];
    traffic_both(plusarg_int("traffic", 300));
    wait_idle(0, 40000);
    wait_idle(1, 40000);
    tb_check(port_reads[0] != reads_start,
             "remote_read_not_local: no read of node B reached node A's manager port");
    port_watch = 0;
    $display("FIGURE remote_read_not_local requests outside the own region: node A %0d node B %0d",
             port_foreign[0], port_foreign[1]);
    window_program(window_state(0, DISABLED_BASE, REGION_BYTES, node_ids[1]));
    g_node[0].u_mon_tx.dst_id = node_ids[1];
  endtask

  // request pieces that node A sent for the burst, and the destination and cycle of the last
  function automatic int unsigned burst_headers(acg_tb_txn txn, output int dst_seen,
                                                output bit dst_mixed,
                                                output longint unsigned last_cycle);
    longint unsigned first;
    longint unsigned bytes;
    int unsigned sent;
    first = txn.addr;
    bytes = 64'(txn.len + 1) << txn.size;
    sent = 0;
    dst_seen = -1;
    dst_mixed = 0;
    last_cycle = 0;
    foreach (hdr_events[e])
      if (hdr_events[e].monitor == 0 && hdr_events[e].opcode < OP_READ_RESP &&
          64'(hdr_events[e].addr) >= first && 64'(hdr_events[e].addr) < first + bytes) begin
        int dst;
        dst = header_field(hdr_events[e].header, 11, 6);
        if (sent != 0 && dst != dst_seen) dst_mixed = 1;
        dst_seen = dst;
        sent++;
        if (hdr_events[e].cycle > last_cycle) last_cycle = hdr_events[e].cycle;
      end
    return sent;
  endfunction

  // Bursts of 1 KB to 4 KB on both channels, to window 1 and, in between, to window 0, while
  // node B's memory answers slowly and node A holds its pieces to node B at a low destination
  // limit. Requests accepted before the write are then still inside node A when its access
  // phase comes, and each must keep the window of its own handshake.
  task automatic window_backlog_round(string what, window_state_t old_state,
                                      window_state_t new_state, int unsigned word,
                                      longint unsigned base);
    int unsigned attempts;
    int unsigned waited_reads;
    int unsigned waited_writes;
    int unsigned behind;
    int unsigned requests;
    requests = plusarg_int("requests", 24);
    attempts = 0;
    waited_reads = 0;
    waited_writes = 0;
    behind = 0;
    while (attempts < 8 && !(waited_reads != 0 && waited_writes != 0 && behind != 0)) begin
      acg_tb_txn txns[$];
      bit probe[$];
      longint unsigned access_end;
      longint unsigned backlog_end;
      int unsigned accepted_start;
      int unsigned round_reads;
      int unsigned round_writes;
      int unsigned round_behind;
      window_program(old_state);
      quiet(20);
      hdr_events = {};
      record_headers = 1;
      accepted_start = g_node[0].u_mgr.accepted_count;

      // window 1 takes two requests in three, window 0 the rest
      for (int i = 0; i < int'(requests); i++) begin
        acg_tb_txn txn;
        longint unsigned addr;
        int unsigned len;
        bit to_window;
        to_window = i % 3 != 2;
        len = (8 << ($urandom % 3)) - 1;
        if (to_window) addr = base + 64'h10_0000 * attempts + 64'h1000 * i;
        else addr = REMOTE_BASE[1] + 64'h30_0000 + 64'h10_0000 * attempts + 64'h1000 * i;
        if (i % 2 == 0) txn = g_node[0].u_mgr.make_write(i, addr, len, 7, BURST_INCR, 0);
        else txn = g_node[0].u_mgr.make_read(i, addr, len, 7, BURST_INCR);
        txns.push_back(txn);
        probe.push_back(to_window);
        issue(0, txn);
      end

      // later attempts write the window further into the stream
      while (g_node[0].u_mgr.accepted_count < accepted_start + 4 + 2 * (attempts % 4))
        @(posedge clk);
      window_write(word, new_state, access_end);
      wait_idle(0, 200000);
      quiet(300);
      record_headers = 0;

      // the last request of the old window to leave node A after the write ends the backlog
      backlog_end = 0;
      round_reads = 0;
      round_writes = 0;
      round_behind = 0;
      foreach (txns[k]) begin
        acg_tb_txn txn;
        bit late;
        route_e route;
        logic [AXI_RESP_W-1:0] want;
        int unsigned pieces;
        int unsigned sent;
        int dst_seen;
        bit dst_mixed;
        longint unsigned last_header;
        longint unsigned left;
        txn = txns[k];
        late = txn.t_accept >= access_end;
        if (probe[k]) route = window_route(late ? new_state : old_state, txn.addr);
        else route = ROUTE_PEER;
        want = route == ROUTE_PEER ? RESP_OKAY : RESP_DECERR;

        if (txn.kind == TXN_WRITE)
          tb_check(txn.bresp === want,
                   $sformatf("%s: %s accepted at %0d, write ended at %0d, B %0d, expected %0d (%s window, %s)",
                             what, txn.describe(), txn.t_accept, access_end, txn.bresp, want,
                             late ? "new" : "old", route_name(route)));
        else begin
          int unsigned wrong;
          wrong = 0;
          foreach (txn.rresp[beat]) if (txn.rresp[beat] !== want) wrong++;
          tb_check(txn.rresp.size() == txn.r_beats() && wrong == 0,
                   $sformatf("%s: %s accepted at %0d, write ended at %0d, %0d of %0d R beats not %0d (%s window, %s)",
                             what, txn.describe(), txn.t_accept, access_end, wrong,
                             txn.rresp.size(), want, late ? "new" : "old", route_name(route)));
        end

        pieces = read_pieces(txn);
        sent = burst_headers(txn, dst_seen, dst_mixed, last_header);
        if (route == ROUTE_MISS)
          tb_check(sent == 0,
                   $sformatf("%s: %s accepted at %0d, write ended at %0d, %0d headers sent for a miss",
                             what, txn.describe(), txn.t_accept, access_end, sent));
        else
          tb_check(sent == pieces && !dst_mixed &&
                   dst_seen == (route == ROUTE_PEER ? node_ids[1] : OTHER_NODE),
                   $sformatf("%s: %s accepted at %0d, write ended at %0d, %0d of %0d pieces sent, to %0d%s, expected %s",
                             what, txn.describe(), txn.t_accept, access_end, sent, pieces,
                             dst_seen, dst_mixed ? " and others" : "", route_name(route)));

        // a request is inside node A until its last piece leaves or, for a miss, until it is
        // answered
        left = route == ROUTE_MISS ? txn.t_done : last_header;
        if (probe[k] && !late && left > access_end) begin
          if (txn.kind == TXN_WRITE) round_writes++;
          else round_reads++;
          if (left > backlog_end) backlog_end = left;
        end
      end
      foreach (txns[k])
        if (probe[k] && txns[k].t_accept >= access_end && txns[k].t_accept < backlog_end)
          round_behind++;

      $display("[%0d] %s attempt %0d: write access phase ended at %0d, requests accepted from %0d to %0d, %0d reads and %0d writes of the old window inside node A, %0d of the new window accepted before %0d",
               cycle, what, attempts, access_end, txns[0].t_accept,
               txns[txns.size()-1].t_accept, round_reads, round_writes, round_behind,
               backlog_end);
      waited_reads = round_reads;
      waited_writes = round_writes;
      behind = round_behind;
      attempts++;
    end
    tb_check(waited_reads != 0 && waited_writes != 0 && behind != 0,
             $sformatf("%s: no backlog across the write after %0d attempts (%0d reads, %0d writes waiting, %0d behind)",
                       what, attempts, waited_reads, waited_writes, behind));
    $display("FIGURE window_write_backlog %s: %0d attempts, %0d reads and %0d writes of the old window waited in node A across the write, %0d requests of the new window accepted behind them",
             what, attempts, waited_reads, waited_writes, behind);
  endtask

  task automatic test_window_write_backlog();
    window_state_t off;
    window_state_t peer;
    window_state_t other;
    window_state_t moved;
    int unsigned latency_min;
    int unsigned latency_max;
    off = window_state(0, DISABLED_BASE, REGION_BYTES, node_ids[1]);
    peer = window_state(1, DISABLED_BASE, REGION_BYTES, node_ids[1]);
    other = window_state(1, DISABLED_BASE, REGION_BYTES, OTHER_NODE);
    moved = window_state(1, MOVED_BASE, REGION_BYTES, node_ids[1]);

    // slow memory at node B and a low limit toward it hold node A's pieces back
    latency_min = g_node[1].u_mem.latency_min;
    latency_max = g_node[1].u_mem.latency_max;
    g_node[1].u_mem.latency_min = 300;
    g_node[1].u_mem.latency_max = 300;
    g_node[0].u_mgr.valid_gap_pct = 0;
    g_node[0].u_mgr.max_outstanding = 256;
    g_node[0].u_mon_tx.dst_id = -1;
    irq_allowed[1] |= irq_bit(IRQ_DECERR);
    apb_write(0, REG_DST_LIMIT + 12'(4 * node_ids[1]),
              {8'd0, 8'(plusarg_int("dst_write_limit", 4)), 6'd0,
               10'(plusarg_int("dst_limit", 8))});

    window_backlog_round("enable set", off, peer, 1, DISABLED_BASE);
    window_backlog_round("base moved away", peer, moved, 0, DISABLED_BASE);
    window_backlog_round("destination to another node", peer, other, 1, DISABLED_BASE);
    window_backlog_round("destination back to node B", other, peer, 1, DISABLED_BASE);
    window_backlog_round("enable cleared", peer, off, 1, DISABLED_BASE);

    apb_write(0, REG_DST_LIMIT + 12'(4 * node_ids[1]), {8'd0, 8'd128, 6'd0, 10'd256});
    window_program(off);
    g_node[1].u_mem.latency_min = latency_min;
    g_node[1].u_mem.latency_max = latency_max;
    g_node[0].u_mgr.valid_gap_pct = plusarg_int("axi_gap", 20);
    g_node[0].u_mgr.max_outstanding = plusarg_int("outstanding", 32);
    g_node[0].u_mon_tx.dst_id = node_ids[1];
    traffic_both(plusarg_int("traffic", 100));
  endtask

`ifndef ACG_TB_COMPLETER_B
  `ACG_TB_TEST(test_name == "csr_crc_nak", "",
               test_csr_crc_nak();)
  `ACG_TB_TEST(test_name == "csr_counters",
               {"into_b_flip into_b_drop into_b_dup ",
                "into_a_dup traffic cycle_tolerance ", RANDOM_TRAFFIC_KNOBS},
               test_csr_counters();)
  `ACG_TB_TEST(test_name == "csr_first_access", RANDOM_TRAFFIC_KNOBS,
               test_csr_first_access();)
  `ACG_TB_TEST(test_name == "csr_link_down", {"replay_limit ", RANDOM_TRAFFIC_KNOBS},
               test_csr_link_down();)
  `ACG_TB_TEST(test_name == "csr_timeout", {"late late_gap ", RANDOM_TRAFFIC_KNOBS},
               test_csr_timeout();)
  `ACG_TB_TEST(test_name == "csr_malformed", {"traffic ", RANDOM_TRAFFIC_KNOBS},
               test_csr_malformed();)
  `ACG_TB_TEST(test_name == "csr_admit_hold", {"reads slow_latency ", RANDOM_TRAFFIC_KNOBS},
               test_csr_admit_hold();)
  `ACG_TB_TEST(test_name == "csr_decerr", RANDOM_TRAFFIC_KNOBS,
               test_csr_decerr();)
  `ACG_TB_TEST(test_name == "csr_decerr_same_cycle", {"reports ", RANDOM_TRAFFIC_KNOBS},
               test_csr_decerr_same_cycle();)
  `ACG_TB_TEST(test_name == "csr_slverr", {"traffic bad_opcode ", RANDOM_TRAFFIC_KNOBS},
               test_csr_slverr();)
  `ACG_TB_TEST(test_name == "csr_slverr_retry", {"atomics retry_limit ", RANDOM_TRAFFIC_KNOBS},
               test_csr_slverr_retry();)
  `ACG_TB_TEST(test_name == "csr_axi_protocol", RANDOM_TRAFFIC_KNOBS,
               test_csr_axi_protocol();)
  `ACG_TB_TEST(test_name == "csr_isolation",
               {"dst_limit dst_write_limit held free_reads ",
                "hold_cycles tag_timeout traffic after ", RANDOM_TRAFFIC_KNOBS},
               test_csr_isolation();)
  `ACG_TB_TEST(test_name == "csr_credit_overflow",
               {"grant_headers grant_granules ", RANDOM_TRAFFIC_KNOBS},
               test_csr_credit_overflow();)
  `ACG_TB_TEST(test_name == "csr_width_errors", "predict_limit",
               test_csr_width_errors();)
  `ACG_TB_TEST(test_name == "grant_write_running",
               {"grant_node traffic traffic_after ", RANDOM_TRAFFIC_KNOBS},
               test_grant_write_running();)
  `ACG_TB_TEST(test_name == "window_write_timing", {"traffic ", RANDOM_TRAFFIC_KNOBS},
               test_window_write_timing(0);)
  `ACG_TB_TEST(test_name == "window_dst_timing", {"traffic ", RANDOM_TRAFFIC_KNOBS},
               test_window_write_timing(1);)
  `ACG_TB_TEST(test_name == "window_write_backlog",
               {"requests dst_limit dst_write_limit traffic ", RANDOM_TRAFFIC_KNOBS},
               test_window_write_backlog();)
  `ACG_TB_TEST(test_name == "remote_read_not_local", {"reads traffic ", RANDOM_TRAFFIC_KNOBS},
               test_remote_read_not_local();)
`endif

  `undef ACG_TB_ON_NODE
  `undef ACG_TB_NODE_VALUE
