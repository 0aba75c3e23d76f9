`ifndef ACG_TB_COMPLETER_B
  // figures of the link-layer chapter
  localparam int unsigned LINK_PROBE_BUFFER_FLITS = 144;
  localparam int unsigned LINK_PROBE_TIMEOUT_RESET = 1024;
  localparam int unsigned LINK_PROBE_QUIET = 1000;
  localparam int unsigned LINK_PROBE_PIPELINE = 8;
  localparam int unsigned LINK_PROBE_FLAG_WAIT = 4000;
  localparam int unsigned LINK_PROBE_ACK_TIMEOUT = 512;
  localparam int unsigned LINK_PROBE_RELINK = 20000;
  localparam int unsigned LINK_PROBE_FULL_FLITS = 500;
  localparam int unsigned LINK_PROBE_FULL_LIMIT = 40000;
  localparam longint unsigned LINK_PROBE_FEC_BASE = 64'h6C_0000;
  localparam longint unsigned LINK_PROBE_ACK_BASE = 64'h6D_0000;
  // next sequence number, last ack received, own ack, nak counts and lane mask
  localparam logic [SLOT_W-1:0] LINK_PROBE_RECORD_MASK = {64'd0, 64'hFFFF_FFFF_FFFF_FFFF};

  typedef struct {
    longint unsigned cycle;
    logic [SEQ_W-1:0] first;
    logic [SEQ_W-1:0] newest;
    int unsigned length;
  } link_probe_run_t;

  // payload flits at each transmit port, and the last ack at each receive port
  link_probe_run_t link_probe_runs[2][$];
  bit link_probe_known[2];
  bit link_probe_replaying[2];
  logic [SEQ_W-1:0] link_probe_newest[2];
  logic [SEQ_W-1:0] link_probe_previous[2];
  logic [SLOT_W-1:0] link_probe_header[2];
  longint unsigned link_probe_header_cycle[2];
  longint unsigned link_probe_sent_at[2][1 << SEQ_W];
  logic [SEQ_W-1:0] link_probe_ack_in[2];
  int unsigned link_probe_unacked_max[2];
  bit link_probe_unacked_check[2];

  // drops aimed at node B's fresh flits by their count of unacknowledged flits
  bit link_probe_armed;
  int unsigned link_probe_threshold;
  logic [3:0] link_probe_drops;
  logic [SEQ_W-1:0] link_probe_trigger;

  initial begin
    for (int n = 0; n < 2; n++) begin
      link_probe_known[n] = 0;
      link_probe_replaying[n] = 0;
      link_probe_ack_in[n] = '1;
      link_probe_unacked_max[n] = 0;
      link_probe_unacked_check[n] = 0;
    end
    link_probe_armed = 0;
  end

  function automatic void link_probe_rx(int n, logic valid, logic last,
                                        logic [SLOT_W-1:0] header);
    link_hdr_t link;
    link = link_hdr_t'(header);
    if (!valid || last) return;
    // the ack field reads 0xFFF at link up
    link_probe_ack_in[n] = link.kind == FLIT_INIT ? '1 : link.ack;
  endfunction

  // a fresh flit is one past the newest, anything else belongs to a replay run
  function automatic void link_probe_tx(int n, logic beat, logic last, logic [SLOT_W-1:0] header);
    link_hdr_t link;
    if (!beat) return;
    if (!last) begin
      link_probe_header[n] = header;
      link_probe_header_cycle[n] = cycle;
      return;
    end
    link = link_hdr_t'(link_probe_header[n]);
    if (link.kind == FLIT_INIT) begin
      link_probe_known[n] = 0;
      link_probe_replaying[n] = 0;
      return;
    end
    if (link.kind != FLIT_PAYLOAD) return;

    if (!link_probe_known[n] || link.seq == link_probe_newest[n] + 1'b1) begin
      int unsigned unacked;
      link_probe_known[n] = 1;
      link_probe_replaying[n] = 0;
      link_probe_newest[n] = link.seq;
      link_probe_sent_at[n][link.seq] = link_probe_header_cycle[n];
      unacked = int'(SEQ_W'(link.seq - link_probe_ack_in[n]));
      if (link_probe_unacked_check[n]) begin
        if (unacked > link_probe_unacked_max[n]) link_probe_unacked_max[n] = unacked;
        if (unacked > LINK_PROBE_BUFFER_FLITS)
          tb_error($sformatf("node %0d sent fresh flit %0d with %0d flits unacknowledged", n,
                             link.seq, unacked));
      end

      // the channel takes the flit at the next edge, so a drop added now still meets it
      if (n == 1 && link_probe_armed && unacked >= link_probe_threshold) begin
        link_probe_armed = 0;
        link_probe_trigger = link.seq;
        for (int offset = 0; offset < 4; offset++)
          if (link_probe_drops[offset]) g_node[0].u_chan.add_drop(link.seq + SEQ_W'(offset), 0, 1);
        $display("[%0d] node B fresh flit %0d sent with %0d unacknowledged, drops armed", cycle,
                 link.seq, unacked);
      end
    end else if (link_probe_replaying[n] && link.seq == link_probe_previous[n] + 1'b1) begin
      link_probe_run_t run;
      run = link_probe_runs[n].pop_back();
      run.length++;
      link_probe_runs[n].push_back(run);
    end else begin
      link_probe_run_t run;
      run.cycle = link_probe_header_cycle[n];
      run.first = link.seq;
      run.newest = link_probe_newest[n];
      run.length = 1;
      link_probe_runs[n].push_back(run);
      link_probe_replaying[n] = 1;
    end
    link_probe_previous[n] = link.seq;
  endfunction

  always @(negedge clk) begin
    link_probe_rx(0, g_node[0].rx_valid, g_node[0].rx_last, g_node[0].rx_data[SLOT_W-1:0]);
    link_probe_rx(1, g_node[1].rx_valid, g_node[1].rx_last, g_node[1].rx_data[SLOT_W-1:0]);
    link_probe_tx(0, g_node[0].tx_valid && g_node[0].tx_ready, g_node[0].tx_last,
                  g_node[0].tx_data[SLOT_W-1:0]);
    link_probe_tx(1, g_node[1].tx_valid && g_node[1].tx_ready, g_node[1].tx_last,
                  g_node[1].tx_data[SLOT_W-1:0]);
  end

  // every replay run of node n since the given count starts at first and resends each flit
  // up to the newest one sent before it
  task automatic link_probe_check_runs(int n, int unsigned since, int unsigned expected,
                                       logic [SEQ_W-1:0] first, string what);
    int unsigned runs;
    runs = link_probe_runs[n].size() - since;
    $display("FIGURE link_probe %s: replay runs of node %s %0d", what, n == 0 ? "A" : "B", runs);
    tb_check(runs == expected, $sformatf("%s: node %0d made %0d replay runs, expected %0d", what,
                                         n, runs, expected));
    for (int unsigned k = since; k < link_probe_runs[n].size(); k++) begin
      link_probe_run_t run;
      run = link_probe_runs[n][k];
      $display("FIGURE link_probe %s: run at %0d from %0d, %0d flits, newest %0d", what,
               run.cycle, run.first, run.length, run.newest);
      tb_check(run.first == first && run.length == int'(SEQ_W'(run.newest - first)) + 1,
               $sformatf("%s: replay run of %0d flits from %0d, expected %0d to the newest, %0d",
                         what, run.length, run.first, first, run.newest));
    end
  endtask

  // the uncorrectable-FEC flag set on chosen beats of node A's payload flit seq while the
  // channel holds it, so that its CRC stays good
  task automatic link_probe_flag(logic [SEQ_W-1:0] seq, bit on_beat0, bit on_beat1,
                                 output logic [SLOT_W-1:0] header);
    longint unsigned start;
    start = cycle;
    header = '0;
    while (cycle - start < LINK_PROBE_FLAG_WAIT) begin
      @(negedge clk);
      for (int i = 0; i + 1 < g_node[1].u_chan.line.size(); i++) begin
        link_hdr_t link;
        link = link_hdr_t'(g_node[1].u_chan.line[i].data[SLOT_W-1:0]);
        if (g_node[1].u_chan.line[i].last || !g_node[1].u_chan.line[i+1].last ||
            link.kind != FLIT_PAYLOAD || link.seq != seq)
          continue;
        if (on_beat0) g_node[1].u_chan.line[i].fec = 1'b1;
        if (on_beat1) g_node[1].u_chan.line[i+1].fec = 1'b1;
        g_node[1].u_chan.flits_fec++;
        header = g_node[1].u_chan.line[i].data[SLOT_W-1:0];
        return;
      end
    end
    tb_error($sformatf("fec_beat: flit %0d of node A never reached the channel", seq));
  endtask

  // one payload flit of node A flagged, followed by more payload or alone on the link
  task automatic link_probe_fec_round(bit on_beat0, bit on_beat1, bit followed);
    string what;
    logic [SEQ_W-1:0] seq;
    logic [NAK_W-1:0] nak_before;
    logic [SLOT_W-1:0] header;
    int unsigned runs_before;
    int unsigned naks_before;
    int unsigned fec_before;
    what = $sformatf("fec_beat %s, %s", on_beat0 && on_beat1 ? "both beats" :
                     on_beat0 ? "beat 0" : "beat 1", followed ? "followed" : "alone");
    quiet(LINK_PROBE_QUIET);
    counters_snapshot(0);
    counters_snapshot(1);
    runs_before = link_probe_runs[0].size();
    naks_before = g_node[0].u_chan.nak_changes;
    nak_before = g_node[0].u_chan.nak_last;
    fec_before = g_node[1].u_mon_rx.fec_flits;
    seq = link_probe_newest[0] + 1'b1;
    fork
      link_probe_flag(seq, on_beat0, on_beat1, header);
      for (int i = 0; i < (followed ? 8 : 1); i++) begin
        acg_tb_txn txn;
        single_read(0, i, REMOTE_BASE[1] + LINK_PROBE_FEC_BASE + 64'h100 * i, 0, txn);
      end
    join
    wait_idle(0, 20000);
    quiet(LINK_PROBE_QUIET);

    // discarded whole and counted once, then recovered by one replay from that flit
    tb_check(g_node[1].u_mon_rx.fec_flits - fec_before == 1,
             $sformatf("%s: the flag reached node B on %0d flits", what,
                       g_node[1].u_mon_rx.fec_flits - fec_before));
    counter_check(1, CNT_CRC_ERRORS, 1, 0, what);
    check_log(1, ERR_CRC, 1, 0, CAUSE_CRC_FEC, '1, header, what);
    expect_irq(1, 32'd1 << IRQ_CRC_ERROR, what);
    link_probe_check_runs(0, runs_before, 1, seq, what);
    counter_check(0, CNT_REPLAYS, 1, 0, what);
    if (followed) begin
      // the gap shows on the next flit
      tb_check(g_node[0].u_chan.nak_changes - naks_before == 1,
               $sformatf("%s: node B changed its nak count %0d times", what,
                         g_node[0].u_chan.nak_changes - naks_before));
      check_log(1, ERR_NAK, 1, 0, CAUSE_NAK_GAP, NAK_RECORD_MASK,
                nak_record(seq, seq + 1'b1, nak_before + 1'b1), what);
    end else begin
      // nothing exposes the loss, so only the replay timeout recovers it
      tb_check(g_node[0].u_chan.nak_changes == naks_before,
               $sformatf("%s: node B sent a nak with no later flit", what));
      log_must_be_empty(1, ERR_NAK, what);
      if (link_probe_runs[0].size() > runs_before) begin
        longint unsigned waited;
        waited = link_probe_runs[0][runs_before].cycle - link_probe_sent_at[0][seq];
        $display("FIGURE link_probe %s: replay %0d cycles after the flit", what, waited);
        // the chapter gives the timeout but not where it is taken in the transmit pipeline, so
        // only a replay more than that pipeline's depth early fails
        tb_check(waited + LINK_PROBE_PIPELINE >= LINK_PROBE_TIMEOUT_RESET,
                 $sformatf("%s: replay %0d cycles after the flit, timeout %0d", what, waited,
                           LINK_PROBE_TIMEOUT_RESET));
      end
    end
    counter_follows(1, CNT_NAKS_SENT, 0, what);
  endtask

  task automatic test_link_fec_beat();
    acg_tb_txn txn;
    single_read(0, 0, REMOTE_BASE[1] + LINK_PROBE_FEC_BASE, 0, txn);
    wait_idle(0, 20000);
    for (int followed = 1; followed >= 0; followed--) begin
      link_probe_fec_round(1, 0, followed);
      link_probe_fec_round(0, 1, followed);
      link_probe_fec_round(1, 1, followed);
    end
  endtask

  // node B's acks of node A's last flit are lost a number of times on a link where node B has
  // nothing else to send, with node A's replay limit at that number, above it or one below
  task automatic link_probe_ack_round(int unsigned limit, int unsigned losses);
    string what;
    bit down;
    acg_tb_txn txn;
    int unsigned runs_before;
    int unsigned naks_before;
    int unsigned drops_before;
    int unsigned control_before;
    int unsigned payload_before;
    int unsigned control_sent;
    int unsigned payload_sent;
    int unsigned falls[2];
    int unsigned rises[2];
    logic [SEQ_W-1:0] last_flit;
    logic [SEQ_W-1:0] peer_flit;
    longint unsigned start;
    what = $sformatf("ack_lost limit %0d, %0d acks lost", limit, losses);
    down = losses > limit;
    quiet(LINK_PROBE_QUIET);
    apb_write(0, REG_REPLAY_LIMIT, limit);
    counters_snapshot(0);
    counters_snapshot(1);
    runs_before = link_probe_runs[0].size();
    naks_before = g_node[0].u_chan.nak_changes;
    falls = link_falls;
    rises = link_rises;

    // a read, then only the ack of node A's credit return is owed by node B
    txn = g_node[0].u_mgr.make_read(1, REMOTE_BASE[1] + LINK_PROBE_ACK_BASE + 64'h100 * losses,
                                    0, 6, BURST_INCR);
    issue(0, txn);
    wait_idle(0, 20000);
    peer_flit = link_probe_newest[1];
    drops_before = g_node[0].u_chan.blackout_drops;
    control_before = g_node[1].u_mon_tx.flits_control;
    payload_before = g_node[1].u_mon_tx.flits_payload;
    g_node[0].u_chan.blackout = 1;
    start = cycle;
    while (g_node[0].u_chan.blackout_drops - drops_before < losses &&
           cycle - start < (losses + 1) * (LINK_PROBE_ACK_TIMEOUT + 2000))
      @(negedge clk);
    g_node[0].u_chan.blackout = 0;
    control_sent = g_node[1].u_mon_tx.flits_control - control_before;
    payload_sent = g_node[1].u_mon_tx.flits_payload - payload_before;
    last_flit = link_probe_newest[0];
    tb_check(g_node[0].u_chan.blackout_drops - drops_before == losses,
             $sformatf("%s: %0d flits of node B lost", what,
                       g_node[0].u_chan.blackout_drops - drops_before));
    tb_check(control_sent == losses && payload_sent == 0,
             $sformatf("%s: node B sent %0d control and %0d payload flits into the loss", what,
                       control_sent, payload_sent));

    if (!down) begin
      quiet(4 * LINK_PROBE_ACK_TIMEOUT);
      // the last ack arrived, so the link stayed up and no replay followed it
      link_probe_check_runs(0, runs_before, losses, last_flit, what);
      counter_check(0, CNT_REPLAYS, losses, 0, what);
      tb_check(g_node[1].u_mon_tx.flits_control - control_before == losses + 1 &&
               g_node[1].u_mon_tx.flits_payload == payload_before,
               $sformatf("%s: node B sent %0d control and %0d payload flits, expected %0d and 0",
                         what, g_node[1].u_mon_tx.flits_control - control_before,
                         g_node[1].u_mon_tx.flits_payload - payload_before, losses + 1));
      tb_check(link_falls[0] == falls[0] && link_falls[1] == falls[1],
               $sformatf("%s: the link went down", what));
      irq_must_be_clear(0, IRQ_REPLAY_LIMIT, what);
      irq_must_be_clear(0, IRQ_LINK_DOWN, what);
      irq_must_be_clear(1, IRQ_PEER_RESET, what);
    end else begin
      start = cycle;
      while (link_falls[0] == falls[0] && cycle - start < 2 * LINK_PROBE_ACK_TIMEOUT + 2000)
        @(posedge clk);
      tb_check(link_falls[0] != falls[0],
               $sformatf("%s: node A kept the link up after its replay limit", what));
      wait_relink(rises[0], rises[1], LINK_PROBE_RELINK, what);
      link_probe_check_runs(0, runs_before, limit, last_flit, what);
      counter_check(0, CNT_REPLAYS, limit, 0, what);
      expect_irq(0, (32'd1 << IRQ_REPLAY_LIMIT) | (32'd1 << IRQ_LINK_DOWN), what);
      expect_irq(1, 32'd1 << IRQ_PEER_RESET, what);
      // the record of the link state as node A left the up state
      check_log(0, ERR_REPLAY_LIMIT, 1, 0, CAUSE_DOWN_REPLAY_LIMIT, LINK_PROBE_RECORD_MASK,
                {64'd0, 8'h0F, 8'd0, 4'd0, peer_flit, 4'd0, last_flit - 1'b1, 4'd0,
                 last_flit + 1'b1}, what);
      check_log(0, ERR_LINK_DOWN, 1, 0, CAUSE_DOWN_REPLAY_LIMIT, LINK_PROBE_RECORD_MASK,
                {64'd0, 8'h0F, 8'd0, 4'd0, peer_flit, 4'd0, last_flit - 1'b1, 4'd0,
                 last_flit + 1'b1}, what);
      check_log(1, ERR_LINK_DOWN, 1, 0, CAUSE_DOWN_PEER_RESET, '0, '0, what);
    end
    tb_check(g_node[0].u_chan.nak_changes == naks_before,
             $sformatf("%s: node B sent a nak for a duplicate", what));
    counter_check(1, CNT_NAKS_SENT, 0, 0, what);
  endtask

  task automatic test_link_ack_lost();
    apb_write(0, REG_REPLAY_TIMEOUT, LINK_PROBE_ACK_TIMEOUT);
    watch_links();
    irq_allowed[0] = LINK_FAULT_SIDE_EFFECTS;
    irq_allowed[1] = LINK_FAULT_SIDE_EFFECTS;
    for (int unsigned limit = 2; limit >= 1; limit--)
      for (int unsigned losses = 1; losses <= limit + 1; losses++)
        link_probe_ack_round(limit, losses);
    stop_watching();
    apb_write(0, REG_REPLAY_LIMIT, 16);
    apb_write(0, REG_REPLAY_TIMEOUT, LINK_PROBE_TIMEOUT_RESET);
    traffic_both(40);
  endtask

  // node B's replay buffer fills under 256-byte reads from node A, and node B's flits at and
  // around the fill point are lost
  task automatic link_probe_full_round(int unsigned delay, int unsigned threshold,
                                       logic [3:0] drops);
    string what;
    int unsigned runs_before;
    int unsigned naks_before;
    int unsigned hits_before;
    int unsigned fresh_before;
    int unsigned first_offset;
    longint unsigned start;
    first_offset = 0;
    while (!drops[first_offset]) first_offset++;
    what = $sformatf("replay_full delay %0d, drops %b after the flit sent with %0d unacked",
                     delay, drops, threshold);
    quiet(LINK_PROBE_QUIET);
    g_node[0].u_chan.delay = delay;
    g_node[1].u_chan.delay = delay;
    counters_snapshot(0);
    counters_snapshot(1);
    runs_before = link_probe_runs[1].size();
    naks_before = g_node[1].u_chan.nak_changes;
    hits_before = g_node[0].u_chan.directive_hits;
    fresh_before = g_node[0].u_chan.fresh_flits;
    link_probe_unacked_max[1] = 0;
    link_probe_unacked_check[1] = 1;
    link_probe_threshold = threshold;
    link_probe_drops = drops;
    link_probe_armed = 1;
    traffic_stop = 0;
    fork
      full_traffic(0, 0);
      begin
        start = cycle;
        while (g_node[0].u_chan.fresh_flits - fresh_before < LINK_PROBE_FULL_FLITS &&
               cycle - start < LINK_PROBE_FULL_LIMIT)
          @(posedge clk);
        traffic_stop = 1;
      end
    join
    wait_idle(0, 40000);
    quiet(LINK_PROBE_QUIET);
    link_probe_unacked_check[1] = 0;
    $display("FIGURE link_probe %s: most flits of node B unacknowledged %0d", what,
             link_probe_unacked_max[1]);

    tb_check(!link_probe_armed, $sformatf("%s: node B never had %0d flits unacknowledged", what,
                                          threshold));
    link_probe_armed = 0;
    tb_check(g_node[0].u_chan.directive_hits - hits_before == $countones(drops),
             $sformatf("%s: %0d of %0d drops met their flits", what,
                       g_node[0].u_chan.directive_hits - hits_before, $countones(drops)));
    // one gap, one nak and one replay from the first lost flit
    link_probe_check_runs(1, runs_before, 1, link_probe_trigger + SEQ_W'(first_offset), what);
    tb_check(g_node[1].u_chan.nak_changes - naks_before == 1,
             $sformatf("%s: node A changed its nak count %0d times", what,
                       g_node[1].u_chan.nak_changes - naks_before));
    counter_follows(1, CNT_REPLAYS, 0, what);
    counter_follows(0, CNT_NAKS_SENT, 0, what);
  endtask

  task automatic test_link_replay_full();
    knobs_set_by_test(test_label, "chan_delay");
    link_probe_full_round(150, LINK_PROBE_BUFFER_FLITS - 1, 4'b0011);
    link_probe_full_round(150, LINK_PROBE_BUFFER_FLITS, 4'b0001);
    link_probe_full_round(150, LINK_PROBE_BUFFER_FLITS, 4'b0011);
    link_probe_full_round(150, LINK_PROBE_BUFFER_FLITS, 4'b0010);
    link_probe_full_round(150, LINK_PROBE_BUFFER_FLITS, 4'b0101);
    link_probe_full_round(140, LINK_PROBE_BUFFER_FLITS, 4'b0011);
    quiet(LINK_PROBE_QUIET);
    g_node[0].u_chan.delay = 100;
    g_node[1].u_chan.delay = 100;
  endtask

  `ACG_TB_TEST(test_name == "link_fec_beat", "",
               test_link_fec_beat();)
  `ACG_TB_TEST(test_name == "link_ack_lost", "",
               test_link_ack_lost();)
  `ACG_TB_TEST(test_name == "link_replay_full", "",
               test_link_replay_full();)
`endif
