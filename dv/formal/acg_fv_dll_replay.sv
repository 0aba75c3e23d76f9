module acg_fv_dll_replay
  import acg_pkg::*;
#(
    parameter int unsigned FLITS = 3
) (
    input logic             i_clk,
    input logic             rst_n,
    input logic             flush,
    input logic             link_up,
    input logic             lanes_up,
    input logic [     15:0] replay_timeout,
    input logic [LANES-1:0] lane_mask,
    input logic [      7:0] replay_limit,
    input logic             write,
    input logic             write_last,
    input logic             peer_valid,
    input logic [SEQ_W-1:0] peer_ack,
    input logic [NAK_W-1:0] peer_nak,
    input logic             boundary,
    input logic             word_pop,
    input logic             word_last,
    input logic             track
);

  localparam int unsigned FLIT_IDX_W = $clog2(FLITS);
  localparam int unsigned HALF_SEQ = 1 << (SEQ_W - 1);

  logic [SEQ_W-1:0] next_seq;
  logic             full;
  logic             busy;
  logic             word_valid;

  acg_dll_replay #(
      .FLITS(FLITS)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_flush         (flush),
      .i_link_up       (link_up),
      .i_lanes_up      (lanes_up),
      .i_replay_timeout(replay_timeout),
      .i_lane_mask     (lane_mask),
      .i_replay_limit  (replay_limit),
      .i_write         (write),
      .i_write_last    (write_last),
      .i_write_data    ('0),
      .o_next_seq      (next_seq),
      .o_full          (full),
      .o_empty         (),
      .i_peer_valid    (peer_valid),
      .i_peer_ack      (peer_ack),
      .i_peer_nak      (peer_nak),
      .i_boundary      (boundary),
      .o_busy          (busy),
      .o_running       (),
      .o_word_valid    (word_valid),
      .o_word          (),
      .o_word_seq      (),
      .i_word_pop      (word_pop),
      .i_word_last     (word_last),
      .o_replay        (),
      .o_link_down     ()
  );

  logic             first_r = 1'b1;
  logic             beat1_due_r;
  logic [SEQ_W-1:0] sent_r;
  logic             peer_valid_r;

  // The transmitter writes whole flits, beat 0 only with room and no replay, and pops only
  // words that are there. The peer acks only flits that were sent, or older ones, and at most
  // once in two cycles, because a good flit takes two beats.
  always_comb begin
    if (first_r) assume (!rst_n);
    if (write && !write_last) assume (!full && !busy && !beat1_due_r && !flush);
    if (write && write_last) assume (beat1_due_r && !flush);
    if (beat1_due_r) assume (write && write_last);
    if (word_pop) assume (word_valid);
    if (peer_valid) assume (SEQ_W'(sent_r - 1'b1 - peer_ack) < SEQ_W'(HALF_SEQ));
    if (peer_valid) assume (!peer_valid_r);
  end

  // one flit followed from its write until the peer acks it
  logic                  tracking_r;
  logic                  stored_r;
  logic                  acked_r;
  logic [     SEQ_W-1:0] track_seq_r;
  logic [FLIT_IDX_W-1:0] track_slot_r;
  logic                  ack_covers;

  assign ack_covers = peer_valid && (SEQ_W'(peer_ack - track_seq_r) < SEQ_W'(sent_r - track_seq_r));

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!rst_n || flush) begin
      beat1_due_r  <= 1'b0;
      peer_valid_r <= 1'b0;
      sent_r       <= '0;
      tracking_r   <= 1'b0;
      stored_r     <= 1'b0;
      acked_r      <= 1'b0;
    end else begin
      beat1_due_r  <= write && !write_last;
      peer_valid_r <= peer_valid;
      if (write && write_last) sent_r <= sent_r + 1'b1;
      if (!tracking_r && track && write && !write_last) begin
        tracking_r   <= 1'b1;
        track_seq_r  <= next_seq;
        track_slot_r <= u_dut.head_r;
      end
      if (tracking_r && write && write_last && !stored_r) stored_r <= 1'b1;
      if (stored_r && ack_covers) acked_r <= 1'b1;
    end
  end

  always_comb begin
    if (!first_r && rst_n && !flush) begin
      // an unacked flit stays between the release point and the write point
      if (stored_r && !acked_r) begin
        assert (SEQ_W'(track_seq_r - u_dut.ack_seq_r) < SEQ_W'(u_dut.count_r));
      end
      // and no fresh flit is written over it
      if (tracking_r && !acked_r && write && !write_last) begin
        assert (u_dut.head_r != track_slot_r);
      end
      assert (u_dut.count_r <= (FLIT_IDX_W + 1)'(FLITS));
    end
  end

  // pointer and sequence state, for induction
  logic [FLIT_IDX_W:0] track_offset;
  logic [FLIT_IDX_W:0] track_index;
  logic [FLIT_IDX_W:0] head_index;

  assign track_offset = (FLIT_IDX_W + 1)'(SEQ_W'(track_seq_r - u_dut.ack_seq_r));
  assign track_index  = (FLIT_IDX_W + 1)'(u_dut.tail_r) + track_offset;
  assign head_index   = (FLIT_IDX_W + 1)'(u_dut.tail_r) + u_dut.count_r;

  always_comb begin
    if (!first_r) begin
      assert (sent_r == u_dut.next_seq_r);
      assert (SEQ_W'(u_dut.count_r) == SEQ_W'(u_dut.next_seq_r - u_dut.ack_seq_r));
      assert (u_dut.count_r <= (FLIT_IDX_W + 1)'(FLITS));
      assert (u_dut.tail_r < FLIT_IDX_W'(FLITS));
      assert (u_dut.head_r < FLIT_IDX_W'(FLITS));
      assert ((FLIT_IDX_W + 1)'(u_dut.head_r) == ((head_index >= (FLIT_IDX_W + 1)'(FLITS)) ?
              head_index - (FLIT_IDX_W + 1)'(FLITS) : head_index));
      assert (u_dut.ack_check_r == peer_valid_r);
      if (u_dut.ack_check_r) begin
        assert (u_dut.ack_delta_r == SEQ_W'(u_dut.ack_value_r - u_dut.ack_seq_r));
        assert (SEQ_W'(sent_r - u_dut.ack_value_r) <= SEQ_W'(HALF_SEQ));
      end
      if (tracking_r && !stored_r) begin
        assert (beat1_due_r);
        assert (track_seq_r == u_dut.next_seq_r);
        assert (track_slot_r == u_dut.head_r);
      end
      if (!tracking_r) assert (!stored_r);
      if (stored_r && !acked_r) begin
        assert (track_offset < u_dut.count_r);
        assert ((FLIT_IDX_W + 1)'(track_slot_r) == ((track_index >= (FLIT_IDX_W + 1)'(FLITS)) ?
                track_index - (FLIT_IDX_W + 1)'(FLITS) : track_index));
        if (u_dut.ack_check_r) begin
          assert (SEQ_W'(u_dut.ack_value_r - 1'b1 - track_seq_r) >= SEQ_W'(sent_r - track_seq_r));
        end
      end
    end
  end

endmodule
