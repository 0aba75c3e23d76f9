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
      .o_r_release_gen    (r_release_gen),
      .i_b_tag            (b_tag),
      .o_b_lookup_resp    (b_lookup_resp),
      .i_b_release_valid  (b_release_valid),
      .i_b_release_tag_gen(b_release_tag_gen),
      .o_b_release_free   (b_release_free),
      .o_b_release_gen    (b_release_gen)
  );

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  // environment
  // the free list offers only returned tags, and the piece store gives the allocation's
  // generation. data end and drain releases follow the tag state as the intake and drains do
  always_comb begin
    if (first_r) assume (!rst_n);
    if (alloc_valid) assume (!u_dut.held_r[alloc_tag] && (alloc_on_r || alloc_on_b));
    if (claim_valid && u_dut.held_r[claim_tag]) begin
      assume (claim_tag_gen == u_dut.alloc_gen_r[claim_tag]);
    end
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

endmodule
