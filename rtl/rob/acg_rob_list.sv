module acg_rob_list
  import acg_pkg::*;
  import acg_rob_pkg::*;
#(
    parameter  int unsigned TAGS    = NUM_TAGS,
    parameter  int unsigned ID_W    = AXI_ID_MAX_W,
    localparam int unsigned INDEX_W = $clog2(TAGS),
    localparam int unsigned IDS     = 1 << ID_W,
    localparam int unsigned EVENTS  = 2
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_append_valid,
    input  logic [   ID_W-1:0]              i_append_id,
    input  logic [INDEX_W-1:0]              i_append_tag,
    input  logic                            i_append_done,
    input  logic [ EVENTS-1:0]              i_event_valid,
    input  logic [ EVENTS-1:0][   ID_W-1:0] i_event_id,
    input  logic [ EVENTS-1:0][INDEX_W-1:0] i_event_tag,
    output logic                            o_ready_valid,
    output logic [INDEX_W-1:0]              o_ready_tag,
    input  logic                            i_pick,
    input  logic                            i_retire_valid,
    input  logic [   ID_W-1:0]              i_retire_id,
    input  logic [INDEX_W-1:0]              i_retire_tag,
    output logic [INDEX_W-1:0]              o_check_tag,
    input  logic                            i_next_sendable
);

  localparam int unsigned PORT_CLAIM = 0;
  localparam int unsigned PORT_FAIL = 1;
  localparam int unsigned PORT_APPEND = 2;
  localparam int unsigned PORT_RETIRE = 3;
  localparam int unsigned PORTS = 4;

  logic [IDS-1:0][INDEX_W-1:0] tail_r;
  logic [TAGS-1:0] at_head_r;
  logic [IDS-1:0] nonempty_r;
  logic [IDS-1:0] queued_r;
  logic [INDEX_W-1:0] next_rdata;
  logic forward_valid_r;
  logic [INDEX_W-1:0] forward_tag_r;
  logic retire_pending_r;
  logic [INDEX_W-1:0] picked_tag_r;
  logic [INDEX_W-1:0] next_known;
  logic [INDEX_W-1:0] next_tag;
  logic next_valid;
  logic check_valid_r;
  logic [ID_W-1:0] check_id_r;
  logic [INDEX_W-1:0] check_tag_r;
  logic retire_last;
  logic same_id;
  logic append_linked;
  logic append_ready;
  logic append_push_r;
  logic [INDEX_W-1:0] append_tag_r;
  logic [PORTS-1:0] push;
  logic [PORTS-1:0][INDEX_W-1:0] push_tag;

  assign append_linked = i_append_valid && nonempty_r[i_append_id];
  assign append_ready  = i_append_valid && !nonempty_r[i_append_id] && i_append_done;
  assign next_known    = forward_valid_r ? forward_tag_r : next_rdata;
  assign retire_last   = (tail_r[i_retire_id] == i_retire_tag);
  assign same_id       = i_append_valid && i_retire_valid && (i_append_id == i_retire_id);
  assign next_valid    = i_retire_valid && (!retire_last || same_id);
  assign next_tag      = retire_last ? i_append_tag : next_known;
  assign o_check_tag   = check_tag_r;

  // ready checks
  always_comb begin
    push     = '0;
    push_tag = '0;
    for (int unsigned event_idx = 0; event_idx < EVENTS; event_idx++) begin
      push[event_idx] = i_event_valid[event_idx] && at_head_r[i_event_tag[event_idx]] &&
          !queued_r[i_event_id[event_idx]];
      push_tag[event_idx] = i_event_tag[event_idx];
    end
    push[PORT_APPEND]     = append_push_r;
    push_tag[PORT_APPEND] = append_tag_r;
    push[PORT_RETIRE]     = check_valid_r && i_next_sendable;
    push_tag[PORT_RETIRE] = check_tag_r;
  end

  // a piece that is done at allocation is pushed a cycle later, which keeps the allocation
  // inputs out of the queue write path. its id is marked queued at once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) append_push_r <= 1'b0;
    else append_push_r <= append_ready;
  end

  always_ff @(posedge i_clk) begin
    if (append_ready) append_tag_r <= i_append_tag;
  end

  // the new head is checked a cycle after its retire, which keeps the id and tag lookups out
  // of the queue write path. the id stays queued until the check, and the probe then sees an
  // arrival in either cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) check_valid_r <= 1'b0;
    else check_valid_r <= next_valid;
  end

  always_ff @(posedge i_clk) begin
    if (next_valid) begin
      check_id_r  <= i_retire_id;
      check_tag_r <= next_tag;
    end
  end

  // head, tail and queued state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nonempty_r <= '0;
      queued_r   <= '0;
    end else begin
      for (int unsigned event_idx = 0; event_idx < EVENTS; event_idx++) begin
        if (push[event_idx]) queued_r[i_event_id[event_idx]] <= 1'b1;
      end
      if (check_valid_r) queued_r[check_id_r] <= push[PORT_RETIRE];
      if (i_retire_valid && !next_valid) begin
        queued_r[i_retire_id]   <= 1'b0;
        nonempty_r[i_retire_id] <= 1'b0;
      end
      if (i_append_valid) begin
        nonempty_r[i_append_id] <= 1'b1;
        if (append_ready) queued_r[i_append_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_append_valid) tail_r[i_append_id] <= i_append_tag;
  end

  // head of its list, kept per tag so that an event checks one bit of its own tag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      at_head_r <= '0;
    end else begin
      if (i_retire_valid) at_head_r[i_retire_tag] <= 1'b0;
      if (next_valid) at_head_r[next_tag] <= 1'b1;
      if (i_append_valid && !nonempty_r[i_append_id]) at_head_r[i_append_tag] <= 1'b1;
    end
  end

  // a link written in the pick cycle is missed by the RAM read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forward_valid_r  <= 1'b0;
      retire_pending_r <= 1'b0;
    end else begin
      forward_valid_r  <= i_pick && append_linked && (tail_r[i_append_id] == o_ready_tag);
      retire_pending_r <= i_pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pick) begin
      forward_tag_r <= i_append_tag;
      picked_tag_r  <= o_ready_tag;
    end
  end

  acg_ram_1r1w #(
      .DEPTH(TAGS),
      .WIDTH(INDEX_W)
  ) u_next (
      .i_clk  (i_clk),
      .i_ren  (i_pick),
      .i_raddr(o_ready_tag),
      .o_rdata(next_rdata),
      .i_wen  (append_linked),
      .i_waddr(tail_r[i_append_id]),
      .i_wdata(i_append_tag)
  );

  acg_rob_ready_queue #(
      .DEPTH(IDS),
      .PORTS(PORTS),
      .WIDTH(INDEX_W)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (push),
      .i_push_data(push_tag),
      .o_valid    (o_ready_valid),
      .o_data     (o_ready_tag),
      .i_pop      (i_pick)
  );

  // the proof reads the design with SYNTHESIS defined and keeps its shadow state here as well
