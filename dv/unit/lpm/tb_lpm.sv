module tb_lpm;
  import acg_pkg::*;
  import tb_lpm_pkg::*;

  localparam int unsigned CHANGE_LIMIT = 2000;

  typedef struct {
    longint unsigned at;
    flit_t           flit;
  } transit_t;

  logic clk = 1'b0;
  logic rst_n[2] = '{1'b0, 1'b0};
  logic enable[2] = '{1'b0, 1'b0};
  pm_cfg_t cfg;
  logic [7:0] backlog = '0;

  // side 0 is the design, side 1 the behavioural peer
  logic [LANES-1:0] mask[2];
  logic req[2];
  logic ack[2];
  logic tx_valid[2];
  logic tx_ready[2];
  logic lanes_up[2];
  logic pay_hold[2];
  logic pay_stopped[2];
  pm_fields_t pm_tx[2];
  logic pm_sent[2];
  logic pm_rx_valid[2];
  logic pm_rx_init[2];
  pm_fields_t pm_rx[2];
  logic tx_quiet[2];
  logic link_up[2];
  logic payload_open[2];
  logic out_valid[2];
  flit_t out_flit[2];
  logic in_beat[2] = '{1'b0, 1'b0};
  logic in_valid[2] = '{1'b0, 1'b0};
  flit_t in_flit[2];
  width_e width;

  string test_name;
  int unsigned seed = 1;
  longint unsigned max_cycles = 400_000;
  int unsigned checks = 0;
  int unsigned chan_delay = 100;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) $fatal(1, "watchdog: test %s did not finish", test_name);
  end

  acg_lpm u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n[0]),
      .i_link_enable  (enable[0]),
      .i_link_up      (link_up[0]),
      .i_cfg          (cfg),
      .o_pcs_lane_mask(mask[0]),
      .o_pcs_req      (req[0]),
      .i_pcs_ack      (ack[0]),
      .o_lanes_up     (lanes_up[0]),
      .o_pay_hold     (pay_hold[0]),
      .i_pay_stopped  (pay_stopped[0]),
      .o_pm_tx        (pm_tx[0]),
      .i_pm_sent      (pm_sent[0]),
      .i_pm_rx_valid  (pm_rx_valid[0]),
      .i_pm_rx_init   (pm_rx_init[0]),
      .i_pm_rx        (pm_rx[0]),
      .i_tx_quiet     (tx_quiet[0]),
      .i_tx_valid     (tx_valid[0]),
      .i_tx_ready     (tx_ready[0]),
      .i_rx_valid     (in_beat[0]),
      .i_backlog      (backlog),
      .o_width        (width)
  );

  tb_lpm_peer u_peer (
      .clk        (clk),
      .rst_n      (rst_n[1]),
      .link_enable(enable[1]),
      .link_up    (link_up[1]),
      .pcs_mask   (mask[1]),
      .pcs_req    (req[1]),
      .pcs_ack    (ack[1]),
      .lanes_up   (lanes_up[1]),
      .pay_hold   (pay_hold[1]),
      .pay_stopped(pay_stopped[1]),
      .pm_tx      (pm_tx[1]),
      .pm_sent    (pm_sent[1]),
      .pm_rx_valid(pm_rx_valid[1]),
      .pm_rx_init (pm_rx_init[1]),
      .pm_rx      (pm_rx[1]),
      .tx_quiet   (tx_quiet[1]),
      .tx_valid   (tx_valid[1]),
      .tx_ready   (tx_ready[1]),
      .rx_beat    (in_beat[1])
  );

  tb_lpm_link #(
      .SIDE(0)
  ) u_link_a (
      .clk         (clk),
      .rst_n       (rst_n[0]),
      .link_enable (enable[0]),
      .pay_hold    (pay_hold[0]),
      .lanes_up    (lanes_up[0]),
      .pm_tx       (pm_tx[0]),
      .pay_stopped (pay_stopped[0]),
      .pm_sent     (pm_sent[0]),
      .pm_rx_valid (pm_rx_valid[0]),
      .pm_rx_init  (pm_rx_init[0]),
      .pm_rx       (pm_rx[0]),
      .tx_quiet    (tx_quiet[0]),
      .link_up     (link_up[0]),
      .payload_open(payload_open[0]),
      .tx_valid    (tx_valid[0]),
      .tx_ready    (tx_ready[0]),
      .out_valid   (out_valid[0]),
      .out_flit    (out_flit[0]),
      .in_beat     (in_beat[0]),
      .in_valid    (in_valid[0]),
      .in_flit     (in_flit[0])
  );

  tb_lpm_link #(
      .SIDE(1)
  ) u_link_b (
      .clk         (clk),
      .rst_n       (rst_n[1]),
      .link_enable (enable[1]),
      .pay_hold    (pay_hold[1]),
      .lanes_up    (lanes_up[1]),
      .pm_tx       (pm_tx[1]),
      .pay_stopped (pay_stopped[1]),
      .pm_sent     (pm_sent[1]),
      .pm_rx_valid (pm_rx_valid[1]),
      .pm_rx_init  (pm_rx_init[1]),
      .pm_rx       (pm_rx[1]),
      .tx_quiet    (tx_quiet[1]),
      .link_up     (link_up[1]),
      .payload_open(payload_open[1]),
      .tx_valid    (tx_valid[1]),
      .tx_ready    (tx_ready[1]),
      .out_valid   (out_valid[1]),
      .out_flit    (out_flit[1]),
      .in_beat     (in_beat[1]),
      .in_valid    (in_valid[1]),
      .in_flit     (in_flit[1])
  );

  tb_lpm_pcs u_pcs (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (req),
      .mask        (mask),
      .tx_valid    (tx_valid),
      .payload_open(payload_open),
      .pay_held    (pay_hold),
      .tx_ready    (tx_ready),
      .ack         (ack)
  );

  // channel, one queue per direction
  transit_t transit[2][$];
  int unsigned drop_agree[2] = '{0, 0};
  int unsigned drop_advert[2] = '{0, 0};
  int unsigned drop_ppm = 0;
  int unsigned dropped = 0;

  function automatic bit drop_now(int s, flit_t flit);
    if (flit.kind == KIND_PAYLOAD) return 1'b0;
    if (drop_agree[s] != 0 && flit.pm.agree) begin
      drop_agree[s]--;
      return 1'b1;
    end
    if (drop_advert[s] != 0 && !flit.pm.quiesced && flit.kind == KIND_CONTROL &&
        flit.pm.target != WIDTH_IDLE && mask_of(width_e'(flit.pm.target)) != flit.pm.mask) begin
      drop_advert[s]--;
      return 1'b1;
    end
    return drop_ppm != 0 && $urandom_range(999_999) < drop_ppm;
  endfunction

  always @(negedge clk) begin
    for (int s = 0; s < 2; s++) begin
      int p;
      p = 1 - s;
      in_beat[p]  <= 1'b0;
      in_valid[p] <= 1'b0;
      if (out_valid[s]) begin
        if (drop_now(s, out_flit[s])) dropped++;
        else transit[s].push_back('{at: cycle + chan_delay, flit: out_flit[s]});
      end
      if (transit[s].size() != 0) begin
        if (transit[s][0].at == cycle + 1) in_beat[p] <= 1'b1;
        if (transit[s][0].at <= cycle) begin
          in_beat[p]  <= 1'b1;
          in_valid[p] <= 1'b1;
          in_flit[p]  <= transit[s][0].flit;
          void'(transit[s].pop_front());
        end
      end
    end
  end

  // reference predictor, sampled like the design at the rising edge
  logic ref_req_n = 1'b0;
  logic ref_lanes_n = 1'b0;
  logic [LANES-1:0] ref_mask_n = '0;
  bit ref_idle = 1'b0;
  bit ref_known = 1'b0;
  int unsigned ref_cycle = 0;
  int unsigned ref_tx = 0;
  int unsigned ref_rx = 0;
  bit ref_seen[$];
  bit ref_busy[$];
  bit ref_quiet[$];
  int unsigned ref_dwell = 0;
  int unsigned ref_run = 0;
  bit ref_hit = 1'b0;
  int unsigned ref_silent = 0;
  bit ref_vote_valid = 1'b0;
  width_e ref_vote = WIDTH_X4;
  bit ref_wish_valid = 1'b0;
  width_e ref_wish = WIDTH_X4;
  bit wish_hist_valid[8];
  width_e wish_hist[8];
  int unsigned windows_seen = 0;

  always @(negedge clk) begin
    ref_req_n   <= req[0];
    ref_mask_n  <= mask[0];
    ref_lanes_n <= lanes_up[0];
  end

  function automatic int unsigned sat16(int unsigned value);
    return (value > 65535) ? 65535 : value;
  endfunction

  task automatic ref_clear();
    ref_cycle = 0;
    ref_tx = 0;
    ref_rx = 0;
    ref_seen.delete();
    ref_busy.delete();
    ref_quiet.delete();
    ref_dwell = 0;
    ref_silent = 0;
    ref_vote_valid = 1'b0;
  endtask

  always @(posedge clk) begin
    bit tx_beat;
    bit rx_beat;
    bit restart;
    int unsigned last;
    tx_beat = tx_valid[0] && tx_ready[0];
    rx_beat = in_beat[0];
    restart = 1'b0;
    if (!rst_n[0]) begin
      ref_clear();
      ref_run   = 0;
      ref_hit   = 1'b0;
      ref_idle  = 1'b0;
      ref_known = 1'b0;
      ref_wish_valid = 1'b0;
    end else begin
      // lane changes restart the windows, the return from idle does not
      if (ref_req_n && ack[0]) begin
        if (ref_mask_n == 4'b0000) ref_idle = 1'b1;
        else if (ref_idle) ref_idle = 1'b0;
        else restart = 1'b1;
      end
      // backlog first, it does not wait for windows
      // transactions held back by a lane change or idle are no backlog
      ref_hit = (backlog >= 2) && ref_lanes_n && (ref_run > cfg.backlog);
      if (backlog >= 2 && ref_lanes_n) ref_run = (ref_run < 255) ? ref_run + 1 : 255;
      else ref_run = 0;
      if (restart) begin
        ref_clear();
      end else begin
        if (tx_beat || rx_beat) ref_silent = 0;
        ref_tx = sat16(ref_tx + tx_beat);
        ref_rx = sat16(ref_rx + rx_beat);
        last = (cfg.window == 0) ? 65535 : cfg.window - 1;
        if (ref_cycle >= last) begin
          int unsigned level;
          int unsigned busy_votes;
          int unsigned quiet_votes;
          int unsigned mid_votes;
          level = (ref_tx > ref_rx) ? ref_tx : ref_rx;
          ref_seen.push_front(1'b1);
          ref_busy.push_front(level > cfg.upper);
          ref_quiet.push_front(level < cfg.lower);
          if (ref_seen.size() > 8) begin
            void'(ref_seen.pop_back());
            void'(ref_busy.pop_back());
            void'(ref_quiet.pop_back());
          end
          if (level == 0 && ref_silent < 255) ref_silent++;
          busy_votes = 0;
          quiet_votes = 0;
          mid_votes = 0;
          foreach (ref_seen[i]) begin
            busy_votes += ref_busy[i];
            quiet_votes += ref_quiet[i];
            mid_votes += !ref_busy[i] && !ref_quiet[i];
          end
          ref_vote_valid = 1'b1;
          if (busy_votes >= 2) ref_vote = WIDTH_X4;
          else if (mid_votes >= 4) ref_vote = WIDTH_X2;
          else if (quiet_votes >= 4) ref_vote = WIDTH_X1;
          else ref_vote_valid = 1'b0;
          windows_seen++;
          ref_cycle = 0;
          ref_tx = 0;
          ref_rx = 0;
        end else begin
          ref_cycle++;
        end
        if (ref_dwell < 65535) ref_dwell++;
      end
      ref_wish_valid = 1'b0;
      if (cfg.force_enable && cfg.force_width != WIDTH_IDLE) begin
        ref_wish_valid = 1'b1;
        ref_wish = cfg.force_width;
      end else if (cfg.predict_enable) begin
        if (ref_hit) begin
          ref_wish_valid = 1'b1;
          ref_wish = WIDTH_X4;
        end else if (ref_vote_valid && ref_dwell >= cfg.dwell) begin
          ref_wish_valid = 1'b1;
          ref_wish = ref_vote;
        end
      end
    end
    for (int i = 7; i > 0; i--) begin
      wish_hist_valid[i] = wish_hist_valid[i-1];
      wish_hist[i] = wish_hist[i-1];
    end
    wish_hist_valid[0] = ref_wish_valid;
    wish_hist[0] = ref_wish;
  end

  // design's own proposals against the reference
  bit check_predictor = 1'b0;
  width_e last_target = WIDTH_IDLE;
  int unsigned proposals = 0;
  int unsigned late = 0;

  function automatic bit ref_wanted(width_e target);
    for (int i = 0; i < 8; i++) if (wish_hist_valid[i] && wish_hist[i] == target) return 1'b1;
    return 1'b0;
  endfunction

  always @(negedge clk) begin
    if (rst_n[0] && check_predictor) begin
      width_e target;
      target = width_e'(pm_tx[0].target);
      if (width != WIDTH_IDLE && last_target == width && target != width && link_up[0]) begin
        proposals++;
        checks++;
        if (!ref_wanted(target)) fail($sformatf("own proposal %s not chosen by the reference",
                                                width_name(target)));
        else $display("[%0d] proposal %s from %s", cycle, width_name(target), width_name(width));
      end
      // a steady wish must be followed
      if (width != WIDTH_IDLE && target == width && lanes_up[0] && link_up[0] && !req[0] &&
          wish_hist_valid[7] && wish_hist[7] != width && wish_hist_valid[0] &&
          wish_hist[0] == wish_hist[7] && !u_dut.release_r) begin
        late++;
        if (late > 8) begin
          fail($sformatf("reference wants %s at %s, no proposal", width_name(wish_hist[0]),
                         width_name(width)));
          late = 0;
        end
      end else late = 0;
      last_target = target;
    end else begin
      last_target = WIDTH_IDLE;
    end
  end

  // the lanes each side claims agree with the pcs
  always @(negedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (rst_n[s] && lanes_up[s]) begin
        width_e side_width;
        side_width = (s == 0) ? width : u_peer.cur;
        if (!u_pcs.trained || u_pcs.lpi[s] || u_pcs.training[s] ||
            width_of(u_pcs.lanes) != side_width) begin
          fail($sformatf("side %0d lanes up at %s, pcs lanes %b lpi %0d training %0d", s,
                         width_name(side_width), u_pcs.lanes, u_pcs.lpi[s], u_pcs.training[s]));
        end
      end
    end
    if (rst_n[0] && (width != WIDTH_IDLE) && !req[0] && !u_dut.release_r && u_pcs.trained &&
        width_of(u_pcs.lanes) != width && !u_pcs.training[0]) begin
      fail($sformatf("width %s, pcs lanes %b", width_name(width), u_pcs.lanes));
    end
  end

  // the design's own rules seen from outside
  always @(negedge clk) begin
    if (rst_n[0]) begin
      if (pay_hold[0] && lanes_up[0]) fail("lanes up while payload is held");
      // an advertised target without a request does not survive the link
      if (!link_up[0] && !req[0] && !ack[0] && width != WIDTH_IDLE && !u_dut.release_r &&
          width_e'(pm_tx[0].target) != width) begin
        fail($sformatf("target %0d kept at %s with the link down", pm_tx[0].target,
                       width_name(width)));
      end
    end
  end

  // idle entry and wake checks on the design
  bit req_q = 1'b0;
  int unsigned wake_wait = 0;
  int unsigned idle_entries = 0;
  int unsigned wakes = 0;
  always @(negedge clk) begin
    if (rst_n[0]) begin
      if (req[0] && !req_q && mask[0] == 4'b0000) begin
        idle_entries++;
        checks++;
        if (width != WIDTH_X1) fail("idle requested away from x1");
        if (!cfg.idle_enable) fail("idle requested while disabled");
        if (!u_link_a.tx_quiet || u_link_a.pending != 0) fail("idle requested with traffic");
        if (!link_up[0]) fail("idle requested with the link down");
        if (ref_silent < cfg.idle_windows) fail($sformatf(
            "idle requested after %0d silent windows", ref_silent));
        $display("[%0d] side 0 requests idle", cycle);
      end
      if (req[0] && !req_q && mask[0] == 4'b0001 && u_pcs.lpi[0]) begin
        wakes++;
        $display("[%0d] side 0 leaves idle", cycle);
      end
      // something to send while idle must wake the side at once
      if (u_pcs.lpi[0] && !req[0] && !ack[0] && (u_link_a.pending != 0 || !tx_quiet[0])) begin
        wake_wait++;
        if (wake_wait > 4) begin
          fail("idle side did not wake for traffic");
          wake_wait = 0;
        end
      end else wake_wait = 0;
    end
    req_q <= req[0];
  end

  // state trace
  bit trace = 1'b0;
  string trace_last = "";
  always @(negedge clk) begin
    if (trace) begin
      string now;
      now = $sformatf("tx %0d%0d %0d%0d A rst %0d up %0d w %s tgt %0d req %0d/%b ack %0d hold %0d q %0d lu %0d | B rst %0d up %0d w %s tgt %0d req %0d/%b ack %0d hold %0d q %0d lu %0d | pcs %b lpi %0d%0d tr %0d%0d",
                      tx_valid[0], tx_ready[0], tx_valid[1], tx_ready[1], rst_n[0], link_up[0], width_name(width), pm_tx[0].target, req[0], mask[0],
                      ack[0], pay_hold[0], pm_tx[0].quiesced, lanes_up[0], rst_n[1], link_up[1],
                      width_name(u_peer.cur), pm_tx[1].target, req[1], mask[1], ack[1],
                      pay_hold[1], pm_tx[1].quiesced, lanes_up[1], u_pcs.lanes, u_pcs.lpi[0],
                      u_pcs.lpi[1], u_pcs.training[0], u_pcs.training[1]);
      if (now != trace_last) $display("[%0d] %s", cycle, now);
      trace_last = now;
    end
  end

  // helpers
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  function automatic bit at_rest(width_e want);
    return link_up[0] && link_up[1] && lanes_up[0] && lanes_up[1] && width == want &&
        u_peer.cur == want && !req[0] && !req[1] && !ack[0] && !ack[1] &&
        width_e'(pm_tx[0].target) == want && u_peer.target == want;
  endfunction

  // wait until both sides rest at a width, and return the time taken
  task automatic settle(width_e want, int unsigned limit, output int unsigned took);
    longint unsigned start;
    start = cycle;
    while (!at_rest(want)) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("not at rest at %s within %0d cycles (design %s req %0d, peer %s req %0d)",
                       width_name(want), limit, width_name(width), req[0],
                       width_name(u_peer.cur), req[1]));
        took = limit;
        return;
      end
    end
    took = cycle - start;
    checks++;
  endtask

  task automatic settle_any(int unsigned limit);
    longint unsigned start;
    start = cycle;
    while (width == WIDTH_IDLE || !at_rest(width)) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("no common width within %0d cycles (design %s req %0d, peer %s req %0d)",
                       limit, width_name(width), req[0], width_name(u_peer.cur), req[1]));
        return;
      end
    end
    checks++;
  endtask

  int unsigned change_max = 0;

  task automatic timed(string what, int unsigned took, int unsigned limit);
    $display("[%0d] %s took %0d cycles", cycle, what, took);
    if (limit != 0 && took > change_max) change_max = took;
    if (limit != 0 && took > limit) fail($sformatf("%s took %0d cycles, limit %0d", what, took,
                                                   limit));
  endtask

  task automatic set_force(width_e want);
    cfg.force_enable = (want != WIDTH_IDLE);
    cfg.force_width  = want;
  endtask

  task automatic force_to(width_e want, int unsigned limit);
    int unsigned took;
    set_force(want);
    settle(want, limit + 500, took);
    timed($sformatf("forced change to %s", width_name(want)), took, limit);
  endtask

  task automatic peer_to(width_e want, int unsigned limit);
    int unsigned took;
    u_peer.command = want;
    settle(want, limit + 500, took);
    timed($sformatf("peer change to %s", width_name(want)), took, limit);
  endtask

  task automatic bring_up();
    int unsigned took;
    enable[0] = 1'b1;
    enable[1] = 1'b1;
    settle(WIDTH_X4, 6000, took);
    timed("bring-up", took, 0);
  endtask

  task automatic load(int unsigned ppm_a, int unsigned ppm_b);
    u_link_a.load_ppm = ppm_a;
    u_link_b.load_ppm = ppm_b;
  endtask

  task automatic drain(int unsigned limit);
    longint unsigned start;
    load(0, 0);
    start = cycle;
    while (u_link_a.pending != 0 || u_link_b.pending != 0 || !tx_quiet[0] || !tx_quiet[1]) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        $display("ups %0d %0d downs %0d %0d next %0d %0d acked %0d %0d expected %0d %0d", u_link_a.ups,
                 u_link_b.ups, u_link_a.downs, u_link_b.downs, u_link_a.next_seq, u_link_b.next_seq,
                 u_link_a.acked, u_link_b.acked, u_link_a.expected, u_link_b.expected);
        fail($sformatf("traffic did not drain: pending %0d %0d, unacked %0d %0d, owed %0d%0d %0d%0d, fields %h/%h %h/%h",
                       u_link_a.pending, u_link_b.pending, u_link_a.unacked(), u_link_b.unacked(),
                       u_link_a.ack_owed, u_link_a.answer_owed, u_link_b.ack_owed,
                       u_link_b.answer_owed, u_link_a.pm_sent_fields, pm_tx[0],
                       u_link_b.pm_sent_fields, pm_tx[1]));
        return;
      end
    end
    checks++;
  endtask

  // tests
  task automatic test_bringup();
    bring_up();
    wait_cycles(3000);
    if (!at_rest(WIDTH_X4)) fail("link did not stay at x4");
    if (u_pcs.changes != 1) fail($sformatf("%0d lane changes", u_pcs.changes));
  endtask

  task automatic test_late_peer();
    int unsigned took;
    enable[0] = 1'b1;
    wait_cycles(5000);
    if (link_up[0]) fail("link up without the peer");
    enable[1] = 1'b1;
    settle(WIDTH_X4, 6000, took);
    load(20000, 20000);
    wait_cycles(2000);
    drain(5000);
  endtask

  task automatic test_peer_change();
    bring_up();
    load(30000, 30000);
    peer_to(WIDTH_X1, CHANGE_LIMIT);
    peer_to(WIDTH_X2, CHANGE_LIMIT);
    peer_to(WIDTH_X4, CHANGE_LIMIT);
    peer_to(WIDTH_X1, CHANGE_LIMIT);
    drain(10000);
  endtask

  task automatic test_force(int unsigned ppm);
    bring_up();
    load(ppm, ppm);
    wait_cycles(500);
    force_to(WIDTH_X1, CHANGE_LIMIT);
    force_to(WIDTH_X4, CHANGE_LIMIT);
    force_to(WIDTH_X2, CHANGE_LIMIT);
    force_to(WIDTH_X1, CHANGE_LIMIT);
    force_to(WIDTH_X2, CHANGE_LIMIT);
    force_to(WIDTH_X4, CHANGE_LIMIT);
    drain(20000);
    if (ppm != 0 && (u_link_a.payload_sent == 0 || u_link_b.payload_sent == 0)) fail("no payload moved");
  endtask

  // both sides start a change within one channel delay of each other
  task automatic collide(width_e mine, width_e theirs, int skew);
    int unsigned took;
    int unsigned first_new;
    width_e wider;
    wider = (mine > theirs) ? mine : theirs;
    first_new = u_pcs.taken.size();
    if (skew > 0) begin
      set_force(mine);
      wait_cycles(skew);
      u_peer.command = theirs;
    end else begin
      u_peer.command = theirs;
      wait_cycles(-skew);
      set_force(mine);
    end
    // the wider target is trained first, then the design asks again for its own
    settle(mine, 8000, took);
    timed($sformatf("collision %s against %s, skew %0d", width_name(mine), width_name(theirs),
                    skew), took, 0);
    checks++;
    if (u_pcs.taken.size() <= first_new || u_pcs.taken[first_new] != mask_of(wider)) begin
      fail($sformatf("collision of %s and %s did not train %s first", width_name(mine),
                     width_name(theirs), width_name(wider)));
    end
    set_force(WIDTH_IDLE);
  endtask

  task automatic test_collision();
    bring_up();
    load(20000, 20000);
    collide(WIDTH_X2, WIDTH_X1, 0);
    collide(WIDTH_X4, WIDTH_X1, chan_delay * 3 / 10);
    collide(WIDTH_X1, WIDTH_X2, -(chan_delay * 3 / 10));
    collide(WIDTH_X2, WIDTH_X4, chan_delay * 7 / 10);
    collide(WIDTH_X1, WIDTH_X4, -(chan_delay * 7 / 10));
    for (int round = 0; round < 12; round++) begin
      width_e a;
      width_e b;
      width_e now;
      now = width;
      do a = width_e'($urandom_range(3, 1)); while (a == now);
      do b = width_e'($urandom_range(3, 1)); while (b == now || b == a);
      // skews inside the channel delay, so that both advertise before they hear each other
      collide(a, b, int'($urandom_range(chan_delay * 7 / 5)) - int'(chan_delay * 7 / 10));
    end
    drain(20000);
  endtask

  // the agreement is sent before the lane request, so a PCS that stops a side's beats at its
  // request still hears both sides
  task automatic test_force_stop();
    u_pcs.stop_on_request = 1'b1;
    test_force(100_000);
    set_force(WIDTH_IDLE);
    peer_to(WIDTH_X1, CHANGE_LIMIT);
    peer_to(WIDTH_X2, CHANGE_LIMIT);
  endtask

  // a side that wakes with its own wider choice and the peer's narrower target pending
  // advertises its own
  task automatic test_wake_collision();
    int unsigned took;
    int unsigned first_new;
    cfg.window = 256;
    cfg.idle_windows = 2;
    cfg.idle_enable = 1'b1;
    bring_up();
    force_to(WIDTH_X1, CHANGE_LIMIT);
    wait_until_idle(5000);
    first_new = u_pcs.taken.size();
    u_peer.command = WIDTH_X2;
    wait_cycles(chan_delay + 20);
    set_force(WIDTH_X4);
    settle(WIDTH_X4, 8000, took);
    timed("wake into a collision", took, 0);
    checks++;
    if (u_pcs.taken.size() <= first_new || u_pcs.taken[first_new] != 4'b1111)
      fail("the wider choice was not trained first");
  endtask

  // DR8: the flit that carries the agreement is lost on a quiet link
  task automatic test_lost_agree();
    int unsigned took;
    bring_up();
    wait_cycles(500);
    drop_agree[0] = 2;
    u_peer.command = WIDTH_X1;
    settle(WIDTH_X1, 6000, took);
    timed("peer change with the agreement lost", took, 0);
    if (drop_agree[0] != 0 || dropped != 2) fail("agreement flits were not dropped");
    drop_agree[1] = 2;
    set_force(WIDTH_X4);
    settle(WIDTH_X4, 6000, took);
    timed("own change with the agreement lost", took, 0);
    if (drop_agree[1] != 0 || dropped != 4) fail("agreement flits were not dropped");
    drop_advert[0] = 1;
    set_force(WIDTH_X2);
    settle(WIDTH_X2, 6000, took);
    timed("own change with the advertisement lost", took, 0);
    if (drop_advert[0] != 0 || dropped != 5) fail("advertisement flit was not dropped");
  endtask

  task automatic test_predict_quiet();
    int unsigned took;
    check_predictor = 1'b1;
    cfg.window = 256;
    cfg.lower = 32;
    cfg.upper = 96;
    cfg.dwell = 300;
    bring_up();
    cfg.predict_enable = 1'b1;
    load(2000, 2000);
    settle(WIDTH_X1, 20000, took);
    timed("predicted change to x1 at low load", took, 0);
    wait_cycles(6000);
    if (!at_rest(WIDTH_X1)) fail("left x1 at low load");
    if (proposals != 1) fail($sformatf("%0d proposals", proposals));
    drain(5000);
  endtask

  task automatic test_predict_load();
    int unsigned took;
    check_predictor = 1'b1;
    cfg.window = 256;
    cfg.lower = 16;
    cfg.upper = 48;
    cfg.dwell = 200;
    bring_up();
    force_to(WIDTH_X1, CHANGE_LIMIT);
    set_force(WIDTH_IDLE);
    cfg.predict_enable = 1'b1;
    load(60000, 10000);
    settle(WIDTH_X2, 20000, took);
    timed("predicted change to x2", took, 0);
    load(400000, 400000);
    settle(WIDTH_X4, 20000, took);
    timed("predicted change to x4", took, 0);
    load(0, 0);
    settle(WIDTH_X1, 40000, took);
    timed("predicted change to x1 without traffic", took, 0);
    if (proposals < 3) fail($sformatf("%0d proposals", proposals));
  endtask

  task automatic test_predict_backlog();
    int unsigned took;
    check_predictor = 1'b1;
    cfg.window = 512;
    cfg.dwell = 60000;
    cfg.backlog = 40;
    bring_up();
    force_to(WIDTH_X1, CHANGE_LIMIT);
    set_force(WIDTH_IDLE);
    cfg.predict_enable = 1'b1;
    wait_cycles(3000);
    // short runs do not count
    for (int i = 0; i < 20; i++) begin
      backlog = 8'd3;
      wait_cycles(30);
      backlog = 8'd1;
      wait_cycles(20);
    end
    if (width != WIDTH_X1 || width_e'(pm_tx[0].target) != WIDTH_X1) fail("short backlog runs moved the width");
    backlog = 8'd5;
    settle(WIDTH_X4, 3000, took);
    timed("backlog change to x4", took, CHANGE_LIMIT);
    backlog = 8'd0;
    // the forced x1, then the backlog
    if (proposals != 2) fail($sformatf("%0d proposals", proposals));
    // transactions held back while the lanes change are no backlog
    set_force(WIDTH_X1);
    while (!pay_hold[0]) @(negedge clk);
    backlog = 8'd5;
    settle(WIDTH_X1, 3000, took);
    backlog = 8'd0;
    set_force(WIDTH_IDLE);
    wait_cycles(3000);
    checks++;
    if (width != WIDTH_X1 || proposals != 3) fail($sformatf(
        "%0d proposals, width %s after a backlog held by a lane change", proposals,
        width_name(width)));
  endtask

  task automatic test_predict_dwell();
    int unsigned took;
    longint unsigned start;
    check_predictor = 1'b1;
    cfg.window = 128;
    cfg.lower = 16;
    cfg.upper = 40;
    cfg.dwell = 9000;
    bring_up();
    cfg.predict_enable = 1'b1;
    start = cycle;
    settle(WIDTH_X1, 20000, took);
    checks++;
    if (took < 8500) fail($sformatf("change after %0d cycles, dwell %0d", took, cfg.dwell));
    timed("change to x1 after the dwell", took, 0);
    // a forced width does not wait
    set_force(WIDTH_X4);
    settle(WIDTH_X4, 3000, took);
    timed("forced change inside the dwell", took, CHANGE_LIMIT);
  endtask

  task automatic test_idle();
    int unsigned took;
    int unsigned quiet_entries;
    int unsigned quiet_wakes;
    cfg.window = 256;
    cfg.idle_windows = 3;
    cfg.idle_enable = 1'b1;
    bring_up();
    force_to(WIDTH_X1, CHANGE_LIMIT);
    wait_until_idle(5000);
    quiet_entries = idle_entries;
    quiet_wakes = wakes;
    wait_cycles(1000);
    if (!u_pcs.lpi[0]) fail("left idle without a reason");
    if (wakes != quiet_wakes || idle_entries != quiet_entries) fail("woke while nothing happened");
    // traffic wakes the side, which sends after its own acknowledge
    u_link_a.add(3);
    settle(WIDTH_X1, 3000, took);
    timed("wake for traffic", took, 0);
    drain(3000);
    wait_until_idle(5000);
    // a flit from the peer wakes it too
    u_link_b.add(1);
    wait_cycles(20);
    settle(WIDTH_X1, 3000, took);
    timed("wake for a received flit", took, 0);
    drain(3000);
    wait_until_idle(5000);
    // no idle while disabled
    cfg.idle_enable = 1'b0;
    settle(WIDTH_X1, 3000, took);
    wait_cycles(5000);
    if (u_pcs.lpi[0]) fail("idle while disabled");
    cfg.idle_enable = 1'b1;
    wait_until_idle(5000);
    if (idle_entries < 4 || wakes < 3) fail($sformatf("%0d idle entries, %0d wakes",
                                                      idle_entries, wakes));
  endtask

  task automatic wait_until_idle(int unsigned limit);
    longint unsigned start;
    start = cycle;
    while (!(u_pcs.lpi[0] && !req[0] && !ack[0])) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail("side 0 did not enter idle");
        return;
      end
    end
    checks++;
    $display("[%0d] side 0 idle", cycle);
  endtask

  // DR12: both sides idle, one wakes alone
  task automatic test_idle_both();
    int unsigned took;
    cfg.window = 256;
    cfg.idle_windows = 2;
    cfg.idle_enable = 1'b1;
    u_peer.idle_allowed = 1'b1;
    bring_up();
    force_to(WIDTH_X1, CHANGE_LIMIT);
    wait_until_idle(5000);
    while (!u_pcs.lpi[1]) @(negedge clk);
    wait_cycles(500);
    u_link_a.add(1);
    while (!(req[0] && mask[0] == 4'b0001)) @(negedge clk);
    while (!ack[0]) begin
      @(negedge clk);
      if (req[1]) fail("the waking side waited for the peer");
    end
    // the peer wakes for the flit and acknowledges it
    drain(5000);
    checks++;
    if (u_link_b.payload_received == 0) fail("flit not received");
    // the peer starts a change while the design is idle
    wait_until_idle(5000);
    while (!u_pcs.lpi[1]) @(negedge clk);
    set_force(WIDTH_IDLE);
    u_peer.idle_allowed = 1'b0;
    u_peer.command = WIDTH_X4;
    settle(WIDTH_X4, 5000, took);
    timed("peer change to x4 from both idle", took, 0);
  endtask

  // reset of one side in the middle of a lane change
  task automatic reset_side(int s, int unsigned length);
    $display("[%0d] reset side %0d", cycle, s);
    rst_n[s] <= 1'b0;
    wait_cycles(length);
    rst_n[s] <= 1'b1;
  endtask

  task automatic reset_during(int s, width_e to, int unsigned phase, int unsigned extra);
    int unsigned took;
    width_e from;
    from = width;
    set_force(to);
    case (phase)
      0: while (width_e'(pm_tx[0].target) == from) @(negedge clk);
      1: while (!(req[0] || req[1])) @(negedge clk);
      2: while (!(req[0] && req[1])) @(negedge clk);
      3: while (!(u_pcs.training[0])) @(negedge clk);
      default: while (!(ack[0] || ack[1])) @(negedge clk);
    endcase
    wait_cycles(extra);
    reset_side(s, 3);
    if (s == 0) begin
      // the reset side asks for the mask the peer's init flits carry
      while (!req[0]) @(negedge clk);
      checks++;
      if (!(mask[0] == u_pcs.lanes || (req[1] && mask[0] == mask[1]))) begin
        fail($sformatf("side 0 requested %b after reset, lanes %b, peer %0d/%b", mask[0],
                       u_pcs.lanes, req[1], mask[1]));
      end
    end
    settle(to, 20000, took);
    timed($sformatf("change %s to %s with side %0d reset at phase %0d", width_name(from),
                    width_name(to), s, phase), took, 0);
  endtask

  task automatic test_reset_change();
    bring_up();
    load(20000, 20000);
    for (int round = 0; round < 10; round++) begin
      width_e to;
      do to = width_e'($urandom_range(3, 1)); while (to == width);
      reset_during(round % 2, to, round % 5, $urandom_range(40));
    end
    drain(20000);
  endtask

  // a transmit half that wakes slowly after reset looks untrained, so x4 is requested
  task automatic test_reset_slow_wake();
    int unsigned took;
    bring_up();
    load(20000, 20000);
    force_to(WIDTH_X1, CHANGE_LIMIT);
    set_force(WIDTH_IDLE);
    u_pcs.reset_wake = 1500;
    reset_side(0, 3);
    while (!req[0]) @(negedge clk);
    checks++;
    if (mask[0] != 4'b1111) fail($sformatf("side 0 requested %b after a slow wake", mask[0]));
    settle(WIDTH_X4, 10000, took);
    timed("slow wake after reset at x1", took, 0);
    u_pcs.reset_wake = 0;
    reset_side(1, 3);
    settle(WIDTH_X4, 10000, took);
    timed("peer reset at x4", took, 0);
    drain(10000);
  endtask

  task automatic test_reset_random();
    bring_up();
    load(20000, 20000);
    for (int round = 0; round < 30; round++) begin
      width_e to;
      int unsigned took;
      do to = width_e'($urandom_range(3, 1)); while (to == width);
      if ($urandom_range(1)) set_force(to);
      else u_peer.command = to;
      wait_cycles($urandom_range(1800));
      reset_side($urandom_range(1), $urandom_range(4, 1));
      if ($urandom_range(3) == 0) begin
        wait_cycles($urandom_range(600));
        reset_side($urandom_range(1), 1);
      end
      // the width after the reset is either end of the change, and both agree
      u_peer.command = WIDTH_IDLE;
      set_force(WIDTH_IDLE);
      settle_any(30000);
      set_force(width);
    end
    drain(20000);
  endtask

  task automatic test_random();
    cfg.window = 256;
    cfg.lower = 24;
    cfg.upper = 80;
    cfg.dwell = 800;
    cfg.idle_windows = 2;
    bring_up();
    drop_ppm = 100_000;
    for (int round = 0; round < 40; round++) begin
      int unsigned action;
      action = $urandom_range(9);
      case (action)
        0, 1: set_force(width_e'($urandom_range(3, 1)));
        2: set_force(WIDTH_IDLE);
        3: u_peer.command = width_e'($urandom_range(3, 1));
        4: cfg.predict_enable = !cfg.predict_enable;
        5: cfg.idle_enable = !cfg.idle_enable;
        6: u_peer.idle_allowed = !u_peer.idle_allowed;
        7: load($urandom_range(100_000), $urandom_range(100_000));
        8: load(0, 0);
        default: backlog = 8'($urandom_range(4));
      endcase
      wait_cycles($urandom_range(3000, 200));
    end
    backlog = '0;
    drop_ppm = 0;
    set_force(WIDTH_X2);
    u_peer.idle_allowed = 1'b0;
    drain(40000);
    begin
      int unsigned took;
      settle(WIDTH_X2, 20000, took);
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "bringup";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("chan_delay=%d", chan_delay));
    void'($urandom(seed));
    // the quiet time after a reset outlasts a round trip, as the link rules require
    u_link_a.quiet_time = 2 * chan_delay + 200;
    u_link_b.quiet_time = 2 * chan_delay + 200;
    cfg = '0;
    cfg.window = 1024;
    cfg.lower = 224;
    cfg.upper = 448;
    cfg.backlog = 128;
    cfg.dwell = 2048;
    cfg.idle_windows = 4;
    if ($test$plusargs("early")) u_peer.request_early = 1'b1;
    if ($test$plusargs("trace")) begin
      trace = 1'b1;
      u_link_a.trace = 1'b1;
      u_link_b.trace = 1'b1;
    end
    repeat (3) @(negedge clk);
    rst_n[0] = 1'b1;
    rst_n[1] = 1'b1;
    case (test_name)
      "bringup": test_bringup();
      "late_peer": test_late_peer();
      "peer_change": test_peer_change();
      "force_quiet": test_force(0);
      "force_full", "force_full_early": test_force(1_000_000);
      "collision": test_collision();
      "force_stop": test_force_stop();
      "wake_collision": test_wake_collision();
      "lost_agree": test_lost_agree();
      "predict_quiet": test_predict_quiet();
      "predict_load": test_predict_load();
      "predict_backlog": test_predict_backlog();
      "predict_dwell": test_predict_dwell();
      "idle": test_idle();
      "idle_both": test_idle_both();
      "reset_change", "reset_change_early": test_reset_change();
      "reset_random": test_reset_random();
      "reset_slow_wake": test_reset_slow_wake();
      "random", "random_seed2": test_random();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    wait_cycles(10);
    if (change_max != 0) $display("FIGURE width_change_max_cycles %0d (limit %0d)", change_max, CHANGE_LIMIT);
    $display("FIGURE pcs_cycles x4 %0d x2 %0d x1 %0d, lane changes %0d, joint trainings %0d",
             u_pcs.lane_cycles[4], u_pcs.lane_cycles[2], u_pcs.lane_cycles[1], u_pcs.changes,
             u_pcs.joint_starts);
    $display("flits: side 0 payload %0d control %0d init %0d, side 1 payload %0d control %0d init %0d, dropped %0d",
             u_link_a.payload_sent, u_link_a.control_sent, u_link_a.init_sent,
             u_link_b.payload_sent, u_link_b.control_sent, u_link_b.init_sent, dropped);
    if (checks == 0) $fatal(1, "%s checked nothing", test_name);
    if (errors != 0) $fatal(1, "%s: %0d errors", test_name, errors);
    $display("%0d checks, %0d cycles", checks, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
