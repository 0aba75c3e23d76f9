module acg_fv_rob_list #(
    parameter  int unsigned IDS     = 2,
    parameter  int unsigned TAGS    = 2,
    localparam int unsigned ID_W    = $clog2(IDS),
    localparam int unsigned INDEX_W = $clog2(TAGS)
) (
    input logic                            i_clk,
    input logic                            rst_n,
    input logic                            append_valid,
    input logic [   ID_W-1:0]              append_id,
    input logic [INDEX_W-1:0]              append_tag,
    input logic                            append_done,
    input logic [        1:0]              event_valid,
    input logic [        1:0][INDEX_W-1:0] event_tag,
    input logic                            pick
);

  logic                         ready_valid;
  logic [INDEX_W-1:0]           ready_tag;
  logic [INDEX_W-1:0]           next_tag;
  logic                         next_sendable;
  logic                         retire_valid_r;
  logic [INDEX_W-1:0]           retire_tag_r;
  logic [   ID_W-1:0]           retire_id;
  logic [        1:0][ID_W-1:0] event_id;

  // tag state kept by the harness in place of the tag table
  logic [   TAGS-1:0]           listed_r;
  logic [   TAGS-1:0]           sendable_r;
  logic [   TAGS-1:0][ID_W-1:0] id_r;
  logic [   TAGS-1:0][TAGS-1:0] before_r;
  logic                         first_r = 1'b1;
  logic [INDEX_W-1:0]           probe_r;

  assign event_id[0] = id_r[event_tag[0]];
  assign event_id[1] = id_r[event_tag[1]];
  assign retire_id   = id_r[retire_tag_r];

  acg_rob_list #(
      .IDS (IDS),
      .TAGS(TAGS)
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
      .i_retire_valid (retire_valid_r),
      .i_retire_id    (retire_id),
      .i_retire_tag   (retire_tag_r),
      .o_next_tag     (next_tag),
      .i_next_sendable(next_sendable)
  );

  // A new tag is free, a response or failure reaches a listed tag that has none yet, the two
  // never reach one tag in a cycle, and the drain picks only what is offered and retires it
  // in the next cycle.
  always_comb begin
    if (first_r) assume (!rst_n);
    if (append_valid) assume (!listed_r[append_tag] && (32'(append_id) < IDS));
    for (int unsigned port = 0; port < 2; port++) begin
      if (event_valid[port]) begin
        assume (listed_r[event_tag[port]] && !sendable_r[event_tag[port]]);
        assume (!(append_valid && (append_tag == event_tag[port])));
      end
    end
    if (event_valid == 2'b11) assume (event_tag[0] != event_tag[1]);
    if (pick) assume (ready_valid);
  end

  // the tag table answers the probe a cycle late and sees that cycle's arrivals
  always_comb begin
    next_sendable = sendable_r[probe_r];
    for (int unsigned port = 0; port < 2; port++) begin
      if (event_valid[port] && (event_tag[port] == probe_r)) next_sendable = 1'b1;
    end
    if (append_valid && append_done && (append_tag == probe_r)) next_sendable = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    probe_r <= next_tag;
    if (pick) retire_tag_r <= ready_tag;
    if (!rst_n) begin
      listed_r       <= '0;
      sendable_r     <= '0;
      retire_valid_r <= 1'b0;
    end else begin
      retire_valid_r <= pick;
      for (int unsigned port = 0; port < 2; port++) begin
        if (event_valid[port]) sendable_r[event_tag[port]] <= 1'b1;
      end
      if (retire_valid_r) listed_r[retire_tag_r] <= 1'b0;
      if (append_valid) begin
        listed_r[append_tag]   <= 1'b1;
        sendable_r[append_tag] <= append_done;
        id_r[append_tag]       <= append_id;
        for (int unsigned tag = 0; tag < TAGS; tag++) begin
          before_r[tag][append_tag] <= listed_r[tag] &&
              !(retire_valid_r && (retire_tag_r == INDEX_W'(tag)));
          before_r[append_tag][tag] <= 1'b0;
        end
      end
    end
  end

  // the oldest listed tag of an id, and responses present in this cycle
  logic [TAGS-1:0] oldest;
  logic [TAGS-1:0] arrived;

  always_comb begin
    arrived = sendable_r;
    for (int unsigned port = 0; port < 2; port++) begin
      if (event_valid[port]) arrived[event_tag[port]] = 1'b1;
    end
  end

  always_comb begin
    for (int unsigned tag = 0; tag < TAGS; tag++) begin
      oldest[tag] = listed_r[tag];
      for (int unsigned other = 0; other < TAGS; other++) begin
        if (listed_r[other] && (id_r[other] == id_r[tag]) && before_r[other][tag]) begin
          oldest[tag] = 1'b0;
        end
      end
    end
  end

  // A response leaves only once it has arrived, only as the oldest of its id, and only once,
  // and an id whose oldest response has arrived is always queued.
  always_comb begin
    if (!first_r && rst_n) begin
      if (pick) begin
        assert (listed_r[ready_tag] && arrived[ready_tag] && oldest[ready_tag]);
        assert (!(retire_valid_r && (retire_tag_r == ready_tag)));
      end
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        if (oldest[tag] && sendable_r[tag]) assert (u_dut.queued_r[id_r[tag]]);
      end
    end
  end

endmodule