`ifndef SYNTHESIS
  `define ACG_SHADOW
`elsif FORMAL
  `define ACG_SHADOW
`endif

`ifdef ACG_SHADOW
  // shadow lists
  // an append takes the next rank of its id and a retire steps the id's retired count, so the
  // oldest listed tag of an id is the one whose rank equals that count
  localparam int unsigned RANK_W = INDEX_W + 1;

  logic [TAGS-1:0] listed_r;
  logic [TAGS-1:0] arrived_r;
  logic [TAGS-1:0][ID_W-1:0] owner_r;
  logic [TAGS-1:0][RANK_W-1:0] rank_r;
  logic [IDS-1:0][RANK_W-1:0] appended_r;
  logic [IDS-1:0][RANK_W-1:0] retired_r;
  logic [ID_W-1:0] ready_owner;
  logic [ID_W-1:0] retire_owner;
  logic ready_oldest;
  logic ready_arrived;
  logic check_oldest;
  logic check_arrived;
  logic retire_oldest;

  assign ready_owner = owner_r[o_ready_tag];
  assign retire_owner = owner_r[i_retire_tag];
  assign ready_oldest = listed_r[o_ready_tag] && (rank_r[o_ready_tag] == retired_r[ready_owner]);
  assign check_oldest  = listed_r[check_tag_r] && (owner_r[check_tag_r] == check_id_r) &&
      (rank_r[check_tag_r] == retired_r[check_id_r]);
  assign retire_oldest = listed_r[i_retire_tag] &&
      (rank_r[i_retire_tag] == retired_r[retire_owner]);

  // a response or failure of this cycle counts as arrived
  always_comb begin
    ready_arrived = arrived_r[o_ready_tag];
    check_arrived = arrived_r[check_tag_r];
    for (int unsigned event_idx = 0; event_idx < EVENTS; event_idx++) begin
      if (i_event_valid[event_idx] && (i_event_tag[event_idx] == o_ready_tag)) begin
        ready_arrived = 1'b1;
      end
      if (i_event_valid[event_idx] && (i_event_tag[event_idx] == check_tag_r)) begin
        check_arrived = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      listed_r   <= '0;
      appended_r <= '0;
      retired_r  <= '0;
    end else begin
      if (i_retire_valid) begin
        listed_r[i_retire_tag]  <= 1'b0;
        retired_r[retire_owner] <= retired_r[retire_owner] + 1'b1;
      end
      if (i_append_valid) begin
        listed_r[i_append_tag]  <= 1'b1;
        appended_r[i_append_id] <= appended_r[i_append_id] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned event_idx = 0; event_idx < EVENTS; event_idx++) begin
      if (i_event_valid[event_idx] && listed_r[i_event_tag[event_idx]]) begin
        arrived_r[i_event_tag[event_idx]] <= 1'b1;
      end
    end
    if (i_append_valid) begin
      arrived_r[i_append_tag] <= i_append_done;
      owner_r[i_append_tag]   <= i_append_id;
      rank_r[i_append_tag]    <= appended_r[i_append_id];
    end
  end
