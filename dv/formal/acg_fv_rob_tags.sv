module acg_fv_rob_tags
  import acg_pkg::*;
  import acg_rob_pkg::*;
(
    input logic                           i_clk,
    input logic                           rst_n,
    input logic [            STAMP_W-1:0] tag_timeout,
    input logic                           fence,
    input logic                           alloc_valid,
    input logic [              TAG_W-1:0] alloc_tag,
    input logic [              GEN_W-1:0] alloc_gen,
    input logic                           alloc_on_r,
    input logic                           alloc_on_b,
    input logic                           claim_valid,
    input logic [              TAG_W-1:0] claim_tag,
    input logic [              GEN_W-1:0] claim_gen,
    input logic                           claim_complete,
    input logic                           claim_data,
    input logic                           data_end_valid,
    input logic [              TAG_W-1:0] data_end_tag,
    input logic                           r_release_valid,
    input logic [              TAG_W-1:0] r_release_tag,
    input logic                           b_release_valid,
    input logic [              TAG_W-1:0] b_release_tag,
    input logic                           track
);

  logic             claim_accept;
  logic             fail_valid;
  logic [TAG_W-1:0] fail_tag;

  acg_rob_tags u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_link_reset     (1'b0),
      .i_tag_timeout    (tag_timeout),
      .i_fence          (fence),
      .i_alloc_valid    (alloc_valid),
      .i_alloc_tag      (alloc_tag),
      .i_alloc_gen      (alloc_gen),
      .i_alloc_id       ('0),
      .i_alloc_dst      ('0),
      .i_alloc_on_r     (alloc_on_r),
      .i_alloc_on_b     (alloc_on_b),
      .i_alloc_done     (1'b0),
      .i_alloc_resp     ('0),
      .i_claim_valid    (claim_valid),
      .i_claim_tag      (claim_tag),
      .i_claim_gen      (claim_gen),
      .i_claim_complete (claim_complete),
      .i_claim_data     (claim_data),
      .i_claim_resp     ('0),
      .o_claim_accept   (claim_accept),
      .o_claim_late     (),
      .o_claim_on_r     (),
      .o_claim_on_b     (),
      .i_data_end_valid (data_end_valid),
      .i_data_end_tag   (data_end_tag),
      .o_fail_valid     (fail_valid),
      .o_fail_tag       (fail_tag),
      .o_fail_id        (),
      .o_fail_dst       (),
      .o_fail_gen       (),
      .o_fail_on_r      (),
      .o_fail_on_b      (),
      .o_timeout        (),
      .o_reclaim_valid  (),
      .o_reclaim        (),
      .i_probe_tag      ('0),
      .o_probe_sendable (),
      .i_r_lookup_tag   ('0),
      .o_r_lookup_resp  (),
      .o_r_lookup_done  (),
      .i_r_release_valid(r_release_valid),
      .i_r_release_tag  (r_release_tag),
      .o_r_release_free (),
      .o_r_release_data (),
      .o_r_release_gen  (),
      .i_b_lookup_tag   ('0),
      .o_b_lookup_resp  (),
      .i_b_release_valid(b_release_valid),
      .i_b_release_tag  (b_release_tag),
      .o_b_release_free (),
      .o_b_release_gen  ()
  );

  // one tag followed from allocation to its completion
  logic             first_r = 1'b1;
  logic             live_r;
  logic             done_r;
  logic [TAG_W-1:0] tag_r;
  logic             claim_hit;
  logic             fail_hit;

  assign claim_hit = claim_accept && (claim_tag == tag_r);
  assign fail_hit  = fail_valid && (fail_tag == tag_r);

  // the followed tag is allocated only when free and released only after it completed
  always_comb begin
    if (first_r) assume (!rst_n);
    if (alloc_valid && live_r) assume (alloc_tag != tag_r);
    if (r_release_valid && live_r) assume (done_r || (r_release_tag != tag_r));
    if (b_release_valid && live_r) assume (done_r || (b_release_tag != tag_r));
    if (alloc_valid) assume (alloc_on_r || alloc_on_b);
  end

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!rst_n) begin
      live_r <= 1'b0;
      done_r <= 1'b0;
    end else if (!live_r) begin
      if (track && alloc_valid) begin
        live_r <= 1'b1;
        done_r <= 1'b0;
        tag_r  <= alloc_tag;
      end
    end else if (claim_hit || fail_hit) begin
      done_r <= 1'b1;
    end
  end

  // a response and a timeout never both complete the tag, and it completes at most once
  always_comb begin
    if (!first_r && rst_n && live_r) begin
      assert (!(claim_hit && fail_hit));
      if (claim_hit || fail_hit) assert (!done_r);
    end
  end

endmodule
