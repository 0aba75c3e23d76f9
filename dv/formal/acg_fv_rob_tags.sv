module acg_fv_rob_tags
  import acg_pkg::*;
  import acg_rob_pkg::*;
#(
    parameter  int unsigned TAGS    = 4,
    parameter  int unsigned ID_W    = 1,
    localparam int unsigned INDEX_W = $clog2(TAGS),
    localparam int unsigned PROBES  = 2
) (
    input logic                               i_clk,
    input logic                               rst_n,
    input logic                               link_reset,
    input logic [   STAMP_W-1:0]              tag_timeout,
    input logic                               fence,
    input logic                               alloc_valid,
    input logic [   INDEX_W-1:0]              alloc_tag,
    input logic [     GEN_W-1:0]              alloc_gen,
    input logic [      ID_W-1:0]              alloc_id,
    input logic [    NODE_W-1:0]              alloc_dst,
    input logic                               alloc_on_r,
    input logic                               alloc_on_b,
    input logic                               alloc_done,
    input logic                               claim_valid,
    input logic [   INDEX_W-1:0]              claim_tag,
    input logic [     GEN_W-1:0]              claim_gen,
    input logic [     GEN_W-1:0]              claim_tag_gen,
    input logic                               claim_complete,
    input logic                               claim_data,
    input logic [AXI_RESP_W-1:0]              claim_resp,
    input logic                               data_end_valid,
    input logic [   INDEX_W-1:0]              data_end_tag,
    input logic [    PROBES-1:0][INDEX_W-1:0] probe_tag,
    input logic [   INDEX_W-1:0]              r_tag,
    input logic                               r_release_valid,
    input logic [     GEN_W-1:0]              r_release_tag_gen,
    input logic [   INDEX_W-1:0]              b_tag,
    input logic                               b_release_valid,
    input logic [     GEN_W-1:0]              b_release_tag_gen
);

  logic                        claim_accept;
  logic                        claim_late;
  logic                        fail_valid;
  logic       [   INDEX_W-1:0] fail_tag;
  logic       [      ID_W-1:0] fail_id;
  logic       [    NODE_W-1:0] fail_dst;
  logic       [     GEN_W-1:0] fail_gen;
  logic                        fail_on_r;
  logic                        fail_on_b;
  logic                        timeout;
  logic                        reclaim_valid;
  tag_entry_t                  reclaim;
  logic       [    PROBES-1:0] probe_sendable;
  logic       [AXI_RESP_W-1:0] r_lookup_resp;
  logic                        r_lookup_done;
  logic                        r_release_free;
  logic                        r_release_data;
  logic       [     GEN_W-1:0] r_release_gen;
  logic       [AXI_RESP_W-1:0] b_lookup_resp;
  logic                        b_release_free;
  logic       [     GEN_W-1:0] b_release_gen;

  acg_rob_tags #(
      .TAGS(TAGS),
      .ID_W(ID_W)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_link_reset       (link_reset),
      .i_tag_timeout      (tag_timeout),
      .i_fence            (fence),
      .i_alloc_valid      (alloc_valid),
      .i_alloc_tag        (alloc_tag),
      .i_alloc_gen        (alloc_gen),
      .i_alloc_id         (alloc_id),
      .i_alloc_dst        (alloc_dst),
      .i_alloc_on_r       (alloc_on_r),
      .i_alloc_on_b       (alloc_on_b),
      .i_alloc_done       (alloc_done),
      .i_claim_valid      (claim_valid),
      .i_claim_tag        (claim_tag),
      .i_claim_gen        (claim_gen),
      .i_claim_tag_gen    (claim_tag_gen),
      .i_claim_complete   (claim_complete),
      .i_claim_data       (claim_data),
      .i_claim_resp       (claim_resp),
      .o_claim_accept     (claim_accept),
      .o_claim_late       (claim_late),
      .i_data_end_valid   (data_end_valid),
      .i_data_end_tag     (data_end_tag),
      .o_fail_valid       (fail_valid),
      .o_fail_tag         (fail_tag),
      .o_fail_id          (fail_id),
      .o_fail_dst         (fail_dst),
      .o_fail_gen         (fail_gen),
      .o_fail_on_r        (fail_on_r),
      .o_fail_on_b        (fail_on_b),
      .o_timeout          (timeout),
      .o_reclaim_valid    (reclaim_valid),
      .o_reclaim          (reclaim),
      .i_probe_tag        (probe_tag),
      .o_probe_sendable   (probe_sendable),
      .i_r_tag            (r_tag),
      .o_r_lookup_resp    (r_lookup_resp),
      .o_r_lookup_done    (r_lookup_done),
      .i_r_release_valid  (r_release_valid),
      .i_r_release_tag_gen(r_release_tag_gen),
      .o_r_release_free   (r_release_free),
      .o_r_release_data   (r_release_data),
      .o_r_release_gen    (r_release_gen),
      .i_b_tag            (b_tag),
      .o_b_lookup_resp    (b_lookup_resp),
      .i_b_release_valid  (b_release_valid),
      .i_b_release_tag_gen(b_release_tag_gen),
      .o_b_release_free   (b_release_free),
      .o_b_release_gen    (b_release_gen)
  );

  // one use of each tag, from allocation to its return to the free list
  logic                          first_r = 1'b1;
  logic [   TAGS-1:0]            owned_r;
  logic [   TAGS-1:0][GEN_W-1:0] gen_r;
  logic [   TAGS-1:0]            r_listed_r;
  logic [   TAGS-1:0]            b_listed_r;
  logic [   TAGS-1:0]            done_r;
  logic [   TAGS-1:0]            answered_r;
  logic [   TAGS-1:0]            failed_r;
  logic [   TAGS-1:0]            open_r;
  logic [   TAGS-1:0]            aborted_r;
  logic [   TAGS-1:0]            owed_r;
  logic [   TAGS-1:0]            quarantined_r;
  logic [INDEX_W-1:0]            reclaim_tag;
  logic                          joint;
  logic                          r_last;
  logic                          r_free;
  logic                          b_free;

  assign reclaim_tag = INDEX_W'(reclaim.tag);
  assign joint       = r_release_valid && b_release_valid && (r_tag == b_tag);
  assign r_last      = !b_listed_r[r_tag] || joint;
  assign r_free      = r_release_valid && r_release_free;
  assign b_free      = b_release_valid && b_release_free;

  // environment
  // the free list offers only returned tags, and the piece store gives the allocation's
  // generation. data end and drain releases follow the tag state as the intake and drains do
  always_comb begin
    if (first_r) assume (!rst_n);
    if (alloc_valid) assume (!owned_r[alloc_tag] && (alloc_on_r || alloc_on_b));
    if (claim_valid && owned_r[claim_tag]) assume (claim_tag_gen == gen_r[claim_tag]);
    if (data_end_valid) begin
      assume (u_dut.state_r[data_end_tag] == TAG_FILLING);
      assume (!(fail_valid && (fail_tag == data_end_tag)));
    end
    if (r_release_valid) begin
      assume (u_dut.r_pending_r[r_tag]);
      assume ((u_dut.state_r[r_tag] == TAG_DONE) || (u_dut.state_r[r_tag] == TAG_EXPIRED));
    end
    if (b_release_valid) begin
      assume (u_dut.b_pending_r[b_tag]);
      assume ((u_dut.state_r[b_tag] == TAG_DONE) || (u_dut.state_r[b_tag] == TAG_FILLING) ||
              (u_dut.state_r[b_tag] == TAG_EXPIRED));
    end
  end

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!rst_n) begin
      owned_r       <= '0;
      r_listed_r    <= '0;
      b_listed_r    <= '0;
      done_r        <= '0;
      answered_r    <= '0;
      failed_r      <= '0;
      open_r        <= '0;
      aborted_r     <= '0;
      owed_r        <= '0;
      quarantined_r <= '0;
    end else begin
      if (claim_accept) begin
        answered_r[claim_tag] <= 1'b1;
        if (!claim_complete) open_r[claim_tag] <= 1'b1;
      end
      if (data_end_valid) open_r[data_end_tag] <= 1'b0;
      if (link_reset) begin
        aborted_r <= aborted_r | open_r;
        if (claim_accept && !claim_complete) aborted_r[claim_tag] <= 1'b1;
      end
      if (fail_valid) begin
        failed_r[fail_tag] <= 1'b1;
        if (timeout) owed_r[fail_tag] <= 1'b1;
      end
      if (claim_valid && (claim_gen == claim_tag_gen)) owed_r[claim_tag] <= 1'b0;
      if (link_reset) owed_r <= '0;
      if (r_release_valid) begin
        r_listed_r[r_tag] <= 1'b0;
        if (r_last && owed_r[r_tag]) quarantined_r[r_tag] <= 1'b1;
        if (r_release_free) owned_r[r_tag] <= 1'b0;
      end
      if (b_release_valid) begin
        b_listed_r[b_tag] <= 1'b0;
        if ((!r_listed_r[b_tag] || joint) && owed_r[b_tag]) quarantined_r[b_tag] <= 1'b1;
        if (b_release_free) owned_r[b_tag] <= 1'b0;
      end
      if (reclaim_valid) begin
        owned_r[reclaim_tag]       <= 1'b0;
        quarantined_r[reclaim_tag] <= 1'b0;
      end
      if (alloc_valid) begin
        owned_r[alloc_tag]    <= 1'b1;
        gen_r[alloc_tag]      <= alloc_gen;
        r_listed_r[alloc_tag] <= alloc_on_r;
        b_listed_r[alloc_tag] <= alloc_on_b;
        done_r[alloc_tag]     <= alloc_done;
        answered_r[alloc_tag] <= 1'b0;
        failed_r[alloc_tag]   <= 1'b0;
        open_r[alloc_tag]     <= 1'b0;
        aborted_r[alloc_tag]  <= 1'b0;
        owed_r[alloc_tag]     <= 1'b0;
      end
    end
  end

  // one winner on the update port
  always_comb begin
    if (!first_r && rst_n) begin
      assert (!(claim_accept && fail_valid && (claim_tag == fail_tag)));
      assert (!(claim_accept && claim_late));
    end
  end

  // one completion per use
  // a failure may follow a response only when a link reset cut off its data
  always_comb begin
    if (!first_r && rst_n) begin
      if (claim_accept) begin
        assert (owned_r[claim_tag] && !done_r[claim_tag] && !answered_r[claim_tag] &&
                !failed_r[claim_tag]);
      end
      if (fail_valid) begin
        assert (owned_r[fail_tag] && !done_r[fail_tag] && !failed_r[fail_tag] &&
                (!answered_r[fail_tag] || aborted_r[fail_tag]));
      end
      if (claim_late) assert (owed_r[claim_tag]);
    end
  end

  // return to the free list
  // a tag goes back once, when both drains have released it and its late response is no
  // longer owed, and never while the free list could offer it
  always_comb begin
    if (!first_r && rst_n) begin
      if (alloc_valid) assert (u_dut.state_r[alloc_tag] == TAG_FREE);
      if (r_release_valid) assert (r_release_free == (r_last && !owed_r[r_tag]));
      if (b_release_valid) begin
        assert (b_release_free == (!r_listed_r[b_tag] && !joint && !owed_r[b_tag]));
      end
      if (r_free) begin
        assert (owned_r[r_tag] && !quarantined_r[r_tag] &&
                (done_r[r_tag] || answered_r[r_tag] || failed_r[r_tag]));
      end
      if (b_free) begin
        assert (owned_r[b_tag] && !quarantined_r[b_tag] &&
                (done_r[b_tag] || answered_r[b_tag] || failed_r[b_tag]));
      end
      if (reclaim_valid) begin
        assert (owned_r[reclaim_tag] && quarantined_r[reclaim_tag] && !owed_r[reclaim_tag] &&
                !r_listed_r[reclaim_tag] && !b_listed_r[reclaim_tag] && failed_r[reclaim_tag]);
      end
    end
  end

endmodule