`endif
  `undef ACG_SHADOW

`ifndef SYNTHESIS
  // environment
  a_append_unlisted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_append_valid |-> !listed_r[i_append_tag] && !at_head_r[i_append_tag]);
  a_events_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event_valid[PORT_CLAIM] && i_event_valid[PORT_FAIL] |->
      i_event_tag[PORT_CLAIM] != i_event_tag[PORT_FAIL]);
  a_retire_after_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire_valid == retire_pending_r);
  a_retire_picked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retire_valid |-> (i_retire_tag == picked_tag_r) && (i_retire_id == retire_owner));
  a_sendable_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_valid_r && i_next_sendable |-> check_arrived);

  for (genvar event_idx = 0; event_idx < EVENTS; event_idx++) begin : g_event_checks
    a_event_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_event_valid[event_idx] && listed_r[i_event_tag[event_idx]] |->
        i_event_id[event_idx] == owner_r[i_event_tag[event_idx]]);
    a_head_mark :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_event_valid[event_idx] |-> at_head_r[i_event_tag[event_idx]] ==
        (listed_r[i_event_tag[event_idx]] &&
         (rank_r[i_event_tag[event_idx]] == retired_r[owner_r[i_event_tag[event_idx]]])));
    a_no_duplicate_event :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        push[event_idx] |-> !queued_r[i_event_id[event_idx]]);
  end

  // list state
  a_no_duplicate_append :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) append_ready |-> !queued_r[i_append_id]);
  a_distinct_ids :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(push[PORT_CLAIM] && push[PORT_FAIL] &&
        (i_event_id[PORT_CLAIM] == i_event_id[PORT_FAIL])));
  a_retire_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_retire_valid |-> retire_oldest && nonempty_r[i_retire_id] && queued_r[i_retire_id]);
  a_check_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_valid_r |-> check_oldest && nonempty_r[check_id_r] && queued_r[check_id_r]);
  a_check_not_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_valid_r |-> !(i_retire_valid && (i_retire_id == check_id_r)));

  // order at the ready output
  a_ready_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready_valid |-> ready_oldest);
  a_ready_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready_valid |-> ready_arrived);
  a_ready_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ready_valid && retire_pending_r |-> ready_owner != owner_r[picked_tag_r]);

  c_retire_meets_claim :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      next_valid && i_event_valid[PORT_CLAIM] && (i_event_tag[PORT_CLAIM] == next_tag));
  c_check_meets_claim :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      check_valid_r && i_event_valid[PORT_CLAIM] && (i_event_tag[PORT_CLAIM] == check_tag_r));
`endif

`ifdef FORMAL
  f_ready_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ready_valid || ready_oldest);
  f_ready_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ready_valid || ready_arrived);
  f_ready_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_ready_valid && retire_pending_r) || (ready_owner != owner_r[picked_tag_r]));
`endif

endmodule
