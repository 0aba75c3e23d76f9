module acg_rob_tags
  import acg_pkg::*;
  import acg_rob_pkg::*;
#(
    localparam int unsigned ID_W   = AXI_ID_MAX_W,
    localparam int unsigned PROBES = 2
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_link_reset,
    input  logic [   STAMP_W-1:0]            i_tag_timeout,
    input  logic                             i_fence,
    input  logic                             i_alloc_valid,
    input  logic [     TAG_W-1:0]            i_alloc_tag,
    input  logic [     GEN_W-1:0]            i_alloc_gen,
    input  logic [      ID_W-1:0]            i_alloc_id,
    input  logic                             i_alloc_on_r,
    input  logic                             i_alloc_on_b,
    input  logic                             i_alloc_last_piece,
    input  logic                             i_alloc_done,
    input  logic [AXI_RESP_W-1:0]            i_alloc_resp,
    input  logic                             i_claim_valid,
    input  logic [     TAG_W-1:0]            i_claim_tag,
    input  logic [     GEN_W-1:0]            i_claim_gen,
    input  logic                             i_claim_complete,
    input  logic                             i_claim_data,
    input  logic [AXI_RESP_W-1:0]            i_claim_resp,
    output logic                             o_claim_accept,
    output logic                             o_claim_on_r,
    output logic                             o_claim_on_b,
    input  logic                             i_data_end_valid,
    input  logic [     TAG_W-1:0]            i_data_end_tag,
    output logic                             o_fail_valid,
    output logic [     TAG_W-1:0]            o_fail_tag,
    output logic [      ID_W-1:0]            o_fail_id,
    output logic                             o_fail_on_r,
    output logic                             o_fail_on_b,
    output logic                             o_timeout,
    input  logic [    PROBES-1:0][TAG_W-1:0] i_probe_tag,
    output logic [    PROBES-1:0]            o_probe_sendable,
    input  logic [     TAG_W-1:0]            i_r_lookup_tag,
    output logic [AXI_RESP_W-1:0]            o_r_lookup_resp,
    output logic                             o_r_lookup_done,
    input  logic                             i_r_release_valid,
    input  logic [     TAG_W-1:0]            i_r_release_tag,
    output logic                             o_r_release_free,
    output logic                             o_r_release_data,
    output logic [     GEN_W-1:0]            o_r_release_gen,
    input  logic [     TAG_W-1:0]            i_b_lookup_tag,
    output logic [AXI_RESP_W-1:0]            o_b_lookup_resp,
    output logic                             o_b_lookup_last_piece,
    output logic [      ID_W-1:0]            o_b_lookup_id,
    input  logic                             i_b_release_valid,
    input  logic [     TAG_W-1:0]            i_b_release_tag,
    output logic                             o_b_release_free,
    output logic [     GEN_W-1:0]            o_b_release_gen
);

  tag_state_e state_r[NUM_TAGS];
  logic [NUM_TAGS-1:0][GEN_W-1:0] gen_r;
  logic [NUM_TAGS-1:0][AXI_RESP_W-1:0] resp_r;
  logic [NUM_TAGS-1:0][ID_W-1:0] id_r;
  logic [NUM_TAGS-1:0] r_pending_r;
  logic [NUM_TAGS-1:0] b_pending_r;
  logic [NUM_TAGS-1:0] has_data_r;
  logic [NUM_TAGS-1:0] last_piece_r;
  logic [NUM_TAGS-1:0] doomed_r;

  logic [TICK_W-1:0] tick_r;
  logic [STAMP_W-1:0] now_r;
  logic [TAG_W-1:0] scan_ptr_r;
  logic scan_valid_r;
  logic [TAG_W-1:0] scan_tag_r;
  logic scan_stale_r;
  logic [STAMP_W-1:0] scan_stamp;
  logic [STAMP_W-1:0] scan_age;
  logic check_valid_r;
  logic [TAG_W-1:0] check_tag_r;
  logic check_over_r;
  logic check_stale_r;
  logic scan_active;
  logic scan_expired;
  logic scan_doomed;
  logic fail_valid;
  logic r_release_free;
  logic b_release_free;
  logic [PROBES-1:0][TAG_W-1:0] probe_tag_r;

  // claim resolution
  assign o_claim_accept = i_claim_valid && (state_r[i_claim_tag] == TAG_WAITING) &&
      (gen_r[i_claim_tag] == i_claim_gen) && !doomed_r[i_claim_tag];
  assign o_claim_on_r = r_pending_r[i_claim_tag];
  assign o_claim_on_b = b_pending_r[i_claim_tag];

  // timeout and link-reset scanner: read stamp, compare age, then check state
  assign scan_active = !i_fence && ((i_tag_timeout != '0) || (doomed_r != '0));
  assign scan_age = now_r - scan_stamp;
  assign scan_expired = check_over_r && !check_stale_r && !doomed_r[check_tag_r] &&
      (state_r[check_tag_r] == TAG_WAITING);
  assign scan_doomed = doomed_r[check_tag_r] && !i_fence &&
      ((state_r[check_tag_r] == TAG_WAITING) || (state_r[check_tag_r] == TAG_FILLING));

  // an arriving response beats a timeout on the same tag
  assign fail_valid = check_valid_r && !i_link_reset && (scan_expired || scan_doomed) &&
      !(o_claim_accept && (i_claim_tag == check_tag_r));
  assign o_fail_valid = fail_valid;
  assign o_fail_tag = check_tag_r;
  assign o_fail_id = id_r[check_tag_r];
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
      scan_valid_r  <= scan_active;
      scan_stale_r  <= i_alloc_valid && (i_alloc_tag == scan_ptr_r);
      check_valid_r <= scan_valid_r;
      check_stale_r <= scan_stale_r || (i_alloc_valid && (i_alloc_tag == scan_tag_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (scan_valid_r) begin
      check_tag_r  <= scan_tag_r;
      check_over_r <= (i_tag_timeout != '0) && (scan_age > i_tag_timeout);
    end
  end

  always_ff @(posedge i_clk) begin
    if (scan_active) scan_tag_r <= scan_ptr_r;
  end

  acg_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(STAMP_W)
  ) u_stamp (
      .i_clk  (i_clk),
      .i_ren  (scan_active),
      .i_raddr(scan_ptr_r),
      .o_rdata(scan_stamp),
      .i_wen  (i_alloc_valid),
      .i_waddr(i_alloc_tag),
      .i_wdata(now_r)
  );

  // sendable probes answer a cycle later and see that cycle's updates
  always_ff @(posedge i_clk) begin
    probe_tag_r <= i_probe_tag;
  end

  always_comb begin
    for (int unsigned probe = 0; probe < PROBES; probe++) begin
      o_probe_sendable[probe] = (state_r[probe_tag_r[probe]] == TAG_FILLING) ||
          (state_r[probe_tag_r[probe]] == TAG_DONE) ||
          (o_claim_accept && (i_claim_tag == probe_tag_r[probe])) ||
          (fail_valid && (check_tag_r == probe_tag_r[probe])) ||
          (i_alloc_valid && i_alloc_done && (i_alloc_tag == probe_tag_r[probe]));
    end
  end

  // drain lookups and release
  assign o_r_lookup_resp = resp_r[i_r_lookup_tag];
  assign o_r_lookup_done = (state_r[i_r_lookup_tag] == TAG_DONE);
  assign r_release_free = !b_pending_r[i_r_release_tag] ||
      (i_b_release_valid && (i_b_release_tag == i_r_release_tag));
  assign o_r_release_free = r_release_free;
  assign o_r_release_data = has_data_r[i_r_release_tag];
  assign o_r_release_gen = gen_r[i_r_release_tag];
  assign o_b_lookup_resp = resp_r[i_b_lookup_tag];
  assign o_b_lookup_last_piece = last_piece_r[i_b_lookup_tag];
  assign o_b_lookup_id = id_r[i_b_lookup_tag];
  assign b_release_free = !r_pending_r[i_b_release_tag] &&
      !(i_r_release_valid && (i_r_release_tag == i_b_release_tag));
  assign o_b_release_free = b_release_free;
  assign o_b_release_gen = gen_r[i_b_release_tag];

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned tag = 0; tag < NUM_TAGS; tag++) state_r[tag] <= TAG_FREE;
      r_pending_r <= '0;
      b_pending_r <= '0;
      doomed_r    <= '0;
    end else begin
      if (i_link_reset) begin
        for (int unsigned tag = 0; tag < NUM_TAGS; tag++) begin
          doomed_r[tag] <= (state_r[tag] == TAG_WAITING) || (state_r[tag] == TAG_FILLING);
        end
      end
      if (check_valid_r && doomed_r[check_tag_r] && !i_link_reset && !i_fence) begin
        doomed_r[check_tag_r] <= 1'b0;
      end
      if (fail_valid) state_r[check_tag_r] <= TAG_DONE;
      if (o_claim_accept) begin
        state_r[i_claim_tag] <= i_claim_complete ? TAG_DONE : TAG_FILLING;
      end
      if (i_data_end_valid) state_r[i_data_end_tag] <= TAG_DONE;
      if (i_r_release_valid) begin
        r_pending_r[i_r_release_tag] <= 1'b0;
        if (r_release_free) state_r[i_r_release_tag] <= TAG_FREE;
      end
      if (i_b_release_valid) begin
        b_pending_r[i_b_release_tag] <= 1'b0;
        if (b_release_free) state_r[i_b_release_tag] <= TAG_FREE;
      end
      if (i_alloc_valid) begin
        state_r[i_alloc_tag]     <= i_alloc_done ? TAG_DONE : TAG_WAITING;
        r_pending_r[i_alloc_tag] <= i_alloc_on_r;
        b_pending_r[i_alloc_tag] <= i_alloc_on_b;
        doomed_r[i_alloc_tag]    <= i_link_reset && !i_alloc_done;
      end
    end
  end

  // per-tag fields, written before they are read
  always_ff @(posedge i_clk) begin
    if (i_link_reset) has_data_r <= '0;
    if (fail_valid) begin
      gen_r[check_tag_r]  <= gen_r[check_tag_r] + 1'b1;
      resp_r[check_tag_r] <= RESP_SLVERR;
    end
    if (o_claim_accept) begin
      resp_r[i_claim_tag]     <= i_claim_resp;
      has_data_r[i_claim_tag] <= i_claim_data;
    end
    if (i_alloc_valid) begin
      gen_r[i_alloc_tag]        <= i_alloc_gen;
      resp_r[i_alloc_tag]       <= i_alloc_done ? i_alloc_resp : RESP_OKAY;
      has_data_r[i_alloc_tag]   <= 1'b0;
      id_r[i_alloc_tag]         <= i_alloc_id;
      last_piece_r[i_alloc_tag] <= i_alloc_last_piece;
    end
  end

`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> state_r[i_alloc_tag] == TAG_FREE);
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
      i_r_release_valid |-> r_pending_r[i_r_release_tag] &&
      (state_r[i_r_release_tag] == TAG_DONE));
  a_b_release_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_release_valid |-> b_pending_r[i_b_release_tag] &&
      ((state_r[i_b_release_tag] == TAG_DONE) || (state_r[i_b_release_tag] == TAG_FILLING)));
`endif

endmodule
