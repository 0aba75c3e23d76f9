module acg_fv_rob_list #(
    parameter  int unsigned TAGS    = 4,
    parameter  int unsigned ID_W    = 3,
    localparam int unsigned INDEX_W = $clog2(TAGS),
    localparam int unsigned IDS     = 1 << ID_W,
    localparam int unsigned RANK_W  = INDEX_W + 1,
    localparam int unsigned EVENTS  = 2,
    localparam int unsigned LANES   = 4,
    localparam int unsigned LANE_W  = $clog2(LANES),
    localparam int unsigned SLOT_W  = $clog2(IDS)
) (
    input logic                            i_clk,
    input logic                            rst_n,
    input logic                            append_valid,
    input logic [   ID_W-1:0]              append_id,
    input logic [INDEX_W-1:0]              append_tag,
    input logic                            append_done,
    input logic [ EVENTS-1:0]              event_valid,
    input logic [ EVENTS-1:0][   ID_W-1:0] event_id,
    input logic [ EVENTS-1:0][INDEX_W-1:0] event_tag,
    input logic                            pick,
    input logic                            retire_valid,
    input logic [   ID_W-1:0]              retire_id,
    input logic [INDEX_W-1:0]              retire_tag,
    input logic                            next_sendable
);

  logic               ready_valid;
  logic [INDEX_W-1:0] ready_tag;
  logic [INDEX_W-1:0] check_tag;

  acg_rob_list #(
      .TAGS(TAGS),
      .ID_W(ID_W)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_append_valid (append_valid),
      .i_append_id    (append_id),
      .i_append_tag   (append_tag),
      .i_append_done  (append_done),
      .i_event_valid  (event_valid),
      .i_event_id     (event_id),
      .i_event_tag    (event_tag),
      .o_ready_valid  (ready_valid),
      .o_ready_tag    (ready_tag),
      .i_pick         (pick),
      .i_retire_valid (retire_valid),
      .i_retire_id    (retire_id),
      .i_retire_tag   (retire_tag),
      .o_check_tag    (check_tag),
      .i_next_sendable(next_sendable)
  );

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  // environment, as acg_rob drives the list
  always_comb begin
    if (first_r) assume (!rst_n);
    if (rst_n) begin
      // the free list offers only a tag that both drains have released
      if (append_valid) assume (!u_dut.listed_r[append_tag]);

      // a claim or failure carries the id its tag was allocated with
      for (int unsigned event_idx = 0; event_idx < EVENTS; event_idx++) begin
        if (event_valid[event_idx] && u_dut.listed_r[event_tag[event_idx]]) begin
          assume (event_id[event_idx] == u_dut.owner_r[event_tag[event_idx]]);
        end
      end

      // a claim and a failure never reach one tag in the same cycle
      if (event_valid == '1) assume (event_tag[0] != event_tag[1]);

      // a drain picks only an offered tag
      if (pick) assume (ready_valid);

      // and retires it in the next cycle, with the id read from its piece
      assume (retire_valid == u_dut.retire_pending_r);
      if (retire_valid) begin
        assume (retire_tag == u_dut.picked_tag_r);
        assume (retire_id == u_dut.owner_r[retire_tag]);
      end

      // the probe shows a tag sendable only after its response, its failure or a done allocation
      if (u_dut.check_valid_r && next_sendable) assume (u_dut.check_arrived);
    end
  end

  // list invariants for induction
  logic [ IDS-1:0][RANK_W-1:0] held;
  logic [TAGS-1:0][RANK_W-1:0] offset;
  logic [ IDS-1:0][RANK_W-1:0] listed_count;

  always_comb begin
    for (int unsigned id = 0; id < IDS; id++) begin
      held[id]         = u_dut.appended_r[id] - u_dut.retired_r[id];
      listed_count[id] = '0;
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        if (u_dut.listed_r[tag] && (u_dut.owner_r[tag] == ID_W'(id))) begin
          listed_count[id] = listed_count[id] + 1'b1;
        end
      end
    end
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      offset[tag] = u_dut.rank_r[tag] - u_dut.retired_r[u_dut.owner_r[tag]];
    end
  end

  always_comb begin
    if (!first_r && rst_n) begin
      for (int unsigned id = 0; id < IDS; id++) begin
        assert (held[id] == listed_count[id]);
        assert (u_dut.nonempty_r[id] == (held[id] != '0));
        if (u_dut.nonempty_r[id]) begin
          assert (u_dut.listed_r[u_dut.tail_r[id]]);
          assert (u_dut.owner_r[u_dut.tail_r[id]] == ID_W'(id));
          assert (offset[u_dut.tail_r[id]] == held[id] - 1'b1);
        end
      end
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        assert (u_dut.at_head_r[tag] == (u_dut.listed_r[tag] && (offset[tag] == '0)));
        if (u_dut.listed_r[tag]) assert (offset[tag] < held[u_dut.owner_r[tag]]);
        for (int unsigned other = 0; other < TAGS; other++) begin
          if ((other != tag) && u_dut.listed_r[tag] && u_dut.listed_r[other] &&
              (u_dut.owner_r[other] == u_dut.owner_r[tag])) begin
            assert (u_dut.rank_r[other] != u_dut.rank_r[tag]);
            if (offset[other] == offset[tag] + 1'b1) assert (u_dut.u_next.mem_r[tag] == other);
          end
        end
      end
    end
  end

  // pick, retire and check pipeline
  logic [INDEX_W-1:0] picked;
  logic [   ID_W-1:0] picked_owner;

  assign picked       = u_dut.picked_tag_r;
  assign picked_owner = u_dut.owner_r[picked];

  always_comb begin
    if (!first_r && rst_n) begin
      if (u_dut.retire_pending_r) begin
        assert (u_dut.listed_r[picked] && (offset[picked] == '0));
        for (int unsigned tag = 0; tag < TAGS; tag++) begin
          if (u_dut.listed_r[tag] && (u_dut.owner_r[tag] == picked_owner) &&
              (offset[tag] == RANK_W'(1))) begin
            assert (u_dut.next_known == tag);
          end
        end
      end
      if (u_dut.check_valid_r) assert (u_dut.check_oldest);
      if (u_dut.append_push_r) begin
        assert (u_dut.listed_r[u_dut.append_tag_r] && (offset[u_dut.append_tag_r] == '0));
        assert (u_dut.arrived_r[u_dut.append_tag_r]);
      end
    end
  end

  // ready queue entries in queue order, and the queued flags
  logic [   IDS-1:0][INDEX_W-1:0] entry;
  logic [   IDS-1:0]              entry_valid;
  logic [   IDS-1:0]              in_queue;
  logic [   IDS-1:0]              in_retire;
  logic [   IDS-1:0]              in_check;
  logic [   IDS-1:0]              in_append;
  logic [SLOT_W-1:0]              slot;

  always_comb begin
    in_queue  = '0;
    in_retire = '0;
    in_check  = '0;
    in_append = '0;
    for (int unsigned position = 0; position < IDS; position++) begin
      slot                  = SLOT_W'(u_dut.u_queue.rd_ptr_r + position);
      entry[position]       = u_dut.u_queue.store_r[LANE_W'(slot)][slot[SLOT_W-1:LANE_W]];
      entry_valid[position] = (position < 32'(u_dut.u_queue.count_r));
      if (entry_valid[position]) in_queue[u_dut.owner_r[entry[position]]] = 1'b1;
    end
    if (u_dut.retire_pending_r) in_retire[picked_owner] = 1'b1;
    if (u_dut.check_valid_r) in_check[u_dut.check_id_r] = 1'b1;
    if (u_dut.append_push_r) in_append[u_dut.owner_r[u_dut.append_tag_r]] = 1'b1;
  end

  always_comb begin
    if (!first_r && rst_n) begin
      assert (32'(u_dut.u_queue.count_r) <= IDS);
      assert (u_dut.u_queue.wr_ptr_r == SLOT_W'(u_dut.u_queue.rd_ptr_r + u_dut.u_queue.count_r));
      assert (u_dut.queued_r == (in_queue | in_retire | in_check | in_append));
      assert ((in_queue & in_retire) == '0);
      assert ((in_queue & in_check) == '0);
      assert ((in_queue & in_append) == '0);
      assert ((in_retire & in_check) == '0);
      assert ((in_retire & in_append) == '0);
      assert ((in_check & in_append) == '0);
      for (int unsigned position = 0; position < IDS; position++) begin
        if (entry_valid[position]) begin
          assert (u_dut.listed_r[entry[position]] && (offset[entry[position]] == '0));
          assert (u_dut.arrived_r[entry[position]]);
          for (int unsigned other = 0; other < position; other++) begin
            assert (u_dut.owner_r[entry[other]] != u_dut.owner_r[entry[position]]);
          end
        end
      end
    end
  end

endmodule
