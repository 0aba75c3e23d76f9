  localparam logic [11:0] REG_TAG_TIMEOUT = 12'h020;
  localparam logic [11:0] REG_PM_CTRL = 12'h048;
  localparam logic [11:0] REG_PM_WINDOW = 12'h04C;
  localparam logic [31:0] CTRL_INTERVAL_RESET = 32'd64;
  localparam logic [11:0] REG_DST_LIMIT = 12'h200;
  localparam logic [11:0] REG_HOLD_LIMIT = 12'h300;
  localparam int unsigned X4_PAYLOAD_BYTES_PER_CYCLE = 112;
  localparam int unsigned WIDTH_CHANGE_LIMIT = 2000;
  localparam int unsigned IRQ_CRC_ERROR = 0;
  localparam int unsigned IRQ_LINK_DOWN = 1;
  localparam int unsigned IRQ_PEER_RESET = 2;
  localparam int unsigned IRQ_TAG_TIMEOUT = 3;
  localparam int unsigned IRQ_LATE_RESPONSE = 4;
  localparam int unsigned IRQ_HOLD_EXCESS = 6;

  typedef enum int {
    TAP_OFF,
    TAP_DROP_AGREE,
    TAP_CORRUPT_NEW_ACK,
    TAP_DROP_PAYLOAD
  } tap_rule_e;

  typedef struct {
    longint unsigned cycle;
    logic [1:0] kind;
    pm_fields_t pm;
  } pm_event_t;

  // receive tap between each channel and its node
  tap_rule_e tap_rule[2];
  int unsigned tap_budget[2];
  int unsigned tap_hits[2];
  logic [SEQ_W-1:0] tap_ack_seen[2];
  logic tap_ack_known[2];
  logic tap_hold_drop[2];
  logic tap_hold_flip[2];
  logic tap_hit_now[2];
  logic tap_drop[2];
  logic [BEAT_W-1:0] tap_flip[2];

  // power fields and payload flits as sent
  pm_fields_t pm_sent[2];
  pm_event_t pm_log[2][$];
  int unsigned payload_sent[2];
  logic [WIDTH_CODE_W-1:0] adv_target[2];
  bit adv_armed[2];
  longint unsigned adv_cycle[2];
  logic [LANES-1:0] resume_mask[2];
  bit resume_armed[2];
  longint unsigned resume_cycle[2];
  logic [LANES-1:0] lanes_seen[2];
  bit narrow_request_seen[2][LANES+1];

  // traffic generators
  bit traffic_stop;
  longint unsigned offered_bytes[2];
  bit trace_pm;

  initial begin
    trace_pm = $test$plusargs("trace_pm");
    traffic_stop = 0;
    for (int n = 0; n < 2; n++) begin
      tap_rule[n] = TAP_OFF;
      tap_budget[n] = 0;
      tap_hits[n] = 0;
      tap_ack_seen[n] = '0;
      tap_ack_known[n] = 1'b0;
      tap_hold_drop[n] = 1'b0;
      tap_hold_flip[n] = 1'b0;
      pm_sent[n] = '0;
      payload_sent[n] = 0;
      adv_armed[n] = 0;
      adv_cycle[n] = NEVER;
      resume_armed[n] = 0;
      resume_cycle[n] = NEVER;
      offered_bytes[n] = 0;
      lanes_seen[n] = '0;
      foreach (narrow_request_seen[n][k]) narrow_request_seen[n][k] = 0;
    end
  end

  function automatic logic [31:0] pm_ctrl(bit predict, bit idle, bit force_enable, width_e width);
    return {25'd0, width, force_enable, 2'b00, idle, predict};
  endfunction

  function automatic logic [LANES-1:0] mask_of(width_e width);
    case (width)
      WIDTH_X4: return 4'b1111;
      WIDTH_X2: return 4'b0011;
      WIDTH_X1: return 4'b0001;
      default: return 4'b0000;
    endcase
  endfunction

  // a figure that was never measured prints as -1
  function automatic longint figure(longint unsigned value);
    return value == NEVER ? -1 : longint'(value);
  endfunction

  function automatic string width_name(width_e width);
    case (width)
      WIDTH_X4: return "x4";
      WIDTH_X2: return "x2";
      WIDTH_X1: return "x1";
      default: return "idle";
    endcase
  endfunction

  // receive tap
  function automatic bit tap_match(int n, logic [SLOT_W-1:0] header_bits);
    link_hdr_t link;
    link = link_hdr_t'(header_bits);
    if (tap_budget[n] == 0) return 0;
    case (tap_rule[n])
      TAP_DROP_AGREE: return link.kind != FLIT_INIT && link.pm.agree;
      TAP_CORRUPT_NEW_ACK:
      return link.kind != FLIT_INIT && tap_ack_known[n] && link.ack != tap_ack_seen[n];
      TAP_DROP_PAYLOAD: return link.kind == FLIT_PAYLOAD;
      default: return 0;
    endcase
  endfunction

  assign tap_hit_now[0] = g_node[0].rx_valid && !g_node[0].rx_last &&
      tap_match(0, g_node[0].rx_data[SLOT_W-1:0]);
  assign tap_hit_now[1] = g_node[1].rx_valid && !g_node[1].rx_last &&
      tap_match(1, g_node[1].rx_data[SLOT_W-1:0]);
  assign tap_drop[0] = g_node[0].rx_valid && (g_node[0].rx_last ? tap_hold_drop[0] :
                                              tap_hit_now[0] && tap_rule[0] != TAP_CORRUPT_NEW_ACK);
  assign tap_drop[1] = g_node[1].rx_valid && (g_node[1].rx_last ? tap_hold_drop[1] :
                                              tap_hit_now[1] && tap_rule[1] != TAP_CORRUPT_NEW_ACK);
  // the flipped bit is in the CRC, so the header fields the channel model tracks stay intact
  assign tap_flip[0] = {g_node[0].rx_valid && g_node[0].rx_last && tap_hold_flip[0],
                        {(BEAT_W - 1) {1'b0}}};
  assign tap_flip[1] = {g_node[1].rx_valid && g_node[1].rx_last && tap_hold_flip[1],
                        {(BEAT_W - 1) {1'b0}}};

  task automatic tap_step(int n, logic valid, logic last, logic [SLOT_W-1:0] header_bits,
                          logic hit);
    link_hdr_t link;
    if (!valid) return;
    if (last) begin
      tap_hold_drop[n] <= 1'b0;
      tap_hold_flip[n] <= 1'b0;
      return;
    end
    link = link_hdr_t'(header_bits);
    if (hit) begin
      tap_hits[n]++;
      tap_budget[n] <= tap_budget[n] - 1;
      if (tap_rule[n] == TAP_CORRUPT_NEW_ACK) tap_hold_flip[n] <= 1'b1;
      else tap_hold_drop[n] <= 1'b1;
      $display("[%0d] tap into node %0d: %s flit kind %0d seq %0d ack %0d agree %0d", cycle, n,
               tap_rule[n] == TAP_CORRUPT_NEW_ACK ? "corrupted" : "dropped", link.kind, link.seq,
               link.ack, link.pm.agree);
    end else if (link.kind != FLIT_INIT) begin
      tap_ack_seen[n]  <= link.ack;
      tap_ack_known[n] <= 1'b1;
    end
  endtask

  always @(posedge clk) begin
    tap_step(0, g_node[0].rx_valid, g_node[0].rx_last, g_node[0].rx_data[SLOT_W-1:0],
             tap_hit_now[0]);
    tap_step(1, g_node[1].rx_valid, g_node[1].rx_last, g_node[1].rx_data[SLOT_W-1:0],
             tap_hit_now[1]);
  end

  task automatic tap_arm(int n, tap_rule_e rule, int unsigned count);
    tap_rule[n] <= rule;
    tap_budget[n] <= count;
  endtask

  // power fields and payload flits on each transmit port
  task automatic pm_step(int n, logic beat0, logic [SLOT_W-1:0] header_bits,
                         logic [LANES-1:0] lanes, logic req, logic [LANES-1:0] mask);
    link_hdr_t link;
    if (req) narrow_request_seen[n][$countones(mask)] = 1;
    if (lanes != lanes_seen[n]) begin
      if (trace_pm) $display("[%0d] node %0d lanes %b", cycle, n, lanes);
      lanes_seen[n] = lanes;
    end
    if (!beat0) return;
    link = link_hdr_t'(header_bits);
    if (link.kind == FLIT_INIT) return;
    if (link.pm != pm_sent[n]) begin
      pm_event_t record;
      record.cycle = cycle;
      record.kind = link.kind;
      record.pm = link.pm;
      pm_log[n].push_back(record);
      if (trace_pm)
        $display("[%0d] node %0d sends kind %0d target %0d agree %0d quiesced %0d mask %b id %0d",
                 cycle, n, link.kind, link.pm.target, link.pm.agree, link.pm.quiesced,
                 link.pm.mask, link.pm.id);
      pm_sent[n] = link.pm;
    end
    if (adv_armed[n] && link.pm.target == adv_target[n]) begin
      adv_armed[n] = 0;
      adv_cycle[n] = cycle;
    end
    if (link.kind == FLIT_PAYLOAD) begin
      payload_sent[n]++;
      if (resume_armed[n] && lanes == resume_mask[n]) begin
        resume_armed[n] = 0;
        resume_cycle[n] = cycle;
      end
    end
  endtask

  always @(posedge clk) begin
    pm_step(0, g_node[0].tx_beat && !g_node[0].tx_last, g_node[0].tx_data[SLOT_W-1:0],
            g_node[0].pcs_lanes, g_node[0].pcs_req, g_node[0].pcs_lane_mask);
    pm_step(1, g_node[1].tx_beat && !g_node[1].tx_last, g_node[1].tx_data[SLOT_W-1:0],
            g_node[1].pcs_lanes, g_node[1].pcs_req, g_node[1].pcs_lane_mask);
  end

  // both PCS models must agree on the lanes of the link whenever neither is training
  always @(posedge clk) begin
    if (g_node[0].u_pcs.lanes != '0 && g_node[1].u_pcs.lanes != '0 &&
        g_node[0].u_pcs.lanes != g_node[1].u_pcs.lanes)
      tb_fault("pcs_lanes_differ", $sformatf("PCS models disagree on the lanes: %b and %b",
                                             g_node[0].u_pcs.lanes, g_node[1].u_pcs.lanes));
  end

  function automatic logic [LANES-1:0] lanes_of(int node);
    return (node == 0) ? g_node[0].pcs_lanes : g_node[1].pcs_lanes;
  endfunction

  function automatic logic [LANES-1:0] link_lanes_of(int node);
    return (node == 0) ? g_node[0].u_pcs.lanes : g_node[1].u_pcs.lanes;
  endfunction

  function automatic bit pcs_busy(int node);
    return (node == 0) ? g_node[0].pcs_req || g_node[0].pcs_ack :
        g_node[1].pcs_req || g_node[1].pcs_ack;
  endfunction

  function automatic int unsigned pcs_violations();
    return g_node[0].u_pcs.violations + g_node[1].u_pcs.violations;
  endfunction

  // true when both sides sit at mask with no lane request open
  function automatic bit lanes_settled(logic [LANES-1:0] mask);
    return lanes_of(0) == mask && lanes_of(1) == mask && !pcs_busy(0) && !pcs_busy(1);
  endfunction

  task automatic wait_lanes(logic [LANES-1:0] mask, longint unsigned limit, output bit reached);
    longint unsigned start;
    start = cycle;
    reached = 0;
    while (cycle - start < limit) begin
      if (lanes_settled(mask)) begin
        reached = 1;
        return;
      end
      @(posedge clk);
    end
  endtask

  // one width change, from the initiator's advertisement to payload flits at the new width on
  // both sides, or to both acknowledges when payload is not needed
  task automatic width_change(int initiator, width_e width, logic [31:0] pm_value,
                              bit need_payload, longint unsigned limit,
                              output longint unsigned took);
    logic [LANES-1:0] mask;
    longint unsigned start;
    longint unsigned done_at[2];
    mask = mask_of(width);
    took = NEVER;
    for (int n = 0; n < 2; n++) begin
      resume_mask[n] = mask;
      resume_cycle[n] = NEVER;
      resume_armed[n] = need_payload;
      done_at[n] = NEVER;
    end
    if (lanes_of(0) == mask || lanes_of(1) == mask) begin
      tb_error($sformatf("change to %s requested with lanes already at %b %b", width_name(width),
                         lanes_of(0), lanes_of(1)));
      return;
    end
    adv_target[initiator] = width;
    adv_cycle[initiator] = NEVER;
    adv_armed[initiator] = 1;
    start = cycle;
    apb_write(initiator, REG_PM_CTRL, pm_value);
    $display("[%0d] node %0d forced to %s", cycle, initiator, width_name(width));
    while (cycle - start < limit) begin
      for (int n = 0; n < 2; n++)
        if (done_at[n] == NEVER && lanes_of(n) == mask && !need_payload) done_at[n] = cycle;
      if (need_payload) begin
        done_at[0] = resume_cycle[0];
        done_at[1] = resume_cycle[1];
      end
      if (done_at[0] != NEVER && done_at[1] != NEVER && adv_cycle[initiator] != NEVER) break;
      @(posedge clk);
    end
    adv_armed[initiator] = 0;
    resume_armed[0] = 0;
    resume_armed[1] = 0;
    if (adv_cycle[initiator] == NEVER) begin
      tb_error($sformatf("node %0d never advertised %s within %0d cycles", initiator,
                         width_name(width), limit));
      return;
    end
    if (done_at[0] == NEVER || done_at[1] == NEVER) begin
      tb_error($sformatf("change to %s not complete %0d cycles after node %0d advertised it (lanes %b %b, %s)",
                         width_name(width), cycle - adv_cycle[initiator], initiator, lanes_of(0),
                         lanes_of(1), need_payload ? "payload at the new width" : "acknowledges"));
      return;
    end
    took = (done_at[0] > done_at[1] ? done_at[0] : done_at[1]) - adv_cycle[initiator];
    $display("[%0d] change to %s: advertised at %0d, node A done at %0d, node B done at %0d",
             cycle, width_name(width), adv_cycle[initiator], done_at[0], done_at[1]);
  endtask

  task automatic wait_until_advertised(int node, longint unsigned limit);
    longint unsigned start;
    start = cycle;
    while (adv_cycle[node] == NEVER && cycle - start < limit) @(posedge clk);
  endtask

  // 256-byte reads and writes to random blocks of the peer's memory
  task automatic block_request(int node, bit write);
    acg_tb_txn txn;
    longint unsigned addr;
    int unsigned id;
    addr = REMOTE_BASE[1-node] + 64'h100 * ($urandom % 256);
    id = $urandom % 16;
    if (node == 0) begin
      if (write) txn = g_node[0].u_mgr.make_write(id, addr, 1, 7, BURST_INCR, 0);
      else txn = g_node[0].u_mgr.make_read(id, addr, 1, 7, BURST_INCR);
    end else begin
      if (write) txn = g_node[1].u_mgr.make_write(id, addr, 1, 7, BURST_INCR, 0);
      else txn = g_node[1].u_mgr.make_read(id, addr, 1, 7, BURST_INCR);
    end
    // data of a write leaves this node, data of a read comes back to it
    offered_bytes[write ? node : 1-node] += BLOCK_BYTES;
    issue(node, txn);
  endtask

  task automatic full_traffic(int node, int unsigned write_pct);
    while (!traffic_stop) block_request(node, chance(write_pct));
  endtask

  // mean gap for a share of the x4 payload capacity in each direction
  task automatic paced_traffic(int node, int unsigned load_permille, int unsigned write_pct);
    int unsigned mean_gap;
    mean_gap = (BLOCK_BYTES * 1000) / (X4_PAYLOAD_BYTES_PER_CYCLE * load_permille);
    while (!traffic_stop) begin
      repeat (rand_range(1, 2 * mean_gap - 1)) @(posedge clk);
      if (!traffic_stop) block_request(node, chance(write_pct));
    end
  endtask

  // error events a test provoked on purpose; any other bit stays for the final check
  task automatic clear_irq(int node, logic [31:0] allowed, logic [31:0] required);
    logic [31:0] status;
    apb_read(node, REG_IRQ_STATUS, status);
    tb_check((status & required) == required,
             $sformatf("node %0d IRQ_STATUS %h lacks %h", node, status, required));
    if ((status & allowed) != 0) apb_write(node, REG_IRQ_STATUS, status & allowed);
  endtask

  task automatic set_pm(logic [31:0] value_a, logic [31:0] value_b);
    fork
      apb_write(0, REG_PM_CTRL, value_a);
      apb_write(1, REG_PM_CTRL, value_b);
    join
  endtask

  // x4 to x1 and back under traffic in both directions, forced on node A
  task automatic test_width_change();
    longint unsigned down;
    longint unsigned up;
    int unsigned payload_start[2];
    bit reached;
    set_pm(pm_ctrl(0, 0, 0, WIDTH_X4), pm_ctrl(0, 0, 0, WIDTH_X4));
    traffic_stop = 0;
    fork
      full_traffic(0, 50);
      full_traffic(1, 50);
      begin
        repeat (plusarg_int("settle", 3000)) @(posedge clk);
        tb_check(lanes_settled(4'b1111), $sformatf("lanes %b %b before the change", lanes_of(0),
                                                   lanes_of(1)));
        width_change(0, WIDTH_X1, pm_ctrl(0, 0, 1, WIDTH_X1), 1, 3 * WIDTH_CHANGE_LIMIT, down);
        payload_start[0] = payload_sent[0];
        payload_start[1] = payload_sent[1];
        repeat (plusarg_int("hold", 4000)) @(posedge clk);
        tb_check(lanes_settled(4'b0001), $sformatf("lanes %b %b while held at x1", lanes_of(0),
                                                   lanes_of(1)));
        tb_check(payload_sent[0] > payload_start[0] && payload_sent[1] > payload_start[1],
                 "no payload flit sent at x1");
        width_change(0, WIDTH_X4, pm_ctrl(0, 0, 1, WIDTH_X4), 1, 3 * WIDTH_CHANGE_LIMIT, up);
        repeat (plusarg_int("settle", 3000)) @(posedge clk);
        traffic_stop = 1;
      end
    join
    wait_lanes(4'b1111, 100, reached);
    tb_check(reached, $sformatf("lanes %b %b at the end", lanes_of(0), lanes_of(1)));
    $display("FIGURE width_change_x4_to_x1_cycles %0d (target at most %0d)",
             figure(down), WIDTH_CHANGE_LIMIT);
    $display("FIGURE width_change_x1_to_x4_cycles %0d (target at most %0d)",
             figure(up), WIDTH_CHANGE_LIMIT);
    tb_check(down != NEVER && down <= WIDTH_CHANGE_LIMIT,
             $sformatf("x4 to x1 took %0d cycles, target %0d", figure(down), WIDTH_CHANGE_LIMIT));
    tb_check(up != NEVER && up <= WIDTH_CHANGE_LIMIT,
             $sformatf("x1 to x4 took %0d cycles, target %0d", figure(up), WIDTH_CHANGE_LIMIT));
  endtask

  // 5% offered load with the predictor at its reset settings
  task automatic test_power();
    longint unsigned cycles;
    longint unsigned start;
    longint unsigned lanes_start[2][LANES+1];
    longint unsigned offered_start[2];
    int unsigned flits_start[2][3];
    int unsigned load_permille;
    int unsigned status_checks;
    cycles = plusarg_int("power_cycles", 150000);
    load_permille = plusarg_int("load_permille", 50);
    status_checks = 0;
    for (int k = 0; k <= LANES; k++) begin
      lanes_start[0][k] = g_node[0].u_pcs.lane_cycles[k];
      lanes_start[1][k] = g_node[1].u_pcs.lane_cycles[k];
    end
    // predictor and idle on at both sides, whatever their reset values
    set_pm(pm_ctrl(1, 1, 0, WIDTH_IDLE), pm_ctrl(1, 1, 0, WIDTH_IDLE));
    offered_start[0] = offered_bytes[0];
    offered_start[1] = offered_bytes[1];
    flits_start[0] = '{g_node[0].u_mon_tx.flits_payload, g_node[0].u_mon_tx.flits_blank,
                       g_node[0].u_mon_tx.flits_control};
    flits_start[1] = '{g_node[1].u_mon_tx.flits_payload, g_node[1].u_mon_tx.flits_blank,
                       g_node[1].u_mon_tx.flits_control};
    start = cycle;
    power_probe_start();
    traffic_stop = 0;
    fork
      paced_traffic(0, load_permille, 50);
      paced_traffic(1, load_permille, 50);
      begin
        // STATUS.WIDTH follows the lanes of its own side
        while (cycle - start < cycles) begin
          repeat (2048) @(posedge clk);
          for (int node = 0; node < 2; node++) begin
            logic [31:0] status;
            logic [LANES-1:0] lanes_now;
            lanes_now = lanes_of(node);
            if (pcs_busy(node)) continue;
            apb_read(node, REG_STATUS, status);
            if (pcs_busy(node) || lanes_of(node) != lanes_now) continue;
            status_checks++;
            tb_check(mask_of(width_e'(status[2:1])) == lanes_now,
                     $sformatf("node %0d STATUS.WIDTH %0d with lanes %b", node, status[2:1],
                               lanes_now));
          end
        end
        traffic_stop = 1;
      end
    join
    power_probe_stop();
    for (int node = 0; node < 2; node++) begin
      longint unsigned narrow;
      longint unsigned total;
      longint unsigned counts[LANES+1];
      real share;
      real load;
      for (int k = 0; k <= LANES; k++)
        counts[k] = (node == 0 ? g_node[0].u_pcs.lane_cycles[k] :
                     g_node[1].u_pcs.lane_cycles[k]) - lanes_start[node][k];
      narrow = counts[0] + counts[1];
      total = counts[0] + counts[1] + counts[2] + counts[4];
      share = 100.0 * real'(narrow) / real'(total);
      load = 100.0 * real'(offered_bytes[node] - offered_start[node]) /
          real'(total * X4_PAYLOAD_BYTES_PER_CYCLE);
      $display("FIGURE offered_load_pct node %s %0.2f (data bytes leaving the node over x4 payload capacity)",
               node == 0 ? "A" : "B", load);
      $display("FIGURE narrow_or_idle_pct node %s %0.1f (target at least 80; x4 %0d x2 %0d x1 %0d idle %0d cycles)",
               node == 0 ? "A" : "B", share, counts[4], counts[2], counts[1], counts[0]);
      tb_check(share >= 80.0, $sformatf("node %0d at x1 or idle %0.1f%% of %0d cycles, target 80%%",
                                        node, share, total));
      // flits behind the link layer's beat registers
      $display("FIGURE power_flits node %s payload %0d blank %0d control %0d, beats in %0.1f%% of cycles",
               node == 0 ? "A" : "B",
               (node == 0 ? g_node[0].u_mon_tx.flits_payload : g_node[1].u_mon_tx.flits_payload) -
               flits_start[node][0],
               (node == 0 ? g_node[0].u_mon_tx.flits_blank : g_node[1].u_mon_tx.flits_blank) -
               flits_start[node][1],
               (node == 0 ? g_node[0].u_mon_tx.flits_control : g_node[1].u_mon_tx.flits_control) -
               flits_start[node][2],
               100.0 * real'(2 * ((node == 0 ?
                   g_node[0].u_mon_tx.flits_payload + g_node[0].u_mon_tx.flits_control :
                   g_node[1].u_mon_tx.flits_payload + g_node[1].u_mon_tx.flits_control) -
                   flits_start[node][0] - flits_start[node][2])) / real'(total));
    end
    tb_check(status_checks > 0, "STATUS.WIDTH never compared");
    power_probe_report(10.0);
  endtask

  // both nodes force different widths in the same cycle, and the wider target wins
  task automatic collision_round(width_e width_a, width_e width_b);
    width_e winner;
    width_e loser;
    longint unsigned start;
    bit reached;
    winner = width_a > width_b ? width_a : width_b;
    loser = width_a > width_b ? width_b : width_a;
    for (int n = 0; n < 2; n++)
      foreach (narrow_request_seen[n][k]) narrow_request_seen[n][k] = 0;
    $display("[%0d] collision: node A forces %s, node B forces %s", cycle, width_name(width_a),
             width_name(width_b));
    set_pm(pm_ctrl(0, 0, 1, width_a), pm_ctrl(0, 0, 1, width_b));

    // the forces are lifted once both sides request the winner, so neither target is repeated
    start = cycle;
    while (!(g_node[0].pcs_req && g_node[1].pcs_req &&
             g_node[0].pcs_lane_mask == mask_of(winner) &&
             g_node[1].pcs_lane_mask == mask_of(winner)) && cycle - start < 10000)
      @(posedge clk);
    set_pm(pm_ctrl(0, 0, 0, WIDTH_X4), pm_ctrl(0, 0, 0, WIDTH_X4));
    wait_lanes(mask_of(winner), 10000, reached);
    tb_check(reached, $sformatf("collision %s against %s: lanes %b %b, expected %b",
                                width_name(width_a), width_name(width_b), lanes_of(0),
                                lanes_of(1), mask_of(winner)));
    for (int n = 0; n < 2; n++)
      tb_check(!narrow_request_seen[n][$countones(mask_of(loser))],
               $sformatf("node %0d requested the losing width %s", n, width_name(loser)));
    repeat (3000) @(posedge clk);
    tb_check(lanes_settled(mask_of(winner)), $sformatf("lanes %b %b 3000 cycles after the collision",
                                                       lanes_of(0), lanes_of(1)));
  endtask

  task automatic test_width_collision();
    set_pm(pm_ctrl(0, 0, 0, WIDTH_X4), pm_ctrl(0, 0, 0, WIDTH_X4));
    traffic_stop = 0;
    fork
      paced_traffic(0, 200, 50);
      paced_traffic(1, 200, 50);
      begin
        repeat (2000) @(posedge clk);
        collision_round(WIDTH_X1, WIDTH_X2);
        collision_round(WIDTH_X4, WIDTH_X1);
        traffic_stop = 1;
      end
    join
  endtask

  // the agreement is lost on a quiet link and must be repeated
  task automatic test_width_agree_lost();
    longint unsigned took;
    bit reached;
    set_pm(pm_ctrl(0, 0, 0, WIDTH_X4), pm_ctrl(0, 0, 0, WIDTH_X4));
    repeat (1000) @(posedge clk);
    tap_arm(0, TAP_DROP_AGREE, 1);
    width_change(0, WIDTH_X1, pm_ctrl(0, 0, 1, WIDTH_X1), 0, 20000, took);
    tap_arm(0, TAP_OFF, 0);
    tb_check(tap_hits[0] == 1, $sformatf("%0d agreement flits dropped, expected 1", tap_hits[0]));
    $display("FIGURE width_change_agreement_lost_cycles %0d (quiet link, to both acknowledges)",
             figure(took));
    wait_lanes(4'b0001, 2000, reached);
    tb_check(reached, "lanes not at x1 after the lost agreement");
    traffic_both(40);
    wait_idle(0, 40000);
    wait_idle(1, 40000);
    width_change(0, WIDTH_X4, pm_ctrl(0, 0, 1, WIDTH_X4), 0, 20000, took);
    tb_check(took != NEVER, "return to x4 did not complete");
  endtask

  task automatic wait_both_idle(longint unsigned limit, output bit reached);
    longint unsigned start;
    start = cycle;
    reached = 0;
    while (cycle - start < limit) begin
      if (lanes_of(0) == 4'b0000 && lanes_of(1) == 4'b0000 && !pcs_busy(0) && !pcs_busy(1)) begin
        reached = 1;
        return;
      end
      @(posedge clk);
    end
  endtask

  // both sides idle, then one request on one side
  task automatic test_idle_wake();
    bit reached;
    int unsigned window;
    window = plusarg_int("pm_window", 256);
    set_pm(pm_ctrl(1, 1, 0, WIDTH_IDLE), pm_ctrl(1, 1, 0, WIDTH_IDLE));
    fork
      apb_write(0, REG_PM_WINDOW, window);
      apb_write(1, REG_PM_WINDOW, window);
    join
    for (int round = 0; round < 2; round++) begin
      acg_tb_txn txn;
      int node;
      int unsigned acks_start[2];
      longint unsigned issued;
      longint unsigned addr;
      int unsigned id;
      node = round;

      // the time spent idle, the block and the ID come from the seed
      wait_both_idle(200000, reached);
      if (reached) begin
        repeat ($urandom % 2000) @(posedge clk);
        wait_both_idle(200000, reached);
      end
      if (!reached) begin
        tb_error($sformatf("both sides not idle (lanes %b %b)", lanes_of(0), lanes_of(1)));
        return;
      end
      addr = REMOTE_BASE[1-node] + 64'h100 * ($urandom % 256);
      id = $urandom % 16;
      $display("[%0d] both sides idle, node %0d reads %h on ID %0d", cycle, node, addr, id);
      acks_start[0] = g_node[0].u_pcs.acks.size();
      acks_start[1] = g_node[1].u_pcs.acks.size();
      issued = cycle;
      if (node == 0) txn = g_node[0].u_mgr.make_read(id, addr, 1, 7, BURST_INCR);
      else txn = g_node[1].u_mgr.make_read(id, addr, 1, 7, BURST_INCR);
      issue(node, txn);
      wait_idle(node, 20000);
      tb_check(txn.rtime.size() == 2, $sformatf("read from node %0d after idle not answered", node));
      if (txn.rtime.size() != 0)
        $display("FIGURE idle_wake_read_cycles node %s %0d (AR accepted to first R beat, both sides idle)",
                 node == 0 ? "A" : "B", txn.rtime[0] - txn.t_accept);
      // both sides woke alone with 0001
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
        tb_check(woke, $sformatf("node %0d did not wake to 0001 for the read", n));
      end
    end
  endtask

  // a request from node A reaches node B around the time node B asks for idle
  task automatic test_idle_race();
    int unsigned window;
    int unsigned centres[$];
    int unsigned offsets[$];
    window = plusarg_int("pm_window", 256);

    // each offset is drawn within 10 cycles of its centre, so every seed keeps the spread from 0
    // to 250 cycles and the cluster around 100
    centres = '{0, 30, 60, 80, 90, 100, 110, 130, 160, 250};
    foreach (centres[i])
      offsets.push_back(rand_range(centres[i] < 10 ? 0 : centres[i] - 10,
                                   centres[i] > 240 ? 250 : centres[i] + 10));
    set_pm(pm_ctrl(1, 1, 0, WIDTH_IDLE), pm_ctrl(1, 1, 0, WIDTH_IDLE));
    fork
      apb_write(0, REG_PM_WINDOW, window);
      apb_write(1, REG_PM_WINDOW, window);
    join
    foreach (offsets[round]) begin
      acg_tb_txn txn;
      longint unsigned start;
      longint unsigned addr;
      start = cycle;
      // node B asks for idle
      while (!(g_node[1].pcs_req && g_node[1].pcs_lane_mask == 4'b0000) && cycle - start < 100000)
        @(posedge clk);
      if (cycle - start >= 100000) begin
        tb_error($sformatf("round %0d: node B never requested idle", round));
        return;
      end
      repeat (offsets[round]) @(posedge clk);
      $display("[%0d] round %0d: node A reads %0d cycles after node B asked for idle", cycle,
               round, offsets[round]);
      addr = REMOTE_BASE[1] + 64'h100 * ($urandom % 256);
      if (round % 2 == 0)
        txn = g_node[0].u_mgr.make_read($urandom % 8, addr, 1, 7, BURST_INCR);
      else txn = g_node[0].u_mgr.make_write($urandom % 8, addr, 1, 7, BURST_INCR, 0);
      issue(0, txn);
      wait_idle(0, 20000);
      tb_check(txn.t_done != NEVER, $sformatf("round %0d: request not answered", round));
      if (txn.t_done != NEVER)
        $display("[%0d] round %0d answered after %0d cycles", cycle, round, txn.t_done - txn.t_accept);
    end
  endtask

  // a flit is lost while the change starts, so a replay overlaps the handshake
  task automatic test_width_replay();
    longint unsigned down;
    longint unsigned up;
    int unsigned replays_start;
    set_pm(pm_ctrl(0, 0, 0, WIDTH_X4), pm_ctrl(0, 0, 0, WIDTH_X4));
    traffic_stop = 0;
    fork
      full_traffic(0, 50);
      full_traffic(1, 50);
      begin
        repeat (3000) @(posedge clk);
        replays_start = g_node[0].u_mon_tx.flits_replayed + g_node[1].u_mon_tx.flits_replayed;
        adv_cycle[0] = NEVER;
        fork
          width_change(0, WIDTH_X1, pm_ctrl(0, 0, 1, WIDTH_X1), 1, 3 * WIDTH_CHANGE_LIMIT, down);
          begin
            // the first payload flit node B takes after node A advertised
            wait_until_advertised(0, 3 * WIDTH_CHANGE_LIMIT);
            if (adv_cycle[0] != NEVER) tap_arm(1, TAP_DROP_PAYLOAD, 1);
          end
        join
        tb_check(tap_hits[1] == 1, "no payload flit was dropped into node B");
        repeat (3000) @(posedge clk);
        adv_cycle[0] = NEVER;
        fork
          width_change(0, WIDTH_X4, pm_ctrl(0, 0, 1, WIDTH_X4), 1, 3 * WIDTH_CHANGE_LIMIT, up);
          begin
            // node B's agreement races a flit lost on its way to node A
            longint unsigned start;
            wait_until_advertised(0, 3 * WIDTH_CHANGE_LIMIT);
            start = cycle;
            while (!pm_sent[1].agree && cycle - start < 3 * WIDTH_CHANGE_LIMIT) @(posedge clk);
            if (pm_sent[1].agree) tap_arm(0, TAP_DROP_PAYLOAD, 1);
          end
        join
        tb_check(tap_hits[0] == 1, "no payload flit was dropped into node A");
        repeat (3000) @(posedge clk);
        traffic_stop = 1;
        tb_check(g_node[0].u_mon_tx.flits_replayed + g_node[1].u_mon_tx.flits_replayed >
                     replays_start, "no flit was replayed");
      end
    join
    $display("FIGURE width_change_with_replay_cycles x4 to x1 %0d, x1 to x4 %0d",
             figure(down), figure(up));
    tb_check(down != NEVER && up != NEVER, "a width change with a replay did not complete");
  endtask

  // the acks of node A's last flits before the downshift are lost to CRC errors
  task automatic test_width_last_ack();
    longint unsigned took;
    int unsigned replays_start;
    bit reached;
    set_pm(pm_ctrl(0, 0, 0, WIDTH_X4), pm_ctrl(0, 0, 0, WIDTH_X4));
    traffic_stop = 0;
    fork
      // node B reads, so node A's last flits carry responses that need nothing back but acks
      paced_traffic(1, 300, 0);
      begin
        repeat (3000) @(posedge clk);
        traffic_stop = 1;
        fork
          width_change(0, WIDTH_X1, pm_ctrl(0, 0, 1, WIDTH_X1), 0, 20000, took);
          begin
            longint unsigned start;
            start = cycle;
            while (!g_node[0].pcs_req && cycle - start < 20000) @(posedge clk);
            replays_start = g_node[0].u_mon_tx.flits_replayed;
            $display("[%0d] node A requested %b; acks on their way to it are corrupted", cycle,
                     g_node[0].pcs_lane_mask);
            tap_arm(0, TAP_CORRUPT_NEW_ACK, 1000);
            while (!(g_node[1].pcs_ack && g_node[1].pcs_lanes == 4'b0001) && cycle - start < 20000)
              @(posedge clk);
            tap_arm(0, TAP_OFF, 0);
          end
        join
      end
    join
    wait_idle(1, 60000);
    repeat (20000) @(posedge clk);
    $display("FIGURE width_change_last_ack_lost_cycles %0d, %0d acks lost, node A replayed %0d flits after",
             figure(took), tap_hits[0],
             g_node[0].u_mon_tx.flits_replayed - replays_start);
    tb_check(tap_hits[0] != 0, "no flit with a new ack reached node A during the downshift");
    if (tap_hits[0] != 0) clear_irq(0, 32'h1 << IRQ_CRC_ERROR, 32'h1 << IRQ_CRC_ERROR);
    wait_lanes(4'b0001, 100, reached);
    tb_check(reached, $sformatf("lanes %b %b after the downshift", lanes_of(0), lanes_of(1)));
    traffic_both(60);
  endtask

  // node B starts x4 to x1, node A agrees and requests 0001, and node B is reset
  task automatic test_width_peer_reset();
    longint unsigned start;
    longint unsigned took;
    bit reached;
    set_pm(pm_ctrl(0, 0, 0, WIDTH_X4), pm_ctrl(0, 0, 0, WIDTH_X4));
    repeat (1000) @(posedge clk);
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
    g_node[1].u_mgr.reset_state();
    apb_write(1, REG_PM_CTRL, pm_ctrl(0, 0, 0, WIDTH_X4));
    program_node(1);
    fork
      wait_link_up(0, 40000);
      wait_link_up(1, 40000);
    join
    wait_lanes(4'b0001, 20000, reached);
    tb_check(reached, $sformatf("lanes %b %b after the reset, expected the pending 0001",
                                lanes_of(0), lanes_of(1)));
    $display("[%0d] link up again at lanes %b %b", cycle, lanes_of(0), lanes_of(1));
    clear_irq(0, 32'h7, 32'h1 << IRQ_PEER_RESET);
    clear_irq(1, 32'h1, 32'h0);
    traffic_both(100);
    wait_idle(0, 60000);
    wait_idle(1, 60000);
    width_change(0, WIDTH_X4, pm_ctrl(0, 0, 1, WIDTH_X4), 0, 20000, took);
    tb_check(took != NEVER, "return to x4 after the peer reset did not complete");
    traffic_both(60);
  endtask

  function automatic longint unsigned cycles_off_x1(int node);
    if (node == 0)
      return g_node[0].u_pcs.lane_cycles[4] + g_node[0].u_pcs.lane_cycles[2] +
          g_node[0].u_pcs.lane_cycles[0];
    return g_node[1].u_pcs.lane_cycles[4] + g_node[1].u_pcs.lane_cycles[2] +
        g_node[1].u_pcs.lane_cycles[0];
  endfunction

  // short-transaction flood with both nodes held at x1
  task automatic test_flood_x1();
    longint unsigned took;
    longint unsigned other_lanes[2];
    int unsigned both_headers;
    bit reached;
    set_pm(pm_ctrl(0, 0, 0, WIDTH_X4), pm_ctrl(0, 0, 0, WIDTH_X4));
    repeat (1000) @(posedge clk);
    width_change(0, WIDTH_X1, pm_ctrl(0, 0, 1, WIDTH_X1), 0, 3 * WIDTH_CHANGE_LIMIT, took);
    wait_lanes(4'b0001, 2000, reached);
    tb_check(reached, $sformatf("flood_x1: lanes %b %b before the flood", lanes_of(0),
                                lanes_of(1)));
    for (int n = 0; n < 2; n++) other_lanes[n] = cycles_off_x1(n);
    both_headers = cover_hits["beat_with_request_and_response_header"];

    traffic_both(plusarg_int("traffic", 1000));
    wait_idle(0, 60000);
    wait_idle(1, 60000);

    for (int n = 0; n < 2; n++)
      tb_check(cycles_off_x1(n) == other_lanes[n],
               $sformatf("flood_x1: node %0d left x1 during the flood", n));
    both_headers = cover_hits["beat_with_request_and_response_header"] - both_headers;
    $display("FIGURE flood_x1 beats with a request and a response header %0d, most headers of one channel in a beat %0d",
             both_headers, g_node[0].u_mon_tx.max_headers_per_beat >
             g_node[1].u_mon_tx.max_headers_per_beat ? g_node[0].u_mon_tx.max_headers_per_beat :
             g_node[1].u_mon_tx.max_headers_per_beat);
    tb_check(both_headers != 0, "flood_x1: no beat at x1 started a request and a response");
  endtask

  localparam logic [11:0] REG_PM_BACKLOG = 12'h054;
  localparam logic [11:0] REG_PM_DWELL = 12'h058;
  localparam logic [11:0] REG_PM_IDLE = 12'h05C;
  // The specification gives no cycle count from a power register to the ports. The 12 cycles
  // that it allows from an accepted AR to the first beat of its flit are allowed here for the
  // path from a register to a port at x4, and four times that at x1.
  localparam int unsigned PM_PORT_ALLOWANCE = 12;

  task automatic pm_write(logic [11:0] addr, logic [31:0] value,
                          output longint unsigned access_end);
    apb_write(0, addr, value);
    access_end = g_node[0].u_apb.released;
  endtask

  // From the cycle after the write the new setting opens a change, so the next flit that node A
  // sends carries the target. On a quiet link that flit is due at once, because the last flit
  // started more than CTRL_INTERVAL + 1 cycles earlier.
  task automatic pm_expect_target(string what, width_e width, logic [11:0] addr,
                                  logic [31:0] value, longint unsigned bound);
    longint unsigned access_end;
    longint unsigned start;
    adv_target[0] = width;
    adv_cycle[0] = NEVER;
    adv_armed[0] = 1;
    pm_write(addr, value, access_end);
    start = cycle;
    while (adv_cycle[0] == NEVER && cycle - start < 20000) @(posedge clk);
    adv_armed[0] = 0;
    $display("FIGURE power_register %s: first flit advertising %s %0d cycles after the write (bound %0d)",
             what, width_name(width), adv_cycle[0] == NEVER ? -1 :
             longint'(adv_cycle[0] - access_end), bound);
    tb_check(adv_cycle[0] != NEVER && adv_cycle[0] > access_end &&
             adv_cycle[0] - access_end <= bound,
             $sformatf("%s: write ended at %0d, first flit of node A advertising %s at %0d, bound %0d cycles",
                       what, access_end, width_name(width), figure(adv_cycle[0]), bound));
  endtask

  // a lane request of node A for mask within bound cycles of the write
  task automatic pm_expect_request(string what, logic [LANES-1:0] mask, logic [11:0] addr,
                                   logic [31:0] value, longint unsigned bound);
    longint unsigned access_end;
    longint unsigned start;
    longint unsigned seen;
    pm_write(addr, value, access_end);
    start = cycle;
    seen = NEVER;
    while (cycle - start < 20000) begin
      if (g_node[0].pcs_req && g_node[0].pcs_lane_mask == mask) begin
        seen = cycle;
        break;
      end
      @(posedge clk);
    end
    $display("FIGURE power_register %s: lane request %b %0d cycles after the write (bound %0d)",
             what, mask, seen == NEVER ? -1 : longint'(seen - access_end), bound);
    tb_check(seen != NEVER && seen > access_end && seen - access_end <= bound,
             $sformatf("%s: write ended at %0d, lane request %b of node A at %0d, bound %0d cycles",
                       what, access_end, mask, figure(seen), bound));
  endtask

  // node A holds a setting for a while, and nothing may act on it meanwhile
  task automatic pm_hold(string what, width_e width, logic [LANES-1:0] lanes,
                         longint unsigned cycles);
    longint unsigned start;
    bit idle_requested;
    adv_target[0] = width;
    adv_cycle[0] = NEVER;
    adv_armed[0] = 1;
    idle_requested = 0;
    start = cycle;
    while (cycle - start < cycles) begin
      if (g_node[0].pcs_req && g_node[0].pcs_lane_mask == 4'b0000) idle_requested = 1;
      @(posedge clk);
    end
    adv_armed[0] = 0;
    tb_check(adv_cycle[0] == NEVER,
             $sformatf("%s: node A advertised %s at %0d while held", what, width_name(width),
                       figure(adv_cycle[0])));
    tb_check(!idle_requested, $sformatf("%s: node A requested idle while held", what));
    tb_check(lanes_settled(lanes), $sformatf("%s: lanes %b %b while held at %b", what,
                                             lanes_of(0), lanes_of(1), lanes));
  endtask

  // power registers of node A, each written while the setting it replaces holds a change back
  task automatic test_power_register_timing();
    logic [31:0] interval;
    longint unsigned bound_x4;
    longint unsigned bound_x1;
    longint unsigned access_end;
    longint unsigned took;
    bit reached;
    // bounds from the reset interval, not from the read-back
    apb_read(0, REG_CTRL_INTERVAL, interval);
    tb_check(interval == CTRL_INTERVAL_RESET,
             $sformatf("power_register_timing: CTRL_INTERVAL reads %0d, reset value %0d", interval,
                       CTRL_INTERVAL_RESET));
    bound_x4 = CTRL_INTERVAL_RESET + 1 + PM_PORT_ALLOWANCE;
    bound_x1 = CTRL_INTERVAL_RESET + 1 + 4 * PM_PORT_ALLOWANCE;
    // node B follows every change and never idles
    set_pm(pm_ctrl(0, 0, 0, WIDTH_X4), pm_ctrl(0, 0, 0, WIDTH_X4));

    // the history votes x1 on a quiet link and waits for PM_DWELL, which is then lowered
    pm_write(REG_PM_DWELL, 32'd65535, access_end);
    pm_write(REG_PM_CTRL, pm_ctrl(1, 0, 0, WIDTH_IDLE), access_end);
    pm_hold("PM_DWELL 65535 at x4", WIDTH_X1, 4'b1111, 10 * 1024);
    pm_expect_target("PM_DWELL lowered to 16", WIDTH_X1, REG_PM_DWELL, 32'd16, bound_x4);
    wait_lanes(4'b0001, 3 * WIDTH_CHANGE_LIMIT, reached);
    tb_check(reached, $sformatf("PM_DWELL: lanes %b %b, expected x1", lanes_of(0), lanes_of(1)));

    // a backlog at x1 asks for nothing while PM_BACKLOG is 255, then at once
    pm_write(REG_PM_DWELL, 32'd65535, access_end);
    pm_write(REG_PM_BACKLOG, 32'd255, access_end);
    traffic_stop = 0;
    fork
      full_traffic(0, 100);
      begin
        pm_hold("PM_BACKLOG 255 at x1", WIDTH_X4, 4'b0001, 4000);
        pm_expect_target("PM_BACKLOG lowered to 16", WIDTH_X4, REG_PM_BACKLOG, 32'd16,
                         16 + 1 + bound_x1);
        wait_lanes(4'b1111, 3 * WIDTH_CHANGE_LIMIT, reached);
        tb_check(reached, $sformatf("PM_BACKLOG: lanes %b %b, expected x4", lanes_of(0),
                                    lanes_of(1)));
        traffic_stop = 1;
      end
    join
    wait_idle(0, 40000);
    pm_write(REG_PM_BACKLOG, 32'd128, access_end);

    // a forced width waits neither for the dwell time nor for a window
    pm_write(REG_PM_CTRL, pm_ctrl(0, 0, 0, WIDTH_IDLE), access_end);
    pm_write(REG_PM_WINDOW, 32'd0, access_end);
    pm_hold("quiet at x4", WIDTH_X1, 4'b1111, 500);
    pm_expect_target("PM_CTRL forced to x1", WIDTH_X1, REG_PM_CTRL, pm_ctrl(0, 0, 1, WIDTH_X1),
                     bound_x4);
    wait_lanes(4'b0001, 3 * WIDTH_CHANGE_LIMIT, reached);
    tb_check(reached, $sformatf("PM_CTRL.FORCE: lanes %b %b, expected x1", lanes_of(0),
                                lanes_of(1)));

    // idle waits for PM_CTRL.IDLE alone, and its clear wakes the side
    pm_write(REG_PM_WINDOW, 32'd256, access_end);
    pm_write(REG_PM_IDLE, 32'd1, access_end);
    pm_write(REG_PM_CTRL, pm_ctrl(1, 0, 0, WIDTH_IDLE), access_end);
    pm_hold("PM_CTRL.IDLE clear at x1", WIDTH_X4, 4'b0001, 10 * 256);
    pm_expect_request("PM_CTRL.IDLE set", 4'b0000, REG_PM_CTRL, pm_ctrl(1, 1, 0, WIDTH_IDLE),
                      PM_PORT_ALLOWANCE);
    begin
      longint unsigned start;
      start = cycle;
      while (!(lanes_of(0) == 4'b0000 && !pcs_busy(0)) && cycle - start < 20000) @(posedge clk);
      tb_check(lanes_of(0) == 4'b0000, $sformatf("PM_CTRL.IDLE: node A lanes %b, expected idle",
                                                 lanes_of(0)));
    end
    repeat (200) @(posedge clk);
    pm_expect_request("PM_CTRL.IDLE cleared", 4'b0001, REG_PM_CTRL, pm_ctrl(1, 0, 0, WIDTH_IDLE),
                      PM_PORT_ALLOWANCE);
    wait_lanes(4'b0001, 3 * WIDTH_CHANGE_LIMIT, reached);
    tb_check(reached, $sformatf("PM_CTRL.IDLE: lanes %b %b, expected x1", lanes_of(0),
                                lanes_of(1)));

    // back to x4 with the reset settings, and traffic at the end
    width_change(0, WIDTH_X4, pm_ctrl(0, 0, 1, WIDTH_X4), 0, 3 * WIDTH_CHANGE_LIMIT, took);
    tb_check(took != NEVER, "return to x4 did not complete");
    set_pm(pm_ctrl(0, 0, 0, WIDTH_X4), pm_ctrl(0, 0, 0, WIDTH_X4));
    pm_write(REG_PM_WINDOW, 32'd1024, access_end);
    pm_write(REG_PM_DWELL, 32'd2048, access_end);
    pm_write(REG_PM_IDLE, 32'd4, access_end);
    traffic_both(plusarg_int("traffic", 40));
  endtask

`ifndef ACG_TB_COMPLETER_B
  `ACG_TB_TEST(test_name == "width_change", "settle hold",
               test_width_change(); power_test_end();)
  `ACG_TB_TEST(test_name == "power", "power_cycles load_permille",
               test_power(); power_test_end();)
  `ACG_TB_TEST(test_name == "width_collision", "",
               test_width_collision(); power_test_end();)
  `ACG_TB_TEST(test_name == "width_agree_lost", RANDOM_TRAFFIC_KNOBS,
               test_width_agree_lost(); power_test_end();)
  `ACG_TB_TEST(test_name == "idle_wake", "pm_window",
               test_idle_wake(); power_test_end();)
  `ACG_TB_TEST(test_name == "idle_race", "pm_window",
               test_idle_race(); power_test_end();)
  `ACG_TB_TEST(test_name == "width_replay", "",
               test_width_replay(); power_test_end();)
  `ACG_TB_TEST(test_name == "width_last_ack", RANDOM_TRAFFIC_KNOBS,
               test_width_last_ack(); power_test_end();)
  `ACG_TB_TEST(test_name == "width_peer_reset", RANDOM_TRAFFIC_KNOBS,
               test_width_peer_reset(); power_test_end();)
  `ACG_TB_TEST(test_name == "flood_x1", {"traffic ", RANDOM_TRAFFIC_KNOBS},
               test_flood_x1(); power_test_end();)
  `ACG_TB_TEST(test_name == "power_register_timing", {"traffic ", RANDOM_TRAFFIC_KNOBS},
               test_power_register_timing(); power_test_end();)
`endif

  task automatic power_test_end();
    tb_check(pcs_violations() == 0, $sformatf("%0d PCS protocol violations", pcs_violations()));
    $display("FIGURE pcs_stopped_cycles node A %0d node B %0d, joint trainings cancelled %0d",
             g_node[0].u_pcs.stopped_cycles, g_node[1].u_pcs.stopped_cycles,
             g_node[0].u_pcs.joint_cancels + g_node[1].u_pcs.joint_cancels);
  endtask

  // wide register enables, counted by the probe sites bound into the design
  always @(posedge clk) if (acg_tb_power_pkg::measuring) acg_tb_power_pkg::measured_cycles++;

  task automatic power_probe_start();
    foreach (acg_tb_power_pkg::site_active[i]) acg_tb_power_pkg::site_active[i] = 0;
    acg_tb_power_pkg::measured_cycles = 0;
    acg_tb_power_pkg::measuring = 1;
  endtask

  task automatic power_probe_stop();
    acg_tb_power_pkg::measuring = 0;
  endtask

  task automatic power_probe_report(real limit_pct);
    real worst;
    int worst_index;
    longint unsigned cycles;
    worst = 0.0;
    worst_index = -1;
    cycles = acg_tb_power_pkg::measured_cycles;
    foreach (acg_tb_power_pkg::site_paths[i]) begin
      real share;
      share = 100.0 * real'(acg_tb_power_pkg::site_active[i]) / real'(cycles);
      $display("FIGURE register_enable_pct %0.2f %s %s (%0d bits)", share,
               acg_tb_power_pkg::site_paths[i], acg_tb_power_pkg::site_labels[i],
               acg_tb_power_pkg::site_bits[i]);
      if (worst_index < 0 || share > worst) begin
        worst = share;
        worst_index = i;
      end
    end
    tb_check(worst_index >= 0 && cycles != 0, "no wide register enable was sampled");
    if (worst_index < 0) return;
    $display("FIGURE register_enable_max_pct %0.2f %s %s over %0d cycles, %0d registers (target at most %0.0f)",
             worst, acg_tb_power_pkg::site_paths[worst_index],
             acg_tb_power_pkg::site_labels[worst_index], cycles,
             acg_tb_power_pkg::site_paths.size(), limit_pct);
    tb_check(worst <= limit_pct, $sformatf("register %s %s enabled in %0.2f%% of cycles, target %0.0f%%",
                                           acg_tb_power_pkg::site_paths[worst_index],
                                           acg_tb_power_pkg::site_labels[worst_index], worst,
                                           limit_pct));
  endtask

  // memory channels as served
  final begin
    for (int node = 0; node < 2; node++) begin
      for (int c = 0; c < 4; c++) begin
        longint unsigned reads;
        longint unsigned latency;
        reads = node == 0 ? g_node[0].u_mem.class_reads[c] : g_node[1].u_mem.class_reads[c];
        latency = node == 0 ? g_node[0].u_mem.class_latency[c] : g_node[1].u_mem.class_latency[c];
        if (reads != 0 && (g_node[0].u_mem.class_step != 0 || g_node[1].u_mem.class_step != 0))
          $display("FIGURE memory_channel node %s channel %0d reads %0d mean latency %0.1f", node == 0 ? "A" : "B", c,
                   reads, real'(latency) / real'(reads));
      end
    end
  end
