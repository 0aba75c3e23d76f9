module acg_rob_tags
  import acg_pkg::*;
  import acg_rob_pkg::*;
#(
    parameter  int unsigned TAGS    = NUM_TAGS,
    parameter  int unsigned ID_W    = AXI_ID_MAX_W,
    localparam int unsigned INDEX_W = $clog2(TAGS),
    localparam int unsigned PROBES  = 2
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_link_reset,
    input  logic       [   STAMP_W-1:0]              i_tag_timeout,
    input  logic                                     i_fence,
    input  logic                                     i_alloc_valid,
    input  logic       [   INDEX_W-1:0]              i_alloc_tag,
    input  logic       [     GEN_W-1:0]              i_alloc_gen,
    input  logic       [      ID_W-1:0]              i_alloc_id,
    input  logic       [    NODE_W-1:0]              i_alloc_dst,
    input  logic                                     i_alloc_on_r,
    input  logic                                     i_alloc_on_b,
    input  logic                                     i_alloc_done,
    input  logic                                     i_claim_valid,
    input  logic       [   INDEX_W-1:0]              i_claim_tag,
    input  logic       [     GEN_W-1:0]              i_claim_gen,
    input  logic       [     GEN_W-1:0]              i_claim_tag_gen,
    input  logic                                     i_claim_complete,
    input  logic       [AXI_RESP_W-1:0]              i_claim_resp,
    output logic                                     o_claim_accept,
    output logic                                     o_claim_late,
    input  logic                                     i_data_end_valid,
    input  logic       [   INDEX_W-1:0]              i_data_end_tag,
    output logic                                     o_fail_valid,
    output logic       [   INDEX_W-1:0]              o_fail_tag,
    output logic       [      ID_W-1:0]              o_fail_id,
    output logic       [    NODE_W-1:0]              o_fail_dst,
    output logic       [     GEN_W-1:0]              o_fail_gen,
    output logic                                     o_fail_on_r,
    output logic                                     o_fail_on_b,
    output logic                                     o_timeout,
    output logic                                     o_reclaim_valid,
    output tag_entry_t                               o_reclaim,
    input  logic       [    PROBES-1:0][INDEX_W-1:0] i_probe_tag,
    output logic       [    PROBES-1:0]              o_probe_sendable,
    input  logic       [   INDEX_W-1:0]              i_r_tag,
    output logic       [AXI_RESP_W-1:0]              o_r_lookup_resp,
    output logic                                     o_r_lookup_done,
    input  logic                                     i_r_release_valid,
    input  logic       [     GEN_W-1:0]              i_r_release_tag_gen,
    output logic                                     o_r_release_free,
    output logic       [     GEN_W-1:0]              o_r_release_gen,
    input  logic       [   INDEX_W-1:0]              i_b_tag,
    output logic       [AXI_RESP_W-1:0]              o_b_lookup_resp,
    input  logic                                     i_b_release_valid,
    input  logic       [     GEN_W-1:0]              i_b_release_tag_gen,
    output logic                                     o_b_release_free,
    output logic       [     GEN_W-1:0]              o_b_release_gen
);

  // the id that a failed tag reports is kept with its stamp
  typedef struct packed {
    logic [GEN_W-1:0]   gen;
    logic [NODE_W-1:0]  dst;
    logic [ID_W-1:0]    id;
    logic [STAMP_W-1:0] stamp;
  } scan_entry_t;

  tag_state_e state_r[TAGS];
  logic [TAGS-1:0] bump_r;
  logic [TAGS-1:0][AXI_RESP_W-1:0] resp_r;
  logic [TAGS-1:0] r_pending_r;
  logic [TAGS-1:0] b_pending_r;
  logic [TAGS-1:0] sweep_r;

  logic [TICK_W-1:0] tick_r;
  logic [STAMP_W-1:0] now_r;
  logic [INDEX_W-1:0] scan_ptr_r;
  logic scan_valid_r;
  logic [INDEX_W-1:0] scan_tag_r;
  logic scan_stale_r;
  scan_entry_t scan_rdata;
  scan_entry_t alloc_entry;
  logic stamp_write_r;
  logic [INDEX_W-1:0] stamp_tag_r;
  scan_entry_t stamp_entry_r;
  logic [STAMP_W-1:0] scan_age;
  logic check_valid_r;
  logic [INDEX_W-1:0] check_tag_r;
  logic [ID_W-1:0] check_id_r;
  logic [NODE_W-1:0] check_dst_r;
  logic [GEN_W-1:0] check_gen_r;
  logic check_over_r;
  logic check_stale_r;
  tag_state_e check_state;
  logic check_swept;
  logic scan_active;
  logic scan_expired;
  logic scan_doomed;
  logic scan_settle;
  logic scan_reclaim;
  logic scan_write;
  tag_state_e scan_state;
  logic [TAGS-1:0] claim_match;
  logic [TAGS-1:0] claim_update;
  logic fail_valid;
  logic reclaim_valid_r;
  tag_entry_t reclaim_r;
  logic claim_hit;
  logic claim_late;
  logic [TAGS-1:0] claimable;
  logic [TAGS-1:0] late_open;
  logic [TAGS-1:0] late_expired;
  logic [TAGS-1:0] sendable;
  logic [TAGS-1:0] done;
  logic [TAGS-1:0] owed;
  logic [TAGS-1:0] r_free_alone;
  logic [TAGS-1:0] b_free_alone;
  logic [TAGS-1:0][AXI_RESP_W-1:0] lookup_resp;
  logic same_tag_claim;
  logic r_owed;
  logic [TAGS-1:0] r_release_closes;
  logic r_release_free;
  logic [TAGS-1:0] b_release_closes;
  logic b_release_free;
  logic r_bump;
  logic b_bump;
  logic b_release_same_tag;
  logic r_release_same_tag;

  // per-tag terms
  // port-indexed reads select these bits rather than the state, to keep the state decode off
  // the paths from tag ports to outputs
  always_comb begin
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      claimable[tag]    = (state_r[tag] == TAG_WAITING) && !sweep_r[tag];
      late_open[tag]    = state_r[tag][STATE_OWED] && !sweep_r[tag];
      late_expired[tag] = (state_r[tag] == TAG_EXPIRED) && !sweep_r[tag];
      sendable[tag]     = state_r[tag][STATE_SEND];
      done[tag]         = state_r[tag][STATE_SEND] && state_r[tag][STATE_DONE];
      owed[tag]         = state_r[tag][STATE_SEND] && state_r[tag][STATE_OWED] && !sweep_r[tag];
      r_free_alone[tag] = !b_pending_r[tag] && !owed[tag];
      b_free_alone[tag] = !r_pending_r[tag] && !owed[tag];
      lookup_resp[tag]  = bump_r[tag] ? RESP_SLVERR : resp_r[tag];
    end
  end

  // claim resolution
  // a waiting tag takes its response, and a timed-out one drops its late response. the
  // generation compared is the one given at allocation, because a tag times out at most once
  // in each use
  assign claim_hit      = i_claim_valid && (i_claim_tag_gen == i_claim_gen);
  assign o_claim_accept = claim_hit && claimable[i_claim_tag];
  assign claim_late     = claim_hit && late_open[i_claim_tag];
  assign o_claim_late   = claim_late;

  // the claim's writes decode the tag themselves rather than use the accept and late outputs,
  // which then drive only their ports
  always_comb begin
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      claim_match[tag]  = claim_hit && (i_claim_tag == INDEX_W'(tag));
      claim_update[tag] = claim_match[tag] && (claimable[tag] || late_expired[tag]);
    end
  end

  // timeout scanner: read stamp, compare age, then check state
  // the scanner also settles a swept tag, failing it after a link reset or freeing it from
  // quarantine
  assign scan_active = !i_fence && ((i_tag_timeout != '0) || (sweep_r != '0));
  assign scan_age = now_r - scan_rdata.stamp;
  assign check_state = state_r[check_tag_r];
  assign check_swept = check_valid_r && sweep_r[check_tag_r] && !check_stale_r && !i_fence &&
      !i_link_reset;
  assign scan_expired = check_over_r && !check_stale_r && !sweep_r[check_tag_r] &&
      (check_state == TAG_WAITING);
  assign scan_doomed = check_swept &&
      ((check_state == TAG_WAITING) || (check_state == TAG_FILLING));
  assign scan_settle = check_swept && (check_state == TAG_EXPIRED);
  assign scan_reclaim = check_swept && (check_state == TAG_QUARANTINE);

  // an arriving response beats a timeout on the same tag
  // the race reads the check tag's state, which is the claimed tag's state when the tags match,
  // to keep the claim's tag mux off the failure path. a swept tag takes no response, so only an
  // expiry can lose the race
  assign same_tag_claim = claim_hit && (i_claim_tag == check_tag_r);
  assign fail_valid = check_valid_r && !i_link_reset &&
      ((scan_expired && !same_tag_claim) || scan_doomed);
  assign o_fail_valid = fail_valid;
  assign o_fail_tag = check_tag_r;
  assign o_fail_id = check_id_r;
  assign o_fail_dst = check_dst_r;
  assign o_fail_gen = check_gen_r;
  assign o_fail_on_r = r_pending_r[check_tag_r];
  assign o_fail_on_b = b_pending_r[check_tag_r];
  assign o_timeout = fail_valid && !scan_doomed;

  // a stamp read in the cycle its tag was allocated is stale
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r        <= '0;
      now_r         <= '0;
      scan_ptr_r    <= '0;
      scan_valid_r  <= 1'b0;
      scan_stale_r  <= 1'b0;
      check_valid_r <= 1'b0;
      check_stale_r <= 1'b0;
    end else begin
      tick_r <= tick_r + 1'b1;
      if (tick_r == '1) now_r <= now_r + 1'b1;
      if (scan_active) scan_ptr_r <= scan_ptr_r + 1'b1;
      scan_valid_r <= scan_active;
      scan_stale_r  <= (i_alloc_valid && (i_alloc_tag == scan_ptr_r)) ||
          (stamp_write_r && (stamp_tag_r == scan_ptr_r));
      check_valid_r <= scan_valid_r;
      check_stale_r <= scan_stale_r || (i_alloc_valid && (i_alloc_tag == scan_tag_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (scan_valid_r) begin
      check_tag_r  <= scan_tag_r;
      check_id_r   <= scan_rdata.id;
      check_dst_r  <= scan_rdata.dst;
      check_gen_r  <= scan_rdata.gen;
      check_over_r <= (i_tag_timeout != '0) && (scan_age > i_tag_timeout);
    end
  end

  always_ff @(posedge i_clk) begin
    if (scan_active) scan_tag_r <= scan_ptr_r;
  end

  assign alloc_entry = '{gen: i_alloc_gen, dst: i_alloc_dst, id: i_alloc_id, stamp: now_r};

  // the stamp is written a cycle after allocation to keep load off the allocation bus, and a
  // read in that cycle is stale as well
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stamp_write_r <= 1'b0;
    else stamp_write_r <= i_alloc_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      stamp_tag_r   <= i_alloc_tag;
      stamp_entry_r <= alloc_entry;
    end
  end

  acg_ram_1r1w #(
      .DEPTH(TAGS),
      .WIDTH($bits(scan_entry_t))
  ) u_stamp (
      .i_clk  (i_clk),
      .i_ren  (scan_active),
      .i_raddr(scan_ptr_r),
      .o_rdata(scan_rdata),
      .i_wen  (stamp_write_r),
      .i_waddr(stamp_tag_r),
      .i_wdata(stamp_entry_r)
  );

  // a tag freed from quarantine goes to the free list ahead of the drains' returns
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reclaim_valid_r <= 1'b0;
    else reclaim_valid_r <= scan_reclaim;
  end

  always_ff @(posedge i_clk) begin
    if (scan_reclaim) reclaim_r <= '{gen: check_gen_r + 1'b1, tag: TAG_W'(check_tag_r)};
  end

  assign o_reclaim_valid = reclaim_valid_r;
  assign o_reclaim       = reclaim_r;

  // sendable probes see the updates of their own cycle
  always_comb begin
    for (int unsigned probe = 0; probe < PROBES; probe++) begin
      o_probe_sendable[probe] = sendable[i_probe_tag[probe]] ||
          (claim_hit && (i_claim_tag == i_probe_tag[probe]) && claimable[i_probe_tag[probe]]) ||
          (fail_valid && (check_tag_r == i_probe_tag[probe])) ||
          (i_alloc_valid && i_alloc_done && (i_alloc_tag == i_probe_tag[probe]));
    end
  end

  // drain lookups and release
  // a failed tag answers slverr, and a tag freed after a timeout goes back with its next
  // generation. a tag that still owes its late response is quarantined instead of freed
  // the lookup and the release of a drain name the same tag
  assign b_release_same_tag = i_b_release_valid && (i_b_tag == i_r_tag);
  assign r_release_same_tag = i_r_release_valid && (i_r_tag == i_b_tag);

  // r drain
  assign r_bump             = bump_r[i_r_tag];
  assign o_r_lookup_resp    = lookup_resp[i_r_tag];
  assign o_r_lookup_done    = done[i_r_tag];
  assign r_owed             = owed[i_r_tag];
  assign r_release_free     = r_free_alone[i_r_tag] || (b_release_same_tag && !r_owed);
  assign o_r_release_free   = r_release_free;
  assign o_r_release_gen    = r_bump ? i_r_release_tag_gen + GEN_W'(1) : i_r_release_tag_gen;

  // b drain
  assign b_bump             = bump_r[i_b_tag];
  assign o_b_lookup_resp    = lookup_resp[i_b_tag];
  assign b_release_free     = b_free_alone[i_b_tag] && !r_release_same_tag;
  assign o_b_release_free   = b_release_free;
  assign o_b_release_gen    = b_bump ? i_b_release_tag_gen + GEN_W'(1) : i_b_release_tag_gen;

  // the last release of a tag ends its use, decoded per tag like the claim's writes
  always_comb begin
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      r_release_closes[tag] = i_r_release_valid && (i_r_tag == INDEX_W'(tag)) &&
          (!b_pending_r[tag] || b_release_same_tag);
      b_release_closes[tag] = i_b_release_valid && (i_b_tag == INDEX_W'(tag)) &&
          !r_pending_r[tag] && !r_release_same_tag;
    end
  end

  // scanner writes
  always_comb begin
    scan_write = fail_valid || scan_settle || scan_reclaim;
    scan_state = TAG_DONE;
    if (scan_reclaim) scan_state = TAG_FREE;
    else if (fail_valid && !scan_doomed) scan_state = TAG_EXPIRED;
  end

  // control state
  // where two writes reach one tag in a cycle, the later one below wins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned tag = 0; tag < TAGS; tag++) state_r[tag] <= TAG_FREE;
      r_pending_r <= '0;
      b_pending_r <= '0;
      sweep_r     <= '0;
    end else begin
      if (i_link_reset) begin
        for (int unsigned tag = 0; tag < TAGS; tag++) begin
          sweep_r[tag] <= (state_r[tag] == TAG_WAITING) || (state_r[tag] == TAG_FILLING) ||
              (state_r[tag] == TAG_EXPIRED) || (state_r[tag] == TAG_QUARANTINE);
        end
      end
      if (check_swept) sweep_r[check_tag_r] <= 1'b0;
      if (scan_write) state_r[check_tag_r] <= scan_state;
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        if (claim_update[tag]) begin
          state_r[tag] <= (claimable[tag] && !i_claim_complete) ? TAG_FILLING : TAG_DONE;
        end
        if (claim_match[tag] && late_open[tag]) sweep_r[tag] <= 1'b1;
      end
      if (i_data_end_valid) state_r[i_data_end_tag] <= TAG_DONE;
      if (i_r_release_valid) r_pending_r[i_r_tag] <= 1'b0;
      if (i_b_release_valid) b_pending_r[i_b_tag] <= 1'b0;
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        if (r_release_closes[tag] || b_release_closes[tag]) begin
          state_r[tag] <= owed[tag] ? TAG_QUARANTINE : TAG_FREE;
        end
      end
      if (i_alloc_valid) begin
        state_r[i_alloc_tag]     <= i_alloc_done ? TAG_DONE : TAG_WAITING;
        r_pending_r[i_alloc_tag] <= i_alloc_on_r;
        b_pending_r[i_alloc_tag] <= i_alloc_on_b;
        sweep_r[i_alloc_tag]     <= i_link_reset && !i_alloc_done;
      end
    end
  end

  // a failed tag is marked until its next allocation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bump_r <= '0;
    end else begin
      if (fail_valid) bump_r[check_tag_r] <= 1'b1;
      if (i_alloc_valid) bump_r[i_alloc_tag] <= 1'b0;
    end
  end

  // per-tag fields, written before they are read
  // the response status is written by the response alone, and a tag done at allocation takes
  // its status from the drains' piece fields
  always_ff @(posedge i_clk) begin
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      if (claim_match[tag] && claimable[tag]) resp_r[tag] <= i_claim_resp;
    end
  end

`ifndef SYNTHESIS
  a_one_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_claim_accept |-> state_r[i_claim_tag] == TAG_WAITING);
  a_fail_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fail_valid |-> (state_r[check_tag_r] == TAG_WAITING) || (state_r[check_tag_r] == TAG_FILLING));
  a_data_end_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_data_end_valid |-> state_r[i_data_end_tag] == TAG_FILLING);
  a_data_end_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_data_end_valid |-> !(fail_valid && (check_tag_r == i_data_end_tag)));
  a_r_release_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_release_valid |-> r_pending_r[i_r_tag] &&
      ((state_r[i_r_tag] == TAG_DONE) || (state_r[i_r_tag] == TAG_EXPIRED)));
  a_b_release_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_release_valid |-> b_pending_r[i_b_tag] &&
      ((state_r[i_b_tag] == TAG_DONE) || (state_r[i_b_tag] == TAG_FILLING) ||
       (state_r[i_b_tag] == TAG_EXPIRED)));
  a_quarantine_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scan_reclaim |-> !r_pending_r[check_tag_r] && !b_pending_r[check_tag_r]);
  a_quarantine_bumped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scan_reclaim |-> bump_r[check_tag_r]);
  a_fail_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fail_valid |-> !bump_r[check_tag_r]);
  a_claim_unfailed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_claim_accept |-> !bump_r[i_claim_tag]);
  a_late_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claim_late |-> bump_r[i_claim_tag]);
  a_late_keeps_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      claim_late |-> !(i_alloc_valid && (i_alloc_tag == i_claim_tag)));
  a_scan_runs_while_swept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sweep_r != '0) && !i_fence |-> scan_active);
`endif

  // shadow state for simulation and the proof
  // synthesis reads the file with SYNTHESIS defined and FORMAL undefined, and sees none of it
`ifndef SYNTHESIS
  `define ACG_SHADOW
`elsif FORMAL
  `define ACG_SHADOW
`endif

`ifdef ACG_SHADOW
  // one use of each tag, from allocation to its return to the free list
  logic [TAGS-1:0] held_r;
  logic [TAGS-1:0][GEN_W-1:0] alloc_gen_r;
  logic [TAGS-1:0] r_listed_r;
  logic [TAGS-1:0] b_listed_r;
  logic [TAGS-1:0] alloc_done_r;
  logic [TAGS-1:0] answered_r;
  logic [TAGS-1:0] failed_r;
  logic [TAGS-1:0] open_r;
  logic [TAGS-1:0] aborted_r;
  logic [TAGS-1:0] owed_r;
  logic [TAGS-1:0] quarantined_r;
  logic [INDEX_W-1:0] reclaim_tag;
  tag_state_e alloc_state;
  logic r_release_joint;
  logic r_last;
  logic b_last;

  assign reclaim_tag     = INDEX_W'(reclaim_r.tag);
  assign alloc_state     = state_r[i_alloc_tag];
  assign r_release_joint = i_r_release_valid && i_b_release_valid && (i_r_tag == i_b_tag);
  assign r_last          = !b_listed_r[i_r_tag] || r_release_joint;
  assign b_last          = !r_listed_r[i_b_tag] || r_release_joint;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r        <= '0;
      r_listed_r    <= '0;
      b_listed_r    <= '0;
      alloc_done_r  <= '0;
      answered_r    <= '0;
      failed_r      <= '0;
      open_r        <= '0;
      aborted_r     <= '0;
      owed_r        <= '0;
      quarantined_r <= '0;
    end else begin
      if (o_claim_accept) begin
        answered_r[i_claim_tag] <= 1'b1;
        if (!i_claim_complete) open_r[i_claim_tag] <= 1'b1;
      end
      if (i_data_end_valid) open_r[i_data_end_tag] <= 1'b0;
      if (i_link_reset) begin
        aborted_r <= aborted_r | open_r;
        if (o_claim_accept && !i_claim_complete) aborted_r[i_claim_tag] <= 1'b1;
      end
      if (fail_valid) begin
        failed_r[check_tag_r] <= 1'b1;
        if (o_timeout) owed_r[check_tag_r] <= 1'b1;
      end
      if (i_claim_valid && (i_claim_gen == i_claim_tag_gen)) owed_r[i_claim_tag] <= 1'b0;
      if (i_link_reset) owed_r <= '0;
      if (i_r_release_valid) begin
        r_listed_r[i_r_tag] <= 1'b0;
        if (r_last && owed_r[i_r_tag]) quarantined_r[i_r_tag] <= 1'b1;
        if (r_release_free) held_r[i_r_tag] <= 1'b0;
      end
      if (i_b_release_valid) begin
        b_listed_r[i_b_tag] <= 1'b0;
        if (b_last && owed_r[i_b_tag]) quarantined_r[i_b_tag] <= 1'b1;
        if (b_release_free) held_r[i_b_tag] <= 1'b0;
      end
      if (reclaim_valid_r) begin
        held_r[reclaim_tag]        <= 1'b0;
        quarantined_r[reclaim_tag] <= 1'b0;
      end
      if (i_alloc_valid) begin
        held_r[i_alloc_tag]       <= 1'b1;
        r_listed_r[i_alloc_tag]   <= i_alloc_on_r;
        b_listed_r[i_alloc_tag]   <= i_alloc_on_b;
        alloc_done_r[i_alloc_tag] <= i_alloc_done;
        answered_r[i_alloc_tag]   <= 1'b0;
        failed_r[i_alloc_tag]     <= 1'b0;
        open_r[i_alloc_tag]       <= 1'b0;
        aborted_r[i_alloc_tag]    <= 1'b0;
        owed_r[i_alloc_tag]       <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) alloc_gen_r[i_alloc_tag] <= i_alloc_gen;
  end
`endif
  `undef ACG_SHADOW

`ifndef SYNTHESIS
  // inputs, assumed by the proof
  a_alloc_returned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> !held_r[i_alloc_tag] && (i_alloc_on_r || i_alloc_on_b));
  a_claim_generation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_claim_valid && held_r[i_claim_tag] |-> i_claim_tag_gen == alloc_gen_r[i_claim_tag]);

  // one winner on the update port
  a_one_update_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_claim_accept && fail_valid && (i_claim_tag == check_tag_r)));
  a_one_claim_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_claim_accept && claim_late));

  // one completion per use
  // a failure may follow a response only when a link reset cut off its data
  a_response_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_claim_accept |-> held_r[i_claim_tag] && !alloc_done_r[i_claim_tag] &&
      !answered_r[i_claim_tag] && !failed_r[i_claim_tag]);
  a_failure_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fail_valid |-> held_r[check_tag_r] && !alloc_done_r[check_tag_r] &&
      !failed_r[check_tag_r] && (!answered_r[check_tag_r] || aborted_r[check_tag_r]));
  a_late_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claim_late |-> owed_r[i_claim_tag]);

  // return to the free list
  // a tag goes back once, when both drains have released it and its late response is no longer
  // owed, and never while the free list could offer it
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> alloc_state == TAG_FREE);
  a_r_release_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_release_valid |-> r_release_free == (r_last && !owed_r[i_r_tag]));
  a_b_release_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_release_valid |-> b_release_free ==
      (!r_listed_r[i_b_tag] && !r_release_joint && !owed_r[i_b_tag]));
  a_r_return_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_release_valid && r_release_free |-> held_r[i_r_tag] && !quarantined_r[i_r_tag] &&
      (alloc_done_r[i_r_tag] || answered_r[i_r_tag] || failed_r[i_r_tag]));
  a_b_return_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_release_valid && b_release_free |-> held_r[i_b_tag] && !quarantined_r[i_b_tag] &&
      (alloc_done_r[i_b_tag] || answered_r[i_b_tag] || failed_r[i_b_tag]));
  a_reclaim_quarantined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reclaim_valid_r |-> held_r[reclaim_tag] && quarantined_r[reclaim_tag] &&
      !owed_r[reclaim_tag] && !r_listed_r[reclaim_tag] && !b_listed_r[reclaim_tag] &&
      failed_r[reclaim_tag]);
`endif

`ifdef FORMAL
  f_one_update_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_claim_accept && fail_valid && (i_claim_tag == check_tag_r)));
  f_one_claim_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_claim_accept && claim_late));
  f_response_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_claim_accept || (held_r[i_claim_tag] && !alloc_done_r[i_claim_tag] &&
      !answered_r[i_claim_tag] && !failed_r[i_claim_tag]));
  f_failure_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !fail_valid || (held_r[check_tag_r] && !alloc_done_r[check_tag_r] &&
      !failed_r[check_tag_r] && (!answered_r[check_tag_r] || aborted_r[check_tag_r])));
  f_late_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !claim_late || owed_r[i_claim_tag]);
  f_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_alloc_valid || (alloc_state == TAG_FREE));
  f_r_release_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_r_release_valid || (r_release_free == (r_last && !owed_r[i_r_tag])));
  f_b_release_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_b_release_valid || (b_release_free ==
      (!r_listed_r[i_b_tag] && !r_release_joint && !owed_r[i_b_tag])));
  f_r_return_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_r_release_valid && r_release_free) || (held_r[i_r_tag] && !quarantined_r[i_r_tag] &&
      (alloc_done_r[i_r_tag] || answered_r[i_r_tag] || failed_r[i_r_tag])));
  f_b_return_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_b_release_valid && b_release_free) || (held_r[i_b_tag] && !quarantined_r[i_b_tag] &&
      (alloc_done_r[i_b_tag] || answered_r[i_b_tag] || failed_r[i_b_tag])));
  f_reclaim_quarantined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !reclaim_valid_r || (held_r[reclaim_tag] && quarantined_r[reclaim_tag] &&
      !owed_r[reclaim_tag] && !r_listed_r[reclaim_tag] && !b_listed_r[reclaim_tag] &&
      failed_r[reclaim_tag]));
`endif

endmodule
