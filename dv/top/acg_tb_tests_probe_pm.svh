`ifndef ACG_TB_COMPLETER_B
  `define ACG_TB_NODE_VALUE(NODE, EXPR) ((NODE) == 0 ? g_node[0].EXPR : g_node[1].EXPR)

  // The specification gives no cycle count from a received header to the flit that answers
  // it. A header is taken here to be in use 16 cycles after its beat 0 reached the receive
  // port (two beats, the CRC stages and the commit), and a replay that the header starts must
  // have sent its first flit 64 cycles later, several flit times at x1. A replay left to the
  // replay timer or to the nak repeat (4,096 cycles at x1) fails that bound.
  localparam int unsigned PM_PROBE_RX_TAKE = 16;
  localparam int unsigned PM_PROBE_REPLAY_START = 64;
  localparam int unsigned PM_PROBE_SETTLE = 600;
  localparam int unsigned PM_PROBE_IDLE_WAIT = 20000;
  localparam int unsigned PM_PROBE_IDLE_KEPT = 1500;

  typedef enum int {
    PM_PROBE_ADVERTISED,
    PM_PROBE_AGREED,
    PM_PROBE_PEER_REQUESTED,
    PM_PROBE_REQUESTED,
    PM_PROBE_ACKED,
    PM_PROBE_ACK_FELL
  } pm_probe_phase_e;

  typedef struct {
    logic [LANES-1:0] mask;
    bit joint;
    longint unsigned rise;
    longint unsigned ack_rise;
    longint unsigned ack_fall;
  } pm_probe_request_t;

  bit pm_probe_on;
  int unsigned pm_probe_faults;
  int unsigned pm_probe_held[2];

  // lane requests of each node as seen at its PCS port
  pm_probe_request_t pm_probe_requests[2][$];
  logic pm_probe_req_q[2];
  logic pm_probe_ack_q[2];

  // payload stream of each node, and the flit that a receive tap took out of it
  logic [SEQ_W-1:0] pm_probe_newest[2];
  bit pm_probe_newest_known[2];
  logic [SEQ_W-1:0] pm_probe_lost_seq[2];
  longint unsigned pm_probe_lost_cycle[2];
  longint unsigned pm_probe_resent[2];
  longint unsigned pm_probe_nak_arrival[2];
  logic [NAK_W-1:0] pm_probe_rx_nak[2];
  bit pm_probe_rx_nak_known[2];

  // first payload flit after each joint acknowledge
  bit pm_probe_first_armed[2];
  longint unsigned pm_probe_first_cycle[2];
  logic [SEQ_W-1:0] pm_probe_first_seq[2];
  bit pm_probe_first_fresh[2];

  initial begin
    pm_probe_on = 0;
    pm_probe_faults = 0;
    for (int n = 0; n < 2; n++) begin
      pm_probe_req_q[n] = 1'b0;
      pm_probe_ack_q[n] = 1'b0;
      pm_probe_newest_known[n] = 0;
      pm_probe_lost_cycle[n] = NEVER;
      pm_probe_resent[n] = NEVER;
      pm_probe_nak_arrival[n] = NEVER;
      pm_probe_rx_nak_known[n] = 0;
      pm_probe_first_armed[n] = 0;
      pm_probe_first_cycle[n] = NEVER;
    end
  end

  function automatic width_e pm_probe_width_of(logic [LANES-1:0] mask);
    case (mask)
      4'b1111: return WIDTH_X4;
      4'b0011: return WIDTH_X2;
      4'b0001: return WIDTH_X1;
      default: return WIDTH_IDLE;
    endcase
  endfunction

  function automatic void pm_probe_fault(string msg);
    pm_probe_faults++;
    if (pm_probe_faults <= 10) tb_error(msg);
  endfunction

  // A side holds payload from the flit boundary after agreement until its acknowledge, and its
  // target is fixed from the request, so every flit sent while a lane-count request waits is a
  // control flit with the requested target and mask and pm.quiesced set.
  task automatic pm_probe_tx(int n, logic beat0, logic [SLOT_W-1:0] header_bits, logic req,
                             logic ack, logic [LANES-1:0] mask, logic [LANES-1:0] lanes);
    link_hdr_t link;
    int last;
    last = pm_probe_requests[n].size() - 1;
    link = link_hdr_t'(header_bits);
    if (req && !pm_probe_req_q[n]) begin
      pm_probe_request_t record;
      record.mask = mask;
      record.joint = mask != 4'b0000 && lanes != 4'b0000 && mask != lanes;
      record.rise = cycle;
      record.ack_rise = NEVER;
      record.ack_fall = NEVER;
      pm_probe_requests[n].push_back(record);
      last++;
    end
    if (beat0 && link.kind != FLIT_INIT) begin
      if (link.kind == FLIT_PAYLOAD) begin
        bit fresh;
        fresh = !pm_probe_newest_known[n] || link.seq == pm_probe_newest[n] + 1'b1;
        if (fresh) begin
          pm_probe_newest[n] = link.seq;
          pm_probe_newest_known[n] = 1;
        end
        if (pm_probe_lost_cycle[n] != NEVER && pm_probe_resent[n] == NEVER &&
            link.seq == pm_probe_lost_seq[n])
          pm_probe_resent[n] = cycle;
        if (pm_probe_first_armed[n]) begin
          pm_probe_first_armed[n] = 0;
          pm_probe_first_cycle[n] = cycle;
          pm_probe_first_seq[n] = link.seq;
          pm_probe_first_fresh[n] = fresh;
        end
      end
      if (req && !ack && last >= 0 && pm_probe_requests[n][last].joint) begin
        if (link.kind == FLIT_PAYLOAD)
          pm_probe_fault($sformatf("node %0d sent payload flit %0d while its lane request %b waited",
                                   n, link.seq, mask));
        if (link.pm.target != pm_probe_width_of(mask) || link.pm.mask != mask ||
            !link.pm.quiesced)
          pm_probe_fault($sformatf("node %0d sent target %0d mask %b quiesced %0d while its lane request %b waited",
                                   n, link.pm.target, link.pm.mask, link.pm.quiesced, mask));
      end
    end

    // acknowledges after the beat, so that the first payload flit after one is the next beat
    if (last >= 0) begin
      if (ack && !pm_probe_ack_q[n]) begin
        pm_probe_requests[n][last].ack_rise = cycle;
        if (pm_probe_requests[n][last].joint) begin
          pm_probe_first_armed[n] = 1;
          pm_probe_first_cycle[n] = NEVER;
        end
      end
      if (!ack && pm_probe_ack_q[n]) pm_probe_requests[n][last].ack_fall = cycle;
    end
    pm_probe_req_q[n] = req;
    pm_probe_ack_q[n] = ack;
  endtask

  // nak counts arriving at node n, and the payload flit of the peer that the tap dropped
  task automatic pm_probe_rx(int n, logic beat0, logic dropped, logic [SLOT_W-1:0] header_bits);
    link_hdr_t link;
    int sender;
    sender = 1 - n;
    link = link_hdr_t'(header_bits);
    if (!beat0 || link.kind == FLIT_INIT) return;
    if (dropped) begin
      if (link.kind == FLIT_PAYLOAD) begin
        pm_probe_lost_seq[sender] = link.seq;
        pm_probe_lost_cycle[sender] = cycle;
        pm_probe_resent[sender] = NEVER;
        pm_probe_nak_arrival[sender] = NEVER;
      end
      return;
    end
    if (pm_probe_rx_nak_known[n] && link.nak != pm_probe_rx_nak[n] &&
        pm_probe_lost_cycle[n] != NEVER && pm_probe_nak_arrival[n] == NEVER &&
        cycle > pm_probe_lost_cycle[n])
      pm_probe_nak_arrival[n] = cycle;
    pm_probe_rx_nak[n] = link.nak;
    pm_probe_rx_nak_known[n] = 1;
  endtask

  always @(posedge clk) begin
    if (pm_probe_on) begin
      pm_probe_tx(0, g_node[0].tx_beat && !g_node[0].tx_last, g_node[0].tx_data[SLOT_W-1:0],
                  g_node[0].pcs_req, g_node[0].pcs_ack, g_node[0].pcs_lane_mask,
                  g_node[0].pcs_lanes);
      pm_probe_tx(1, g_node[1].tx_beat && !g_node[1].tx_last, g_node[1].tx_data[SLOT_W-1:0],
                  g_node[1].pcs_req, g_node[1].pcs_ack, g_node[1].pcs_lane_mask,
                  g_node[1].pcs_lanes);
      pm_probe_rx(0, g_node[0].rx_valid && !g_node[0].rx_last, tap_drop[0],
                  g_node[0].rx_data[SLOT_W-1:0]);
      pm_probe_rx(1, g_node[1].rx_valid && !g_node[1].rx_last, tap_drop[1],
                  g_node[1].rx_data[SLOT_W-1:0]);
    end
  end

  task automatic pm_probe_write(int node, logic [11:0] addr, logic [31:0] value,
                                output longint unsigned access_end);
    apb_write(node, addr, value);
    access_end = `ACG_TB_NODE_VALUE(node, u_apb.released);
  endtask

  function automatic int unsigned pm_probe_joint_count(int node, longint unsigned from,
                                                       logic [LANES-1:0] mask);
    int unsigned count;
    count = 0;
    foreach (pm_probe_requests[node][i])
      if (pm_probe_requests[node][i].joint && pm_probe_requests[node][i].rise >= from &&
          pm_probe_requests[node][i].mask == mask)
        count++;
    return count;
  endfunction

  function automatic longint unsigned pm_probe_joint_ack(int node, longint unsigned from,
                                                         logic [LANES-1:0] mask);
    foreach (pm_probe_requests[node][i])
      if (pm_probe_requests[node][i].joint && pm_probe_requests[node][i].rise >= from &&
          pm_probe_requests[node][i].mask == mask)
        return pm_probe_requests[node][i].ack_rise;
    return NEVER;
  endfunction

  // LANES_UP is not compared while a side is idle, because the specification does not say
  // whether lanes asleep after an acknowledged 0000 count as up
  task automatic pm_probe_status(int node, bit lanes_up, width_e width, string what);
    logic [31:0] status;
    apb_read(node, REG_STATUS, status);
    tb_check((width == WIDTH_IDLE || status[3] == lanes_up) && width_e'(status[2:1]) == width,
             $sformatf("%s: node %0d STATUS %h, expected LANES_UP %0d and WIDTH %s", what, node,
                       status, lanes_up, width_name(width)));
  endtask

  task automatic pm_probe_counters(output logic [31:0] changes[2], output int unsigned pcs[2]);
    for (int n = 0; n < 2; n++) begin
      counter_read(n, CNT_WIDTH_CHANGES, changes[n]);
      pcs[n] = `ACG_TB_NODE_VALUE(n, u_pcs.changes);
    end
  endtask

  // WIDTH_CHANGES counts the lane-count changes that the PCS models trained, and no idle entry
  task automatic pm_probe_counters_check(logic [31:0] changes_start[2],
                                         int unsigned pcs_start[2], string what);
    logic [31:0] changes[2];
    int unsigned pcs[2];
    pm_probe_counters(changes, pcs);
    for (int n = 0; n < 2; n++) begin
      $display("FIGURE pm_probe_width_changes %s node %s register %0d, PCS model %0d", what,
               n == 0 ? "A" : "B", changes[n] - changes_start[n], pcs[n] - pcs_start[n]);
      tb_check(changes[n] - changes_start[n] == pcs[n] - pcs_start[n],
               $sformatf("%s: node %0d WIDTH_CHANGES grew by %0d, the PCS model trained %0d changes",
                         what, n, changes[n] - changes_start[n], pcs[n] - pcs_start[n]));
    end
  endtask

  // one payload flit dropped at a swept time around a width change under full traffic, so that
  // its nak meets the sender's payload hold
  task automatic pm_probe_nak_round(int round, width_e width, int into, int unsigned delay);
    int sender;
    longint unsigned took;
    longint unsigned start;
    longint unsigned joint_ack;
    longint unsigned nak;
    longint unsigned resent;
    logic [31:0] base_replays;
    logic [31:0] base_naks_in;
    logic [31:0] base_naks_out;
    logic [31:0] value;
    int unsigned runs_start[2];
    bit held;
    string what;
    sender = 1 - into;
    what = $sformatf("nak round %0d (%s, flit of node %s dropped %0d cycles after the advertisement)",
                     round, width_name(width), sender == 0 ? "A" : "B", delay);
    // the channel into a node carries its peer's stream
    runs_start[0] = g_node[0].u_chan.replay_runs;
    runs_start[1] = g_node[1].u_chan.replay_runs;
    counter_read(sender, CNT_REPLAYS, base_replays);
    counter_read(sender, CNT_NAKS_RECEIVED, base_naks_in);
    counter_read(into, CNT_NAKS_SENT, base_naks_out);
    pm_probe_lost_cycle[sender] = NEVER;
    pm_probe_resent[sender] = NEVER;
    pm_probe_nak_arrival[sender] = NEVER;
    start = cycle;
    adv_cycle[0] = NEVER;
    fork
      width_change(0, width, pm_ctrl(0, 0, 1, width), 1, 3 * WIDTH_CHANGE_LIMIT, took);
      begin
        wait_until_advertised(0, 3 * WIDTH_CHANGE_LIMIT);
        repeat (delay) @(posedge clk);
        if (adv_cycle[0] != NEVER) tap_arm(into, TAP_DROP_PAYLOAD, 1);
      end
    join
    tb_check(took != NEVER, $sformatf("%s: the change did not complete", what));

    // the loss is repaired and acknowledged before the counters are read
    while (pm_probe_resent[sender] == NEVER && cycle - start < 4 * WIDTH_CHANGE_LIMIT)
      @(posedge clk);
    tap_arm(into, TAP_OFF, 0);
    repeat (PM_PROBE_SETTLE) @(posedge clk);
    if (pm_probe_lost_cycle[sender] == NEVER) begin
      tb_error($sformatf("%s: no payload flit was dropped", what));
      return;
    end
    joint_ack = pm_probe_joint_ack(sender, start, mask_of(width));
    nak = pm_probe_nak_arrival[sender];
    resent = pm_probe_resent[sender];
    held = nak != NEVER && joint_ack != NEVER && nak + PM_PROBE_RX_TAKE <= joint_ack &&
        (resent == NEVER || resent > joint_ack);
    $display("FIGURE pm_probe_nak %s: seq %0d dropped at %0d, nak at the sender %0d, its acknowledge %0d, resent %0d, first payload after it %0d (seq %0d, %s)%s",
             what, pm_probe_lost_seq[sender], pm_probe_lost_cycle[sender], figure(nak),
             figure(joint_ack), figure(resent), figure(pm_probe_first_cycle[sender]),
             pm_probe_first_seq[sender], pm_probe_first_fresh[sender] ? "fresh" : "replayed",
             held ? ", nak taken while payload was held" : "");
    tb_check(nak != NEVER, $sformatf("%s: no nak reached node %0d", what, sender));
    tb_check(resent != NEVER, $sformatf("%s: flit %0d never resent", what,
                                        pm_probe_lost_seq[sender]));
    if (held) begin
      // the replay that the nak started is the first payload to leave at the new width
      pm_probe_held[into]++;
      tb_check(pm_probe_first_cycle[sender] != NEVER && !pm_probe_first_fresh[sender],
               $sformatf("%s: first payload flit after the acknowledge at %0d is fresh flit %0d, the nak of %0d was taken at %0d",
                         what, joint_ack, pm_probe_first_seq[sender], pm_probe_lost_seq[sender],
                         nak));
      tb_check(resent != NEVER && resent - joint_ack <= PM_PROBE_REPLAY_START,
               $sformatf("%s: flit %0d resent at %0d, %0d cycles after the acknowledge", what,
                         pm_probe_lost_seq[sender], figure(resent), figure(resent) - joint_ack));
    end else if (nak != NEVER && resent != NEVER) begin
      longint unsigned due;
      due = (joint_ack != NEVER && joint_ack > nak ? joint_ack : nak) + PM_PROBE_RX_TAKE +
          PM_PROBE_REPLAY_START;
      tb_check(resent <= due, $sformatf("%s: flit %0d resent at %0d, due by %0d", what,
                                        pm_probe_lost_seq[sender], resent, due));
    end

    // exactly one replay for the one nak, on the sender's stream only
    tb_check(`ACG_TB_NODE_VALUE(into, u_chan.replay_runs) - runs_start[into] == 1 &&
             `ACG_TB_NODE_VALUE(sender, u_chan.replay_runs) - runs_start[sender] == 0,
             $sformatf("%s: replay runs of node %0d %0d and of node %0d %0d, expected 1 and 0",
                       what, sender, `ACG_TB_NODE_VALUE(into, u_chan.replay_runs) -
                       runs_start[into], into,
                       `ACG_TB_NODE_VALUE(sender, u_chan.replay_runs) - runs_start[sender]));
    counter_read(sender, CNT_REPLAYS, value);
    tb_check(value - base_replays == 1, $sformatf("%s: REPLAYS of node %0d grew by %0d", what,
                                                  sender, value - base_replays));
    counter_read(sender, CNT_NAKS_RECEIVED, value);
    tb_check(value - base_naks_in == 1, $sformatf("%s: NAKS_RECEIVED of node %0d grew by %0d",
                                                  what, sender, value - base_naks_in));
    counter_read(into, CNT_NAKS_SENT, value);
    tb_check(value - base_naks_out == 1, $sformatf("%s: NAKS_SENT of node %0d grew by %0d", what,
                                                   into, value - base_naks_out));
  endtask

  task automatic test_pm_nak_in_hold();
    width_e widths[$];
    int unsigned delays[$];
    logic [31:0] changes_start[2];
    int unsigned pcs_start[2];
    // every change between x4, x2 and x1, with node B's receive tap in even rounds and node A's
    // in odd ones. Node A holds payload once node B's agreement arrives, about 200 cycles after
    // node A advertised, and node B holds about 100 cycles after it, so a flit of node A taken
    // out 120 to 280 cycles after the advertisement, or one of node B taken out 100 to 190 cycles
    // after it, has its nak arrive while the sender holds payload, unless it was the sender's
    // last payload flit before the hold
    widths = '{WIDTH_X2, WIDTH_X1, WIDTH_X4, WIDTH_X1, WIDTH_X2, WIDTH_X4};
    delays = '{140, 150, 270, 120, 230, 180};
    pm_probe_held = '{0, 0};
    set_pm(pm_ctrl(0, 0, 0, WIDTH_X4), pm_ctrl(0, 0, 0, WIDTH_X4));
    pm_probe_on = 1;
    pm_probe_counters(changes_start, pcs_start);
    traffic_stop = 0;
    fork
      full_traffic(0, 50);
      full_traffic(1, 50);
      begin
        repeat (2000) @(posedge clk);
        foreach (widths[round]) begin
          int into;
          into = round % 2 == 0 ? NODE_B : NODE_A;
          pm_probe_nak_round(round, widths[round], into, delays[round]);
        end
        traffic_stop = 1;
      end
    join
    wait_idle(0, 60000);
    wait_idle(1, 60000);
    $display("FIGURE pm_probe_nak_held rounds with the nak taken in the hold: into node A %0d, into node B %0d",
             pm_probe_held[0], pm_probe_held[1]);
    tb_check(pm_probe_held[0] != 0 && pm_probe_held[1] != 0,
             "the sweep never had a nak taken while its sender held payload in both directions");
    pm_probe_counters_check(changes_start, pcs_start, "nak_in_hold");
    pm_probe_on = 0;
    tb_check(pm_probe_faults == 0, $sformatf("%0d faults in the lane request windows",
                                             pm_probe_faults));
  endtask

  // wait for one event of an open change; the phases are of the initiator unless named so
  task automatic pm_probe_wait_phase(int initiator, width_e first, pm_probe_phase_e phase,
                                     longint unsigned from, output bit seen);
    int responder;
    longint unsigned start;
    responder = 1 - initiator;
    start = cycle;
    seen = 0;
    while (cycle - start < 3 * WIDTH_CHANGE_LIMIT) begin
      case (phase)
        PM_PROBE_ADVERTISED: seen = adv_cycle[initiator] != NEVER;
        PM_PROBE_AGREED: seen = pm_sent[responder].agree && pm_sent[responder].target == first;
        PM_PROBE_PEER_REQUESTED: seen = pm_probe_joint_count(responder, from, mask_of(first)) != 0;
        PM_PROBE_REQUESTED: seen = pm_probe_joint_count(initiator, from, mask_of(first)) != 0;
        PM_PROBE_ACKED: seen = pm_probe_joint_ack(initiator, from, mask_of(first)) != NEVER;
        default: begin
          seen = 0;
          foreach (pm_probe_requests[initiator][i])
            if (pm_probe_requests[initiator][i].joint && pm_probe_requests[initiator][i].rise >= from &&
                pm_probe_requests[initiator][i].ack_fall != NEVER)
              seen = 1;
        end
      endcase
      if (seen) return;
      @(posedge clk);
    end
  endtask

  // A second forced width written at one phase of a change to the first. A request is never
  // withdrawn, so once either side has requested the first width it is trained before the
  // second. Before that the specification does not say whether an advertised target may be
  // replaced, so the link may go to the second width directly. A cleared force leaves the first
  // width or, before any request, may leave the link where it was.
  task automatic pm_probe_force_round(int round, int initiator, width_e first, width_e second,
                                      bit clear, pm_probe_phase_e phase, int unsigned offset);
    int responder;
    width_e start_width;
    width_e final_width;
    longint unsigned start;
    longint unsigned write_end;
    longint unsigned first_ack;
    longint unsigned from;
    longint unsigned peer_request;
    longint unsigned second_adv;
    bit seen;
    bit reached;
    bit status_read;
    string what;
    responder = 1 - initiator;
    start_width = pm_probe_width_of(lanes_of(0));
    what = $sformatf("force round %0d (node %s %s to %s, then %s at %s + %0d)", round,
                     initiator == 0 ? "A" : "B", width_name(start_width), width_name(first),
                     clear ? "force cleared" : width_name(second), phase.name(), offset);
    start = cycle;
    adv_target[initiator] = first;
    adv_cycle[initiator] = NEVER;
    adv_armed[initiator] = 1;
    apb_write(initiator, REG_PM_CTRL, pm_ctrl(0, 0, 1, first));
    from = cycle;
    pm_probe_wait_phase(initiator, first, phase, from, seen);
    adv_armed[initiator] = 0;
    if (!seen) begin
      tb_error($sformatf("%s: phase never reached", what));
      return;
    end
    repeat (offset) @(posedge clk);
    pm_probe_write(initiator, REG_PM_CTRL, clear ? pm_ctrl(0, 0, 0, WIDTH_IDLE) :
                   pm_ctrl(0, 0, 1, second), write_end);
    $display("[%0d] %s: second write ended", cycle, what);

    // the responder's status in the middle of the next lane training, at the lanes it leaves
    status_read = 0;
    while (cycle - start < 3 * WIDTH_CHANGE_LIMIT) begin
      if (g_node[0].pcs_stopped && g_node[1].pcs_stopped && g_node[0].pcs_req &&
          g_node[1].pcs_req) begin
        repeat (100) @(posedge clk);
        if (g_node[0].pcs_req && g_node[1].pcs_req && !pcs_ack_of(0) && !pcs_ack_of(1)) begin
          pm_probe_status(responder, 0, pm_probe_width_of(lanes_of(responder)), what);
          status_read = 1;
        end
        break;
      end
      @(posedge clk);
    end

    // where the link ends
    final_width = clear ? first : second;
    wait_lanes(mask_of(final_width), 4 * WIDTH_CHANGE_LIMIT, reached);
    first_ack = pm_probe_joint_ack(initiator, from, mask_of(first));
    if (!reached && clear && first_ack == NEVER) begin
      final_width = start_width;
      wait_lanes(mask_of(final_width), 100, reached);
    end
    tb_check(reached, $sformatf("%s: lanes %b %b, expected %b", what, lanes_of(0), lanes_of(1),
                                mask_of(final_width)));

    // once the first width is trained the second is advertised at once, without the dwell time
    second_adv = NEVER;
    if (first_ack != NEVER && !clear && second != first) begin
      longint unsigned due_from;
      longint unsigned bound;
      due_from = first_ack > write_end ? first_ack : write_end + 1;
      bound = CTRL_INTERVAL_RESET + 1 + 4 * PM_PORT_ALLOWANCE;
      foreach (pm_log[initiator][i])
        if (second_adv == NEVER && pm_log[initiator][i].cycle >= first_ack &&
            pm_log[initiator][i].pm.target == second)
          second_adv = pm_log[initiator][i].cycle;
      $display("FIGURE pm_probe_force %s: first width acknowledged at %0d, write ended at %0d, second advertised at %0d (bound %0d cycles)",
               what, first_ack, write_end, figure(second_adv), bound);
      tb_check(second_adv != NEVER && second_adv <= due_from + bound,
               $sformatf("%s: second width advertised at %0d, more than %0d cycles after %0d",
                         what, figure(second_adv), bound, due_from));
    end

    // no other lane count requested, and the first trained once either side had asked for it
    peer_request = NEVER;
    foreach (pm_probe_requests[responder][i])
      if (pm_probe_requests[responder][i].joint && pm_probe_requests[responder][i].rise >= from &&
          pm_probe_requests[responder][i].mask == mask_of(first) && peer_request == NEVER)
        peer_request = pm_probe_requests[responder][i].rise;
    for (int n = 0; n < 2; n++)
      foreach (pm_probe_requests[n][i])
        if (pm_probe_requests[n][i].joint && pm_probe_requests[n][i].rise >= from &&
            pm_probe_requests[n][i].mask != mask_of(first) &&
            (clear || pm_probe_requests[n][i].mask != mask_of(second)))
          tb_error($sformatf("%s: node %0d requested %b at %0d", what, n,
                             pm_probe_requests[n][i].mask, pm_probe_requests[n][i].rise));
    if (peer_request != NEVER && peer_request <= write_end)
      tb_check(first_ack != NEVER, $sformatf("%s: node %0d requested %b at %0d, before the write ended at %0d, and it was never trained",
                                             what, responder, mask_of(first), peer_request,
                                             write_end));
    $display("FIGURE pm_probe_force %s: %s, ended at %s, responder's status %s", what,
             first_ack != NEVER ? "first width trained" : "first width skipped",
             width_name(final_width), status_read ? "read in training" : "not read in training");
    if (clear) begin
      repeat (PM_PROBE_IDLE_KEPT) @(posedge clk);
      tb_check(lanes_settled(mask_of(final_width)),
               $sformatf("%s: lanes %b %b after the force was cleared", what, lanes_of(0),
                         lanes_of(1)));
    end
    pm_probe_status(0, 1, final_width, what);
    pm_probe_status(1, 1, final_width, what);
    apb_write(initiator, REG_PM_CTRL, pm_ctrl(0, 0, 0, WIDTH_IDLE));
    repeat (200) @(posedge clk);
  endtask

  function automatic logic pcs_ack_of(int node);
    return `ACG_TB_NODE_VALUE(node, pcs_ack);
  endfunction

  task automatic test_pm_force_in_change();
    logic [31:0] changes_start[2];
    int unsigned pcs_start[2];
    set_pm(pm_ctrl(0, 0, 0, WIDTH_X4), pm_ctrl(0, 0, 0, WIDTH_X4));
    pm_probe_on = 1;
    pm_probe_counters(changes_start, pcs_start);
    traffic_stop = 0;
    fork
      paced_traffic(0, 300, 50);
      paced_traffic(1, 300, 50);
      begin
        repeat (2000) @(posedge clk);
        pm_probe_force_round(0, NODE_A, WIDTH_X2, WIDTH_X1, 0, PM_PROBE_ADVERTISED, 0);
        pm_probe_force_round(1, NODE_A, WIDTH_X4, WIDTH_X2, 0, PM_PROBE_PEER_REQUESTED, 1);
        pm_probe_force_round(2, NODE_A, WIDTH_X1, WIDTH_X4, 0, PM_PROBE_REQUESTED, 0);
        pm_probe_force_round(3, NODE_B, WIDTH_X2, WIDTH_X4, 0, PM_PROBE_REQUESTED, 2);
        pm_probe_force_round(4, NODE_A, WIDTH_X1, WIDTH_X2, 0, PM_PROBE_ACKED, 0);
        pm_probe_force_round(5, NODE_A, WIDTH_X4, WIDTH_X1, 0, PM_PROBE_ACK_FELL, 0);
        pm_probe_force_round(6, NODE_B, WIDTH_X2, WIDTH_X2, 1, PM_PROBE_AGREED, 1);
        pm_probe_force_round(7, NODE_A, WIDTH_X4, WIDTH_X2, 0, PM_PROBE_ADVERTISED, 2);
        traffic_stop = 1;
      end
    join
    wait_idle(0, 60000);
    wait_idle(1, 60000);
    pm_probe_counters_check(changes_start, pcs_start, "force_in_change");
    pm_probe_on = 0;
    tb_check(pm_probe_faults == 0, $sformatf("%0d faults in the lane request windows",
                                             pm_probe_faults));
  endtask

  // node A awake at x1 with no lane request open, whatever node B does
  task automatic pm_probe_wait_awake();
    longint unsigned start;
    start = cycle;
    while (!(lanes_of(0) == 4'b0001 && !pcs_busy(0)) && cycle - start < PM_PROBE_IDLE_WAIT)
      @(posedge clk);
    tb_check(lanes_of(0) == 4'b0001 && !pcs_busy(0),
             $sformatf("node A not awake at x1 (lanes %b)", lanes_of(0)));
  endtask

  // wait for a new idle request of node A
  task automatic pm_probe_wait_idle_request(longint unsigned from, output longint unsigned rise);
    longint unsigned start;
    start = cycle;
    rise = NEVER;
    while (rise == NEVER && cycle - start < PM_PROBE_IDLE_WAIT) begin
      foreach (pm_probe_requests[0][i])
        if (pm_probe_requests[0][i].mask == 4'b0000 && pm_probe_requests[0][i].rise >= from)
          rise = pm_probe_requests[0][i].rise;
      if (rise == NEVER) @(posedge clk);
    end
  endtask

  // A forced width written around node A's idle entry. A wider width is a cause to leave idle,
  // and the pending request for 0000 is never withdrawn, so it is acknowledged, then 0001 is
  // requested and the new width is trained. A forced x1, or a force of width 0, is no cause to
  // leave idle.
  task automatic pm_probe_idle_round(int round, width_e width, bit force_enable,
                                     int unsigned offset);
    longint unsigned from;
    longint unsigned rise;
    longint unsigned write_end;
    longint unsigned idle_ack_fall;
    longint unsigned wake;
    longint unsigned due;
    int idle_index;
    bit reached;
    bit wider;
    string what;
    wider = force_enable && width > WIDTH_X1;
    what = $sformatf("idle round %0d (force %0d width %s, %0d cycles after the idle request, wake delay %0d)",
                     round, force_enable, width_name(width), offset, g_node[0].u_pcs.wake_delay);
    if (lanes_of(0) == 4'b0000 || pcs_busy(0)) begin
      apb_write(0, REG_PM_CTRL, pm_ctrl(0, 0, 1, WIDTH_X1));
      pm_probe_wait_awake();
      apb_write(0, REG_PM_CTRL, pm_ctrl(0, 1, 1, WIDTH_X1));
    end
    from = cycle;
    pm_probe_wait_idle_request(from, rise);
    if (rise == NEVER) begin
      tb_error($sformatf("%s: node A never requested idle (lanes %b %b)", what, lanes_of(0),
                         lanes_of(1)));
      return;
    end
    idle_index = pm_probe_requests[0].size() - 1;
    while (cycle < rise + offset) @(posedge clk);
    pm_probe_write(0, REG_PM_CTRL, pm_ctrl(0, 1, force_enable, width), write_end);

    if (!wider) begin
      repeat (PM_PROBE_IDLE_KEPT) @(posedge clk);
      tb_check(pm_probe_requests[0].size() == idle_index + 1 && lanes_of(0) == 4'b0000 &&
               !pcs_busy(0),
               $sformatf("%s: node A left idle or asked for lanes (%0d requests since, lanes %b)",
                         what, pm_probe_requests[0].size() - idle_index - 1, lanes_of(0)));
      pm_probe_status(0, 0, WIDTH_IDLE, what);
      // wake node A by clearing PM_CTRL.IDLE, for the next round
      apb_write(0, REG_PM_CTRL, pm_ctrl(0, 0, 1, WIDTH_X1));
      pm_probe_wait_awake();
      apb_write(0, REG_PM_CTRL, pm_ctrl(0, 1, 1, WIDTH_X1));
      return;
    end

    // the idle request completes, then node A asks for 0001
    wait_lanes(mask_of(width), 4 * WIDTH_CHANGE_LIMIT + 4 * g_node[0].u_pcs.wake_delay, reached);
    tb_check(reached, $sformatf("%s: lanes %b %b, expected %b", what, lanes_of(0), lanes_of(1),
                                mask_of(width)));
    idle_ack_fall = pm_probe_requests[0][idle_index].ack_fall;
    wake = NEVER;
    if (pm_probe_requests[0].size() > idle_index + 1) begin
      tb_check(pm_probe_requests[0][idle_index+1].mask == 4'b0001,
               $sformatf("%s: node A requested %b after its idle request", what,
                         pm_probe_requests[0][idle_index+1].mask));
      wake = pm_probe_requests[0][idle_index+1].rise;
    end
    due = (idle_ack_fall != NEVER && idle_ack_fall > write_end ? idle_ack_fall : write_end) +
        PM_PORT_ALLOWANCE;
    $display("FIGURE pm_probe_idle %s: idle requested at %0d, acknowledged %0d, acknowledge fell %0d, write ended %0d, 0001 requested %0d (due by %0d)",
             what, rise, figure(pm_probe_requests[0][idle_index].ack_rise), figure(idle_ack_fall),
             write_end, figure(wake), due);
    tb_check(idle_ack_fall != NEVER && wake != NEVER && wake <= due,
             $sformatf("%s: node A requested 0001 at %0d, due by %0d", what, figure(wake), due));
    foreach (pm_probe_requests[0][i])
      if (i > idle_index && pm_probe_requests[0][i].mask == 4'b0000)
        tb_error($sformatf("%s: node A requested idle again at %0d while forced to %s", what,
                           pm_probe_requests[0][i].rise, width_name(width)));
    pm_probe_status(0, 1, width, what);

    // back to x1 for the next idle entry
    apb_write(0, REG_PM_CTRL, pm_ctrl(0, 1, 1, WIDTH_X1));
    wait_lanes(4'b0001, 4 * WIDTH_CHANGE_LIMIT, reached);
    tb_check(reached, $sformatf("%s: lanes %b %b, expected 0001 after the round", what,
                                lanes_of(0), lanes_of(1)));
  endtask

  task automatic test_pm_force_idle();
    int unsigned offsets[$];
    logic [31:0] changes_start[2];
    int unsigned pcs_start[2];
    longint unsigned took;
    bit reached;
    set_pm(pm_ctrl(0, 1, 0, WIDTH_X4), pm_ctrl(0, 1, 0, WIDTH_X4));
    fork
      apb_write(0, REG_PM_WINDOW, 32'd256);
      apb_write(1, REG_PM_WINDOW, 32'd256);
    join
    fork
      apb_write(0, REG_PM_IDLE, 32'd1);
      apb_write(1, REG_PM_IDLE, 32'd1);
    join
    // a shorter lane training than the reset value of the PCS model keeps the test short
    g_node[0].u_pcs.lane_delay = 300;
    g_node[1].u_pcs.lane_delay = 300;
    pm_probe_on = 1;
    width_change(0, WIDTH_X1, pm_ctrl(0, 1, 1, WIDTH_X1), 0, 3 * WIDTH_CHANGE_LIMIT, took);
    tb_check(took != NEVER, "force_idle: the change to x1 did not complete");
    // a counter may take a few cycles after the acknowledge to count the change
    wait_lanes(4'b0001, 4 * WIDTH_CHANGE_LIMIT, reached);
    repeat (100) @(posedge clk);
    pm_probe_counters(changes_start, pcs_start);

    // offsets from the idle request: at once, around the acknowledge after the 200-cycle wake
    // delay, and after it; forced x1 and a force of width 0 between them
    offsets = '{0, 1, 2, 198, 199, 200, 201, 202, 260};
    foreach (offsets[round]) begin
      pm_probe_idle_round(round, round % 2 == 0 ? WIDTH_X4 : WIDTH_X2, 1, offsets[round]);
      if (round == 2) pm_probe_idle_round(100 + round, WIDTH_X1, 1, 2);
      if (round == 6) pm_probe_idle_round(100 + round, WIDTH_IDLE, 1, 201);
    end

    // the PCS at its shortest delays, where the idle acknowledge comes a cycle or two after the
    // request
    for (int n = 0; n < 2; n++) begin
      if (n == 0) begin
        g_node[0].u_pcs.wake_delay = 0;
        g_node[0].u_pcs.lane_delay = 0;
      end else begin
        g_node[1].u_pcs.wake_delay = 0;
        g_node[1].u_pcs.lane_delay = 0;
      end
    end
    for (int round = 0; round < 4; round++)
      pm_probe_idle_round(200 + round, round % 2 == 0 ? WIDTH_X2 : WIDTH_X4, 1, round);
    g_node[0].u_pcs.wake_delay = 200;
    g_node[1].u_pcs.wake_delay = 200;
    g_node[0].u_pcs.lane_delay = 1000;
    g_node[1].u_pcs.lane_delay = 1000;

    repeat (100) @(posedge clk);
    pm_probe_counters_check(changes_start, pcs_start, "force_idle");
    pm_probe_on = 0;
    tb_check(pm_probe_faults == 0, $sformatf("%0d faults in the lane request windows",
                                             pm_probe_faults));
    set_pm(pm_ctrl(0, 0, 0, WIDTH_X4), pm_ctrl(0, 0, 0, WIDTH_X4));
    wait_lanes(4'b0001, 4 * WIDTH_CHANGE_LIMIT, reached);
    tb_check(reached, $sformatf("force_idle: lanes %b %b at the end, expected 0001", lanes_of(0),
                                lanes_of(1)));
    traffic_both(40);
  endtask

  `ACG_TB_TEST(test_name == "pm_nak_in_hold", "",
               test_pm_nak_in_hold(); power_test_end();)
  `ACG_TB_TEST(test_name == "pm_force_in_change", "",
               test_pm_force_in_change(); power_test_end();)
  `ACG_TB_TEST(test_name == "pm_force_idle", "",
               test_pm_force_idle(); power_test_end();)

  `undef ACG_TB_NODE_VALUE
`endif
