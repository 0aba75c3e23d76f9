  `include "dv/common/acg_crc_dpi.svh"

  // flit fields
  localparam int unsigned EPOCH_MAP0_LSB = 108;
  localparam int unsigned EPOCH_TRAILER_LSB = BEAT_W - SLOT_W;
  localparam int unsigned EPOCH_CRC_LSB = BEAT_W - CRC_W;
  localparam int unsigned EPOCH_ADDR_LSB = 29;
  localparam int unsigned EPOCH_WIRE_TAG_LSB = 17;
  localparam int unsigned EPOCH_WIRE_TAG_W = TAG_W + GEN_W;
  localparam logic [1:0] EPOCH_KIND_EMPTY = 2'd0;
  localparam logic [1:0] EPOCH_KIND_HEADER = 2'd1;
  localparam logic [1:0] EPOCH_KIND_MALFORMED = 2'd3;

  // small grants of node B
  localparam int unsigned EPOCH_GRANT_HDR = 4;
  localparam int unsigned EPOCH_GRANT_DATA = 2;
  localparam int unsigned EPOCH_REPLAY_TIMEOUT = 400;
  localparam int unsigned EPOCH_REPLAYS = 2;
  localparam int unsigned EPOCH_QUIET_LINK = 65535;
  localparam int unsigned EPOCH_WAIT = 4000;
  localparam int unsigned EPOCH_RELINK = 12000;
  localparam longint unsigned EPOCH_BASE = 64'h6A_0000;
  localparam int EPOCH_NOT_SEEN = 99999;
  localparam logic [31:0] EPOCH_IRQ_ALLOWED = (32'h1 << IRQ_CRC_ERROR) | (32'h1 << IRQ_NAK) |
      (32'h1 << IRQ_SLVERR) | (32'h1 << IRQ_LINK_DOWN) | (32'h1 << IRQ_PEER_RESET) |
      (32'h1 << IRQ_REPLAY_LIMIT) | (32'h1 << IRQ_MALFORMED);

  typedef enum int {
    EPOCH_CAUSE_PEER_RESET,
    EPOCH_CAUSE_REPLAY_LIMIT,
    EPOCH_CAUSE_MALFORMED
  } epoch_cause_e;

  typedef struct {
    logic [BEAT_W-1:0] beat0;
    logic [BEAT_W-1:0] beat1;
  } epoch_flit_t;

  // flits kept out of a channel
  bit epoch_park_on[2];
  logic epoch_park_vc[2];
  longint unsigned epoch_park_addr[2][$];
  epoch_flit_t epoch_parked[2][$];

  // arrivals at node A
  bit epoch_timing_on;
  bit epoch_event_is_init;
  logic [BEAT_W-1:0] epoch_event_beat;
  logic [BEAT_W-1:0] epoch_response_beat;
  longint unsigned epoch_event_seen;
  longint unsigned epoch_response_seen;

  initial begin
    for (int node = 0; node < 2; node++) epoch_park_on[node] = 0;
    epoch_timing_on = 0;
  end

  function automatic void epoch_arm_timing(bit event_is_init, logic [BEAT_W-1:0] event_beat,
                                           logic [BEAT_W-1:0] response_beat);
    epoch_event_is_init = event_is_init;
    epoch_event_beat = event_beat;
    epoch_response_beat = response_beat;
    epoch_event_seen = NEVER;
    epoch_response_seen = NEVER;
    epoch_timing_on = 1;
  endfunction

  always @(posedge clk)
    if (epoch_timing_on && g_node[0].rx_valid && !g_node[0].rx_last) begin
      if (epoch_event_seen == NEVER && (epoch_event_is_init ?
          g_node[0].rx_data[1:0] == FLIT_INIT : g_node[0].rx_data == epoch_event_beat))
        epoch_event_seen = cycle;
      if (epoch_response_seen == NEVER && g_node[0].rx_data == epoch_response_beat)
        epoch_response_seen = cycle;
    end

  function automatic logic [1:0] epoch_kind(epoch_flit_t flit, int unsigned index);
    if (index < PAY_SLOTS) return flit.beat0[EPOCH_MAP0_LSB+2*index+:2];
    return flit.beat1[EPOCH_TRAILER_LSB+2*(index-PAY_SLOTS)+:2];
  endfunction

  function automatic logic [SLOT_W-1:0] epoch_slot(epoch_flit_t flit, int unsigned index);
    if (index < PAY_SLOTS) return flit.beat0[(index+1)*SLOT_W+:SLOT_W];
    return flit.beat1[(index-PAY_SLOTS)*SLOT_W+:SLOT_W];
  endfunction

  function automatic void epoch_set_kind(inout epoch_flit_t flit, input int unsigned index,
                                         input logic [1:0] kind);
    if (index < PAY_SLOTS) flit.beat0[EPOCH_MAP0_LSB+2*index+:2] = kind;
    else flit.beat1[EPOCH_TRAILER_LSB+2*(index-PAY_SLOTS)+:2] = kind;
    flit.beat1[EPOCH_CRC_LSB+:CRC_W] =
        acg_zlib_crc32({flit.beat1[EPOCH_CRC_LSB-1:0], flit.beat0});
  endfunction

  // response moved into beat 1
  function automatic epoch_flit_t epoch_to_beat1(epoch_flit_t flit);
    epoch_flit_t moved;
    moved = flit;
    for (int unsigned index = 0; index < PAY_SLOTS; index++) begin
      if (epoch_kind(flit, PAY_SLOTS + index) != EPOCH_KIND_EMPTY)
        tb_error($sformatf("payload slot %0d of beat 1 is in use", index));
      moved.beat1[index*SLOT_W+:SLOT_W] = flit.beat0[(index+1)*SLOT_W+:SLOT_W];
      moved.beat1[EPOCH_TRAILER_LSB+2*index+:2] = epoch_kind(flit, index);
      moved.beat0[(index+1)*SLOT_W+:SLOT_W] = '0;
      moved.beat0[EPOCH_MAP0_LSB+2*index+:2] = EPOCH_KIND_EMPTY;
    end
    epoch_set_kind(moved, 0, EPOCH_KIND_EMPTY);
    return moved;
  endfunction

  // header slot by channel and address
  function automatic int epoch_find(epoch_flit_t flit, logic vc, longint unsigned addr);
    if (flit.beat0[1:0] != FLIT_PAYLOAD) return -1;
    for (int unsigned index = 0; index < 2 * PAY_SLOTS; index++) begin
      logic [SLOT_W-1:0] contents;
      contents = epoch_slot(flit, index);
      if (epoch_kind(flit, index) == EPOCH_KIND_HEADER && contents[0] == vc &&
          contents[EPOCH_ADDR_LSB+:ADDR_W] == ADDR_W'(addr))
        return index;
    end
    return -1;
  endfunction

  // beat queue of a channel
  `define EPOCH_LINE(NODE) g_node[NODE].u_chan.line

  `define EPOCH_PARK(NODE) \
    if (epoch_park_on[NODE]) begin \
      for (int i = 0; i + 1 < `EPOCH_LINE(NODE).size(); i++) begin \
        epoch_flit_t flit; \
        bit wanted; \
        if (`EPOCH_LINE(NODE)[i].last || !`EPOCH_LINE(NODE)[i+1].last) continue; \
        flit.beat0 = `EPOCH_LINE(NODE)[i].data; \
        flit.beat1 = `EPOCH_LINE(NODE)[i+1].data; \
        wanted = 0; \
        for (int k = 0; k < epoch_park_addr[NODE].size(); k++) \
          if (epoch_find(flit, epoch_park_vc[NODE], epoch_park_addr[NODE][k]) >= 0) wanted = 1; \
        if (!wanted) continue; \
        epoch_parked[NODE].push_back(flit); \
        `EPOCH_LINE(NODE).delete(i + 1); \
        `EPOCH_LINE(NODE).delete(i); \
        $display("[%0d] flit seq %0d into node %0d kept back", cycle, flit.beat0[13:2], NODE); \
        break; \
      end \
    end

  // the channel model moves its line on the rising edge, so the test edits it on the falling one
  always @(negedge clk) begin
    `EPOCH_PARK(0)
    `EPOCH_PARK(1)
  end

  // a copy of the channel's held entry gives a new entry its type
  `define EPOCH_PUT(NODE, DATA, LAST, DUE) \
    begin \
      int position; \
      position = `EPOCH_LINE(NODE).size(); \
      for (int i = 0; i < `EPOCH_LINE(NODE).size(); i++) \
        if (`EPOCH_LINE(NODE)[i].due > (DUE)) begin \
          position = i; \
          break; \
        end \
      `EPOCH_LINE(NODE).insert(position, g_node[NODE].u_chan.held); \
      `EPOCH_LINE(NODE)[position].data = (DATA); \
      `EPOCH_LINE(NODE)[position].last = (LAST); \
      `EPOCH_LINE(NODE)[position].fec = 1'b0; \
      `EPOCH_LINE(NODE)[position].due = (DUE); \
    end

  function automatic void epoch_put(int node, epoch_flit_t flit, longint unsigned due);
    if (node == 0) begin
      `EPOCH_PUT(0, flit.beat0, 1'b0, due)
      `EPOCH_PUT(0, flit.beat1, 1'b1, due + 1)
    end else begin
      `EPOCH_PUT(1, flit.beat0, 1'b0, due)
      `EPOCH_PUT(1, flit.beat1, 1'b1, due + 1)
    end
  endfunction

  // first queued init flit
  function automatic longint unsigned epoch_init_due(int node);
    if (node == 0) begin
      for (int i = 0; i < `EPOCH_LINE(0).size(); i++)
        if (!`EPOCH_LINE(0)[i].last && `EPOCH_LINE(0)[i].data[1:0] == FLIT_INIT)
          return `EPOCH_LINE(0)[i].due;
    end else begin
      for (int i = 0; i < `EPOCH_LINE(1).size(); i++)
        if (!`EPOCH_LINE(1)[i].last && `EPOCH_LINE(1)[i].data[1:0] == FLIT_INIT)
          return `EPOCH_LINE(1)[i].due;
    end
    return NEVER;
  endfunction

  task automatic epoch_wait_parked(int node, int unsigned count, string what);
    longint unsigned start;
    start = cycle;
    while (epoch_parked[node].size() < count && cycle - start < EPOCH_WAIT) @(posedge clk);
    tb_check(epoch_parked[node].size() == count,
             $sformatf("%s: %0d of %0d flits into node %0d kept back", what,
                       epoch_parked[node].size(), count, node));
    epoch_park_on[node] = 0;
  endtask

  task automatic epoch_wait_init(int node, string what, output longint unsigned due);
    longint unsigned start;
    start = cycle;
    @(negedge clk);
    due = epoch_init_due(node);
    while (due == NEVER && cycle - start < EPOCH_WAIT) begin
      @(negedge clk);
      due = epoch_init_due(node);
    end
    if (due == NEVER) tb_error($sformatf("%s: no init flit on its way to node %0d", what, node));
  endtask

  task automatic epoch_admit(int unsigned limit);
    apb_write(1, REG_ADMIT_LIMIT + 12'(4 * node_ids[0]), limit);
    repeat (4) @(posedge clk);
  endtask

  // credits after link up
  task automatic epoch_check_grants(string what);
    longint unsigned start;
    int unsigned sent;
    int unsigned sent_data;
    epoch_admit(0);
    start = cycle;
    for (int i = 0; i < 4; i++) begin
      acg_tb_txn txn;
      longint unsigned addr;
      addr = REMOTE_BASE[1] + EPOCH_BASE + 64'h8000 + 64'h100 * i;
      if (i == 0) txn = g_node[0].u_mgr.make_read(20, addr, 0, 6, BURST_INCR);
      else txn = g_node[0].u_mgr.make_write(21 + i, addr, 0, 6, BURST_INCR, 0);
      issue(0, txn);
      // read first
      if (i == 0) repeat (50) @(posedge clk);
    end
    repeat (200) @(posedge clk);
    sent = requests_sent(NODE_A, 0, start + 1);
    sent_data = requests_sent(NODE_A, 0, start + 1, 1);
    tb_check(sent == 1 + EPOCH_GRANT_DATA && sent_data == EPOCH_GRANT_DATA,
             $sformatf("%s: %0d requests (%0d with data) sent under grants of %0d and %0d", what,
                       sent, sent_data, EPOCH_GRANT_HDR, EPOCH_GRANT_DATA));
    epoch_admit(128);
    wait_idle(0, 20000);

    epoch_admit(0);
    start = cycle;
    for (int i = 0; i < int'(EPOCH_GRANT_HDR) + 1; i++) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_read(30 + i, REMOTE_BASE[1] + EPOCH_BASE + 64'h9000 +
                                      64'h100 * i, 0, 6, BURST_INCR);
      issue(0, txn);
    end
    repeat (200) @(posedge clk);
    sent = requests_sent(NODE_A, 0, start + 1);
    tb_check(sent == EPOCH_GRANT_HDR,
             $sformatf("%s: %0d reads sent under a header grant of %0d", what, sent,
                       EPOCH_GRANT_HDR));
    epoch_admit(128);
    wait_idle(0, 20000);
  endtask

  // reset of node B alone
  task automatic epoch_reset_b();
    pause_poll(1);
    fork
      hold_reset(0, 1, 16);
      begin
        repeat (4) @(posedge clk);
        g_node[1].u_mgr.reset_state();
      end
    join
    apb_write(1, REG_GRANT_REQ_HDR, EPOCH_GRANT_HDR);
    apb_write(1, REG_GRANT_REQ_DATA, EPOCH_GRANT_DATA);
    program_node(1);
    resume_poll(1);
  endtask

  // probe outcomes
  typedef struct {
    epoch_cause_e cause;
    int offset;
    int placement;
    int measured;
    int unsigned tag;
    logic [AXI_RESP_W-1:0] resp;
  } epoch_probe_t;

  epoch_probe_t epoch_probes[$];

  function automatic void epoch_record(epoch_cause_e cause, int offset, int placement,
                                       int measured, acg_tb_txn txn, string what);
    epoch_probe_t probe;
    probe.cause = cause;
    probe.offset = offset;
    probe.placement = placement;
    probe.measured = measured;
    probe.tag = 0;
    foreach (hdr_events[k])
      if (hdr_events[k].monitor == 0 && hdr_events[k].opcode == OP_READ &&
          hdr_events[k].addr == ADDR_W'(txn.addr))
        probe.tag = hdr_events[k].tag;
    probe.resp = txn.rresp.size() != 0 ? txn.rresp[0] : RESP_DECERR;
    epoch_probes.push_back(probe);
    $display("FIGURE %s placement %0d offset %0d measured %0d tag %0d: %s", what, placement,
             offset, measured, probe.tag,
             txn.rresp.size() == 0 ? "no response" :
             txn.rresp[0] == RESP_OKAY ? "data" : "SLVERR");
    tb_check(txn.t_done != NEVER && txn.rresp.size() == 1,
             $sformatf("%s offset %0d: %0d R beats for %s", what, offset, txn.rresp.size(),
                       txn.describe()));
  endfunction

  // read held until its ack is back
  task automatic epoch_held_read(int unsigned id, longint unsigned addr, bit park,
                                 output acg_tb_txn txn);
    int unsigned held_before;
    longint unsigned start;
    held_before = g_node[1].u_mem.held_reads;
    g_node[1].u_mem.hold_low = addr;
    g_node[1].u_mem.hold_high = addr + 64'hFF;
    g_node[1].u_mem.hold_range = 1;
    txn = g_node[0].u_mgr.make_read(id, addr, 0, 6, BURST_INCR);
    issue(0, txn);
    start = cycle;
    while (g_node[1].u_mem.held_reads == held_before && cycle - start < EPOCH_WAIT)
      @(posedge clk);
    tb_check(g_node[1].u_mem.held_reads != held_before,
             $sformatf("read of %h did not reach node B's memory", addr));
    repeat (300) @(posedge clk);
    if (park) begin
      epoch_park_vc[0] = VC_RSP;
      epoch_park_addr[0].push_back(addr);
      epoch_park_on[0] = 1;
    end
    g_node[1].u_mem.hold_range = 0;
  endtask

  // one probe of the response edge
  task automatic epoch_probe(epoch_cause_e cause, int offset, int placement,
                             ref longint unsigned replay_delay);
    string what;
    int unsigned rises[2];
    longint unsigned addr;
    longint unsigned event_at;
    acg_tb_txn first;
    acg_tb_txn second;
    epoch_flit_t flit;
    logic [31:0] required_a;
    logic [31:0] required_b;
    int measured;
    what = cause == EPOCH_CAUSE_PEER_RESET ? "peer_reset" :
        cause == EPOCH_CAUSE_REPLAY_LIMIT ? "replay_limit" : "malformed";
    addr = REMOTE_BASE[1] + EPOCH_BASE + 64'h1000 * (epoch_probes.size() % 8);
    epoch_parked[0] = {};
    epoch_park_addr[0] = {};
    rises[0] = link_rises[0];
    rises[1] = link_rises[1];
    second = null;
    required_a = '0;
    required_b = '0;

    case (cause)
      EPOCH_CAUSE_PEER_RESET: begin
        // response around node B's first init flit
        epoch_held_read(1, addr, 1, first);
        epoch_wait_parked(0, 1, what);
        flit = epoch_parked[0][0];
        if (placement == 1) flit = epoch_to_beat1(flit);
        fault_begin(0);
        epoch_reset_b();
        epoch_wait_init(0, what, event_at);
        epoch_arm_timing(1, '0, flit.beat0);
        epoch_put(0, flit, event_at + longint'(offset));
        required_a = 32'h1 << IRQ_PEER_RESET;
      end

      EPOCH_CAUSE_REPLAY_LIMIT: begin
        // node A's flits lost until its replay limit; the first probe calibrates the delay
        longint unsigned sent;
        longint unsigned down;
        longint unsigned start;
        epoch_held_read(1, addr, 1, first);
        epoch_wait_parked(0, 1, what);
        flit = epoch_parked[0][0];
        fault_begin(0);
        fault_begin(1);
        g_node[1].u_chan.blackout = 1;
        second = g_node[0].u_mgr.make_read(2, addr + 64'h800, 0, 6, BURST_INCR);
        issue(0, second);
        sent = NEVER;
        start = cycle;
        while (sent == NEVER && cycle - start < EPOCH_WAIT) begin
          @(posedge clk);
          if (g_node[0].tx_valid && g_node[0].tx_ready && !g_node[0].tx_last &&
              g_node[0].tx_data[1:0] == FLIT_PAYLOAD)
            sent = cycle;
        end
        epoch_arm_timing(0, '0, flit.beat0);
        if (replay_delay != NEVER) begin
          @(negedge clk);
          epoch_put(0, flit, sent + replay_delay + longint'(offset));
        end
        down = NEVER;
        start = cycle;
        while (down == NEVER && cycle - start < 8 * EPOCH_REPLAY_TIMEOUT) begin
          @(negedge clk);
          if (g_node[0].tx_valid && !g_node[0].tx_last && g_node[0].tx_data[1:0] == FLIT_INIT)
            down = cycle;
        end
        g_node[1].u_chan.blackout = 0;
        tb_check(down != NEVER, $sformatf("%s: node A never took the link down", what));
        event_at = down;
        if (replay_delay == NEVER && down != NEVER) begin
          replay_delay = down - sent;
          $display("FIGURE %s first sending to first init flit of node A %0d cycles", what,
                   replay_delay);
          epoch_put(0, flit, down + longint'(offset));
        end
        required_a = (32'h1 << IRQ_REPLAY_LIMIT) | (32'h1 << IRQ_LINK_DOWN);
        required_b = 32'h1 << IRQ_PEER_RESET;
      end

      default: begin
        // kind 3 in a flit ahead of the response, or after it in either beat
        epoch_flit_t bad;
        malformed_flit_t record;
        int last_used;
        int chosen;
        epoch_held_read(1, addr, 1, first);
        epoch_wait_parked(0, 1, what);
        last_used = -1;
        for (int index = 0; index < 2 * PAY_SLOTS; index++)
          if (epoch_kind(epoch_parked[0][0], index) != EPOCH_KIND_EMPTY) last_used = index;
        if (placement == 0) begin
          bad.beat0 = '0;
          bad.beat1 = '0;
          bad.beat0[SLOT_W-1:0] = epoch_parked[0][0].beat0[SLOT_W-1:0];
          bad.beat0[EPOCH_MAP0_LSB+:2*PAY_SLOTS] = '0;
          epoch_set_kind(bad, 0, EPOCH_KIND_EMPTY);
          record.good0 = bad.beat0;
          record.good1 = bad.beat1;
          chosen = 0;
          flit = epoch_parked[0][0];
          flit.beat0[13:2] = flit.beat0[13:2] + 1'b1;
          epoch_set_kind(flit, 0, epoch_kind(flit, 0));
        end else begin
          bad = epoch_parked[0][0];
          record.good0 = bad.beat0;
          record.good1 = bad.beat1;
          chosen = placement == 2 || last_used >= int'(PAY_SLOTS) ? last_used + 1 : PAY_SLOTS;
        end
        if (chosen >= 2 * PAY_SLOTS) begin
          tb_error($sformatf("%s: no empty slot for kind 3", what));
          chosen = 2 * PAY_SLOTS - 1;
        end
        epoch_set_kind(bad, chosen, EPOCH_KIND_MALFORMED);
        if (placement != 0) flit = bad;
        record.bad0 = bad.beat0;
        record.bad1 = bad.beat1;
        malformed_flits.push_back(record);
        $display("[%0d] %s: kind 3 at payload slot %0d, response flit up to slot %0d", cycle,
                 what, chosen, last_used);
        fault_begin(0);
        fault_begin(1);
        @(negedge clk);
        event_at = cycle + 20;
        epoch_arm_timing(0, bad.beat0, flit.beat0);
        epoch_put(0, bad, event_at);
        if (placement == 0) epoch_put(0, flit, event_at + longint'(offset));
        required_a = (32'h1 << IRQ_MALFORMED) | (32'h1 << IRQ_LINK_DOWN);
        required_b = 32'h1 << IRQ_PEER_RESET;
      end
    endcase

    wait_relink(rises[0], rises[1], EPOCH_RELINK, what);
    tb_check(link_rises[0] - rises[0] == 1 && link_rises[1] - rises[1] == 1,
             $sformatf("%s offset %0d: link came up %0d times on node A and %0d on node B", what,
                       offset, link_rises[0] - rises[0], link_rises[1] - rises[1]));
    wait_idle(0, 20000);
    epoch_timing_on = 0;
    fault_end(0);
    fault_end(1);
    if (cause == EPOCH_CAUSE_PEER_RESET) apb_write(1, REG_REPLAY_TIMEOUT, EPOCH_QUIET_LINK);

    // offset from the event
    if (cause != EPOCH_CAUSE_REPLAY_LIMIT) event_at = epoch_event_seen;
    measured = epoch_response_seen == NEVER || event_at == NEVER ? EPOCH_NOT_SEEN :
        int'(epoch_response_seen) - int'(event_at);
    epoch_record(cause, offset, placement, measured, first, what);
    if (second != null)
      tb_check(second.rresp.size() == 1 && second.rresp[0] == RESP_SLVERR,
               $sformatf("%s: the read lost on the link was not answered SLVERR once", what));
    expect_irq(0, required_a, what);
    expect_irq(1, required_b, what);
    epoch_check_grants($sformatf("%s offset %0d", what, offset));
  endtask

  // both nodes restarted with small grants
  task automatic epoch_edge_start();
    knobs_set_by_test(test_label, "mem_lat_min mem_lat_max");
    hold_reset(1, 1, 16);
    g_node[0].u_mgr.reset_state();
    g_node[1].u_mgr.reset_state();
    apb_write(1, REG_GRANT_REQ_HDR, EPOCH_GRANT_HDR);
    apb_write(1, REG_GRANT_REQ_DATA, EPOCH_GRANT_DATA);
    bring_up();
    g_node[1].u_mem.latency_min = 10;
    g_node[1].u_mem.latency_max = 20;
    apb_write(1, REG_REPLAY_TIMEOUT, EPOCH_QUIET_LINK);
    apb_write(0, REG_REPLAY_TIMEOUT, EPOCH_REPLAY_TIMEOUT);
    apb_write(0, REG_REPLAY_LIMIT, EPOCH_REPLAYS);
    irq_allowed[0] = EPOCH_IRQ_ALLOWED;
    irq_allowed[1] = EPOCH_IRQ_ALLOWED;
    watch_links();
    hdr_events = {};
    record_headers = 1;
    epoch_check_grants("first session");
  endtask

  // The specification gives no cycle for the edge, so near it both outcomes pass. A beat with
  // a slot of kind 3 and every later beat deliver nothing.
  function automatic void epoch_check_edges();
    foreach (epoch_probes[i]) begin
      epoch_probe_t probe;
      probe = epoch_probes[i];
      if (probe.cause == EPOCH_CAUSE_PEER_RESET && probe.measured <= -8)
        tb_check(probe.resp == RESP_OKAY,
                 $sformatf("peer_reset offset %0d (%0d measured): response %0d, expected data",
                           probe.offset, probe.measured, probe.resp));
      if (probe.cause == EPOCH_CAUSE_PEER_RESET && probe.measured >= 2)
        tb_check(probe.resp == RESP_SLVERR,
                 $sformatf("peer_reset offset %0d (%0d measured): response %0d, %s",
                           probe.offset, probe.measured, probe.resp, "expected SLVERR"));
      if (probe.cause == EPOCH_CAUSE_MALFORMED && probe.placement != 1)
        tb_check(probe.resp == RESP_SLVERR,
                 $sformatf("malformed placement %0d offset %0d: response %0d, %s",
                           probe.placement, probe.offset, probe.resp, "expected SLVERR"));
      if (probe.cause == EPOCH_CAUSE_REPLAY_LIMIT && probe.measured <= -60)
        tb_check(probe.resp == RESP_OKAY,
                 $sformatf("replay_limit offset %0d (%0d measured): response %0d, expected data",
                           probe.offset, probe.measured, probe.resp));
      if (probe.cause == EPOCH_CAUSE_REPLAY_LIMIT && probe.measured >= 1)
        tb_check(probe.resp == RESP_SLVERR,
                 $sformatf("replay_limit offset %0d (%0d measured): response %0d, %s",
                           probe.offset, probe.measured, probe.resp, "expected SLVERR"));
    end
  endfunction

  // peer reset and malformed flit
  task automatic test_epoch_response_edge();
    longint unsigned unused;
    int peer_offsets[$];
    int malformed_offsets[$];
    epoch_edge_start();
    peer_offsets = '{-8, -5, -4, -3, -2, 2, 3, 5};
    malformed_offsets = '{2, 3, 4, 6, 12};
    unused = NEVER;
    foreach (peer_offsets[i])
      epoch_probe(EPOCH_CAUSE_PEER_RESET, peer_offsets[i], 0, unused);
    for (int offset = -4; offset <= -2; offset++)
      epoch_probe(EPOCH_CAUSE_PEER_RESET, offset, 1, unused);
    foreach (malformed_offsets[i])
      epoch_probe(EPOCH_CAUSE_MALFORMED, malformed_offsets[i], 0, unused);
    epoch_probe(EPOCH_CAUSE_MALFORMED, 0, 1, unused);
    epoch_probe(EPOCH_CAUSE_MALFORMED, 0, 2, unused);
    stop_watching();
    epoch_check_edges();
    record_headers = 0;
  endtask

  // replay limit
  task automatic test_epoch_replay_edge();
    longint unsigned replay_delay;
    int replay_offsets[$];
    epoch_edge_start();
    replay_offsets = '{-60, -12, -9, -7, -6, -5, -4, -3, -2, -1, 0, 2};
    replay_delay = NEVER;
    epoch_probe(EPOCH_CAUSE_REPLAY_LIMIT, 20, 0, replay_delay);
    foreach (replay_offsets[i])
      epoch_probe(EPOCH_CAUSE_REPLAY_LIMIT, replay_offsets[i], 0, replay_delay);
    stop_watching();
    epoch_check_edges();
    record_headers = 0;
  endtask

  `ACG_TB_TEST(test_name == "epoch_response_edge", "",
               test_epoch_response_edge();)
  `ACG_TB_TEST(test_name == "epoch_replay_edge", "",
               test_epoch_replay_edge();)

  // wire tag of node A's last request
  function automatic longint unsigned epoch_wire_tag(longint unsigned addr, longint unsigned after);
    longint unsigned found;
    found = NEVER;
    foreach (hdr_events[k])
      if (hdr_events[k].monitor == 0 && hdr_events[k].opcode < OP_READ_RESP &&
          hdr_events[k].cycle > after && hdr_events[k].addr == ADDR_W'(addr))
        found = 64'(hdr_events[k].header[EPOCH_WIRE_TAG_LSB+:EPOCH_WIRE_TAG_W]);
    return found;
  endfunction

  localparam longint unsigned EPOCH_STALE_BASE = 64'h6B_0000;
  localparam int unsigned EPOCH_REUSE_TRIES = 16;

  // stale request around node A's reset
  task automatic epoch_stale_round(int round, bit write, int offset);
    string what;
    int unsigned rises[2];
    int unsigned held_before;
    int unsigned reached;
    longint unsigned old_addr;
    longint unsigned old_tag;
    longint unsigned reset_cycle;
    longint unsigned due;
    longint unsigned start;
    bit in_time;
    bit reused;
    acg_tb_txn old;
    what = $sformatf("stale %s offset %0d", write ? "write" : "read", offset);
    old_addr = REMOTE_BASE[1] + EPOCH_STALE_BASE + 64'h1000 * round;
    held_before = write ? g_node[1].u_mem.held_writes : g_node[1].u_mem.held_reads;
    g_node[1].u_mem.hold_low = old_addr;
    g_node[1].u_mem.hold_high = old_addr + 64'hFF;
    g_node[1].u_mem.hold_range = 1;
    hdr_events = {};
    record_headers = 1;

    epoch_parked[1] = {};
    epoch_park_addr[1] = {old_addr};
    epoch_park_vc[1] = VC_REQ;
    epoch_park_on[1] = 1;
    if (write) old = g_node[0].u_mgr.make_write(4, old_addr, 0, 6, BURST_INCR, 0);
    else old = g_node[0].u_mgr.make_read(4, old_addr, 0, 6, BURST_INCR);
    issue(0, old);
    epoch_wait_parked(1, 1, what);
    old_tag = epoch_wire_tag(old_addr, 0);

    rises[0] = link_rises[0];
    rises[1] = link_rises[1];
    recovery_peer_reset(reset_cycle);
    epoch_wait_init(1, what, due);
    if (epoch_parked[1].size() != 0) epoch_put(1, epoch_parked[1][0], due + longint'(offset));
    recovery_relink(reset_cycle, rises[0], rises[1], what, in_time);
    if (!in_time) begin
      g_node[1].u_mem.hold_range = 0;
      wait_relink(rises[0], rises[1], 40000, {what, " after the memory answered"});
    end
    tb_check(link_rises[0] - rises[0] == 1 && link_rises[1] - rises[1] == 1,
             $sformatf("%s: link came up %0d times on node A and %0d on node B", what,
                       link_rises[0] - rises[0], link_rises[1] - rises[1]));
    expect_irq(1, 32'd1 << IRQ_PEER_RESET, what);
    g_node[0].u_mgr.hold = 0;

    // Reads reuse the wire tag, because a new write would wait for the old write's B on their
    // shared AXI ID. The order of tags is not specified, so reads are sent until one matches.
    reused = 0;
    for (int i = 0; i < int'(EPOCH_REUSE_TRIES) && !reused; i++) begin
      acg_tb_txn txn;
      longint unsigned addr;
      addr = REMOTE_BASE[1] + EPOCH_STALE_BASE + 64'h8000 + 64'h1000 * round + 64'h100 * i;
      txn = g_node[0].u_mgr.make_read(5, addr, 0, 6, BURST_INCR);
      issue(0, txn);
      wait_idle(0, 20000);
      reused = epoch_wire_tag(addr, reset_cycle) == old_tag;
      if (reused)
        $display("[%0d] %s: new read %0d reuses wire tag %h and is answered %0d", cycle, what, i,
                 old_tag, txn.rresp[0]);
    end
    tb_check(old_tag != NEVER && reused,
             $sformatf("%s: no new request reused wire tag %h", what, old_tag));

    // old answer in the new session
    g_node[1].u_mem.hold_range = 0;
    repeat (1000) @(posedge clk);
    reached = (write ? g_node[1].u_mem.held_writes : g_node[1].u_mem.held_reads) - held_before;
    $display("FIGURE %s: old request reached node B's memory %0d times", what, reached);
    if (offset >= 2)
      tb_check(reached == 0,
               $sformatf("%s: a request that arrived after the init flit reached node B's memory",
                         what));
    tb_check(reached <= 1, $sformatf("%s: the old request reached node B's memory %0d times",
                                     what, reached));
    recovery_check_responses(what);
    g_node[1].u_mem.hold_low = NEVER;
    g_node[1].u_mem.hold_high = 0;
    record_headers = 0;
    recovery_watch = 0;
  endtask

  task automatic test_epoch_stale_answers();
    int offsets[$];
    apb_write(1, REG_CTRL_INTERVAL, RECOVERY_CTRL_INTERVAL);
    watch_links();
    offsets = '{-10, -4, -3, -2, 2};
    foreach (offsets[i]) begin
      epoch_stale_round(2 * i, 0, offsets[i]);
      epoch_stale_round(2 * i + 1, 1, offsets[i]);
    end
    stop_watching();
  endtask

  localparam longint unsigned EPOCH_GRANULE_BASE = 64'h6C_0000;
  localparam int unsigned EPOCH_OLD_WRITES = 6;
  localparam int unsigned EPOCH_NEW_WRITES = 128;
  localparam int unsigned EPOCH_WREADY_HOLD = 2000;

  // old writes at node B's manager port
  bit epoch_port_on;
  longint unsigned epoch_aw_queue[$];
  longint unsigned epoch_old_low;
  longint unsigned epoch_old_high;
  int unsigned epoch_old_aw;
  int unsigned epoch_old_done;
  longint unsigned epoch_old_last;

  initial epoch_port_on = 0;

  always @(posedge clk)
    if (epoch_port_on && rst_n[1]) begin
      if (g_node[1].m_awvalid && g_node[1].m_awready) begin
        epoch_aw_queue.push_back(64'(g_node[1].m_awaddr));
        if (64'(g_node[1].m_awaddr) >= epoch_old_low && 64'(g_node[1].m_awaddr) <= epoch_old_high)
          epoch_old_aw++;
      end
      if (g_node[1].m_wvalid && g_node[1].m_wready && g_node[1].m_wlast &&
          epoch_aw_queue.size() != 0) begin
        longint unsigned addr;
        addr = epoch_aw_queue.pop_front();
        if (addr >= epoch_old_low && addr <= epoch_old_high) begin
          epoch_old_done++;
          epoch_old_last = cycle;
        end
      end
    end

  // old write granules around node A's reset
  task automatic epoch_granule_round(int round, int unsigned limit);
    string what;
    int unsigned rises[2];
    longint unsigned base;
    longint unsigned reset_cycle;
    longint unsigned first_init;
    longint unsigned released;
    longint unsigned ready_at;
    longint unsigned bound;
    longint unsigned start;
    bit in_time;
    acg_tb_txn fresh[$];
    what = $sformatf("granules admit %0d", limit);
    base = REMOTE_BASE[1] + EPOCH_GRANULE_BASE + 64'h1_0000 * round;
    apb_write(1, REG_ADMIT_LIMIT + 12'(4 * node_ids[0]), limit);
    hdr_events = {};
    record_headers = 1;
    epoch_aw_queue = {};
    epoch_old_low = base;
    epoch_old_high = base + 64'h7FFF;
    epoch_old_aw = 0;
    epoch_old_done = 0;
    epoch_old_last = NEVER;
    epoch_port_on = 1;
    g_node[1].u_mem.hold_wready = 1;
    for (int i = 0; i < int'(EPOCH_OLD_WRITES); i++) begin
      acg_tb_txn txn;
      txn = g_node[0].u_mgr.make_write(i, base + 64'h100 * i, 1, 7, BURST_INCR, 0);
      issue(0, txn);
    end
    wait_requests_at_b(base, base + 64'h7FFF, 0, EPOCH_OLD_WRITES, what);
    repeat (300) @(posedge clk);

    // reset of node A, new writes queued
    rises[0] = link_rises[0];
    rises[1] = link_rises[1];
    recovery_peer_reset(reset_cycle);
    g_node[0].u_mgr.hold = 0;
    fork
      for (int i = 0; i < int'(EPOCH_NEW_WRITES); i++) begin
        acg_tb_txn txn;
        txn = g_node[0].u_mgr.make_write(i % 16, base + 64'h8000 + 64'h100 * i, 1, 7, BURST_INCR,
                                         i % 3 == 0);
        fresh.push_back(txn);
        issue(0, txn);
      end
      begin
        // queued old writes stay dropped
        start = cycle;
        while (recovery_peer_init == NEVER && cycle - start < EPOCH_WAIT) @(posedge clk);
        repeat (20) @(posedge clk);
        apb_write(1, REG_ADMIT_LIMIT + 12'(4 * node_ids[0]), 128);
        while (cycle < recovery_peer_init + EPOCH_WREADY_HOLD) @(posedge clk);
        released = cycle;
        g_node[1].u_mem.hold_wready = 0;
      end
    join
    wait_relink(rises[0], rises[1], EPOCH_RELINK, what);
    wait_idle(0, 40000);
    epoch_port_on = 0;

    // drop within 2N + 16 cycles, then an init interval
    first_init = first_b_init(recovery_peer_init);
    ready_at = recovery_peer_init;
    if (epoch_old_aw != 0 && epoch_old_last != NEVER && epoch_old_last > ready_at)
      ready_at = epoch_old_last;
    bound = 2 * EPOCH_OLD_WRITES + 16 + RECOVERY_CTRL_INTERVAL + RECOVERY_PIPELINE;
    $display("FIGURE %s: %0d old writes issued, %0d completed at node B's memory", what,
             epoch_old_aw, epoch_old_done);
    $display("FIGURE %s: node A's init at node B %0d, WREADY released %0d, last old W %0d, %s %0d",
             what, recovery_peer_init, released, epoch_old_last, "first init of node B",
             first_init);
    tb_check(first_init != NEVER && first_init <= ready_at + bound,
             $sformatf("%s: node B's first init flit at %0d, %0d cycles after %0d, bound %0d",
                       what, first_init, first_init - ready_at, ready_at, bound));
    if (epoch_old_aw == 0)
      tb_check(first_init < released,
               $sformatf("%s: node B waited for WREADY with no old write issued", what));
    tb_check(epoch_old_aw <= limit,
             $sformatf("%s: %0d old writes reached node B's memory under an admission limit of %0d",
                       what, epoch_old_aw, limit));
    tb_check(epoch_old_done == epoch_old_aw,
             $sformatf("%s: %0d of %0d old writes issued to node B's memory completed", what,
                       epoch_old_done, epoch_old_aw));
    tb_check(link_rises[0] - rises[0] == 1 && link_rises[1] - rises[1] == 1,
             $sformatf("%s: link came up %0d times on node A and %0d on node B", what,
                       link_rises[0] - rises[0], link_rises[1] - rises[1]));
    foreach (fresh[i])
      tb_check(fresh[i].got_b && fresh[i].bresp == RESP_OKAY,
               $sformatf("%s: %s answered %0d", what, fresh[i].describe(), fresh[i].bresp));
    expect_irq(1, 32'd1 << IRQ_PEER_RESET, what);
    recovery_check_responses(what);
    record_headers = 0;
    recovery_watch = 0;
  endtask

  task automatic test_epoch_init_granules();
    int unsigned limits[$];
    apb_write(1, REG_CTRL_INTERVAL, RECOVERY_CTRL_INTERVAL);
    watch_links();
    limits = '{0, 1, 3, 128};
    foreach (limits[i]) epoch_granule_round(i, limits[i]);
    stop_watching();

    // read back
    for (int round = 0; round < limits.size(); round++)
      for (int i = 0; i < 8; i++) begin
        acg_tb_txn txn;
        txn = g_node[0].u_mgr.make_read(i, REMOTE_BASE[1] + EPOCH_GRANULE_BASE +
                                        64'h1_0000 * round + 64'h8000 + 64'h1000 * i, 1, 7,
                                        BURST_INCR);
        issue(0, txn);
      end
    wait_idle(0, 20000);
  endtask

  `ACG_TB_TEST(test_name == "epoch_stale_answers", "",
               test_epoch_stale_answers();)
  `ACG_TB_TEST(test_name == "epoch_init_granules", "",
               test_epoch_init_granules();)
