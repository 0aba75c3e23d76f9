module acg_dll_replay
  import acg_pkg::*;
#(
    parameter int unsigned FLITS = REPLAY_FLITS
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_flush,
    input  logic                  i_link_up,
    input  logic                  i_lanes_up,
    input  logic      [     15:0] i_replay_timeout,
    input  logic      [LANES-1:0] i_lane_mask,
    input  logic      [      7:0] i_replay_limit,
    // fresh flits
    input  logic                  i_write,
    input  logic                  i_write_last,
    input  pay_beat_t             i_write_data,
    output logic      [SEQ_W-1:0] o_next_seq,
    output logic                  o_full,
    output logic                  o_empty,
    // peer ack and nak
    input  logic                  i_peer_valid,
    input  logic      [SEQ_W-1:0] i_peer_ack,
    input  logic      [NAK_W-1:0] i_peer_nak,
    // replay beats
    input  logic                  i_boundary,
    output logic                  o_busy,
    output logic                  o_running,
    output logic                  o_word_valid,
    output pay_beat_t             o_word,
    output logic      [SEQ_W-1:0] o_word_seq,
    input  logic                  i_word_pop,
    input  logic                  i_word_last,
    // events
    output logic                  o_replay,
    output logic                  o_link_down
);

  localparam int unsigned WORDS = FLITS * FLIT_BEATS;
  localparam int unsigned FLIT_IDX_W = $clog2(FLITS);
  localparam int unsigned WORD_IDX_W = $clog2(WORDS);
  localparam int unsigned COUNT_W = $clog2(WORDS + 1);

  logic      [     SEQ_W-1:0] next_seq_r;
  logic      [     SEQ_W-1:0] ack_seq_r;
  logic      [FLIT_IDX_W-1:0] head_r;
  logic      [FLIT_IDX_W-1:0] tail_r;
  logic      [     SEQ_W-1:0] unacked;
  logic      [  FLIT_IDX_W:0] count_r;
  logic      [  FLIT_IDX_W:0] count_nxt;

  logic                       ack_check_r;
  logic                       nak_change_r;
  logic      [     SEQ_W-1:0] ack_value_r;
  logic      [     SEQ_W-1:0] ack_delta_r;
  logic                       ack_apply;
  logic                       acked_all;
  logic      [  FLIT_IDX_W:0] tail_sum;
  logic                       progress;

  logic      [     NAK_W-1:0] peer_nak_r;
  logic                       pending_r;
  logic                       active_r;
  logic                       start;
  logic                       trigger;
  logic      [WORD_IDX_W-1:0] fetch_addr_r;
  logic      [   COUNT_W-1:0] fetch_left_r;
  logic      [   COUNT_W-1:0] words_left_r;
  logic                       last_word;
  logic      [     SEQ_W-1:0] word_seq_r;
  logic                       fetch;
  logic                       fetch_r;
  logic      [           1:0] held;
  logic                       ram_valid_r;
  logic                       skid_valid_r;
  pay_beat_t                  skid_r;
  logic                       keep_skid;
  logic                       keep_ram;
  logic      [          17:0] timer_r;
  logic      [          17:0] timer_limit;
  logic                       timer_on;
  logic                       timeout;
  logic      [           7:0] attempts_r;
  logic                       give_up;

  logic                       ram_en_r;
  logic                       ram_we_r;
  logic      [WORD_IDX_W-1:0] ram_addr_r;
  pay_beat_t                  ram_wdata_r;
  logic                       ram_blank_r;
  logic                       write_blank;
  pay_beat_t                  ram_rdata;

  function automatic logic [WORD_IDX_W-1:0] word_inc(input logic [WORD_IDX_W-1:0] word);
    return (word == WORD_IDX_W'(WORDS - 1)) ? '0 : word + 1'b1;
  endfunction

  // occupancy is counted so that full and empty come from a register
  assign unacked    = SEQ_W'(count_r);
  assign o_next_seq = next_seq_r;
  assign o_full     = (count_r == (FLIT_IDX_W + 1)'(FLITS));
  assign o_empty    = (count_r == '0);
  assign o_busy     = pending_r || active_r;
  assign o_running  = active_r && !pending_r;

  // fresh flit numbering
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      next_seq_r <= '0;
      head_r     <= '0;
    end else if (i_write && i_write_last) begin
      next_seq_r <= next_seq_r + 1'b1;
      head_r     <= (head_r == FLIT_IDX_W'(FLITS - 1)) ? '0 : head_r + 1'b1;
    end
  end

  // ack check, then release
  assign ack_apply = ack_check_r && (ack_delta_r != '0) && (ack_delta_r <= unacked);
  assign acked_all = ack_check_r && (ack_delta_r == unacked);
  assign tail_sum = {1'b0, tail_r} + ack_delta_r[FLIT_IDX_W:0];
  assign progress = ack_apply;
  assign count_nxt = count_r + (FLIT_IDX_W + 1)'(i_write && i_write_last) -
      (ack_apply ? ack_delta_r[FLIT_IDX_W:0] : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ack_check_r  <= 1'b0;
      nak_change_r <= 1'b0;
      ack_seq_r    <= '0;
      tail_r       <= '0;
      count_r      <= '0;
    end else begin
      count_r      <= count_nxt;
      ack_check_r  <= i_peer_valid;
      nak_change_r <= i_peer_valid && (i_peer_nak != peer_nak_r);
      if (ack_apply) begin
        ack_seq_r <= ack_value_r;
        tail_r <= (tail_sum >= (FLIT_IDX_W + 1)'(FLITS)) ?
            FLIT_IDX_W'(tail_sum - (FLIT_IDX_W + 1)'(FLITS)) : FLIT_IDX_W'(tail_sum);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_peer_valid) begin
      ack_value_r <= i_peer_ack + 1'b1;
      ack_delta_r <= i_peer_ack + 1'b1 - ack_seq_r;
    end
  end

  // replay triggers
  always_comb begin
    timer_limit = {2'b00, i_replay_timeout};
    if (i_lane_mask == 4'b0011) timer_limit = {1'b0, i_replay_timeout, 1'b0};
    else if (i_lane_mask == 4'b0001) timer_limit = {i_replay_timeout, 2'b00};
  end

  // A nak whose own ack frees every flit starts nothing. The nak repeat can race the commit
  // of the replayed flit, and the flit that carries both needs no further replay.
  // the timeout holds while the lanes retrain, because nothing can be acked meanwhile
  assign timer_on = i_link_up && !o_empty && !o_busy;
  assign timeout  = timer_on && i_lanes_up && (i_replay_timeout != '0) && (timer_r >= timer_limit);
  assign trigger  = timeout || (nak_change_r && !acked_all);
  assign start    = pending_r && i_boundary && !i_write;
  assign give_up  = trigger && (i_replay_limit != '0) && (attempts_r >= i_replay_limit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      peer_nak_r <= '0;
      timer_r    <= '0;
      attempts_r <= '0;
    end else begin
      if (i_peer_valid) peer_nak_r <= i_peer_nak;
      if (!timer_on || progress || timeout) timer_r <= '0;
      else if (i_lanes_up) timer_r <= timer_r + 1'b1;
      if (progress) attempts_r <= '0;
      else if (start && !o_empty && (attempts_r != '1)) attempts_r <= attempts_r + 1'b1;
    end
  end

  // The store sees only registered address, enable and data, because its 16 macros are too
  // heavy a load for the pop and write decisions that arrive late in the cycle. Fresh writes
  // land a cycle late. Replay reads are fetched ahead into the ram output and a one-word skid,
  // so that a word per cycle still flows with the read two cycles behind its decision.
  assign last_word = (words_left_r == COUNT_W'(1'b1));
  assign held      = 2'(ram_valid_r) + 2'(skid_valid_r) + 2'(fetch_r) - 2'(i_word_pop);
  assign fetch     = active_r && !start && !i_write && (fetch_left_r != '0) && (held <= 2'd1);

  // replay end fixed at start, acks in the meantime do not shorten it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pending_r    <= 1'b0;
      active_r     <= 1'b0;
      words_left_r <= '0;
      fetch_left_r <= '0;
    end else begin
      if (trigger && !give_up && !o_empty) pending_r <= 1'b1;
      else if (start) pending_r <= 1'b0;
      if (start) begin
        active_r     <= !o_empty;
        words_left_r <= COUNT_W'({unacked, 1'b0});
        fetch_left_r <= COUNT_W'({unacked, 1'b0});
      end else begin
        if (i_word_pop) begin
          words_left_r <= words_left_r - 1'b1;
          if (last_word) active_r <= 1'b0;
        end
        if (fetch) fetch_left_r <= fetch_left_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      fetch_addr_r <= {tail_r, 1'b0};
      word_seq_r   <= ack_seq_r;
    end else begin
      if (fetch) fetch_addr_r <= word_inc(fetch_addr_r);
      if (i_word_pop && i_word_last) word_seq_r <= word_seq_r + 1'b1;
    end
  end

  // read-ahead words, the skid older than the ram output
  // a restart drops the words read ahead, and the read then in flight with them
  assign keep_skid = skid_valid_r && !i_word_pop;
  assign keep_ram  = ram_valid_r && !(i_word_pop && !skid_valid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || start) begin
      fetch_r      <= 1'b0;
      ram_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      fetch_r <= fetch;
      if (fetch_r) begin
        ram_valid_r  <= 1'b1;
        skid_valid_r <= keep_skid || keep_ram;
      end else begin
        ram_valid_r  <= keep_ram;
        skid_valid_r <= keep_skid;
      end
    end
  end

  // the skid takes the ram word whenever a read lands on it, popped or not, so that its load
  // does not wait for the pop
  always_ff @(posedge i_clk) begin
    if (fetch_r && ram_valid_r) skid_r <= ram_rdata;
  end

  assign o_word_valid = ram_valid_r || skid_valid_r;
  assign o_word       = skid_valid_r ? skid_r : ram_rdata;
  assign o_word_seq   = word_seq_r;
  assign o_replay     = start && !o_empty;
  assign o_link_down  = give_up;

  // payload store, fresh writes and replay reads never share a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_en_r <= 1'b0;
      ram_we_r <= 1'b0;
    end else begin
      ram_en_r <= i_write || fetch;
      ram_we_r <= i_write;
    end
  end

  // A blank beat (credit or ack returns only) is written as zeros without loading the wide
  // write register, which keeps its enable near the share of beats that carry data.
  assign write_blank = (i_write_data == '0);

  always_ff @(posedge i_clk) begin
    if (i_write) begin
      ram_addr_r  <= {head_r, i_write_last};
      ram_blank_r <= write_blank;
    end else if (fetch) begin
      ram_addr_r <= fetch_addr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_write && !write_blank) ram_wdata_r <= i_write_data;
  end

  acg_ram_sp #(
      .DEPTH (WORDS),
      .WIDTH (REPLAY_WORD_W),
      .GROUPS(1)
  ) u_store (
      .i_clk  (i_clk),
      .i_en   (ram_en_r),
      .i_we   (ram_we_r),
      .i_wmask(1'b1),
      .i_addr (ram_addr_r),
      .i_wdata(ram_blank_r ? '0 : ram_wdata_r),
      .o_rdata(ram_rdata)
  );

`ifndef SYNTHESIS
  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (FLIT_IDX_W + 1)'(FLITS));
  a_count_matches_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unacked == next_seq_r - ack_seq_r);
  a_no_write_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write && !i_write_last |-> !o_full && !o_busy);
  a_no_write_in_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> !active_r && !fetch_r);
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write && fetch));
  logic [FLIT_IDX_W:0] pointer_span;
  assign pointer_span = (head_r >= tail_r) ? (FLIT_IDX_W + 1)'(head_r - tail_r) :
      (FLIT_IDX_W + 1)'(head_r) + (FLIT_IDX_W + 1)'(FLITS) - (FLIT_IDX_W + 1)'(tail_r);
  a_pointers_match_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (pointer_span == count_r) || ((pointer_span == '0) && o_full));
  a_pop_has_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_word_pop |-> o_word_valid);
  a_pop_in_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_word_pop |-> active_r);
  a_ack_not_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      ack_check_r |-> ack_delta_r <= unacked);
  // every word leaves in replay order, from the address that holds it
  logic [WORD_IDX_W-1:0] head_addr_r;
  logic [WORD_IDX_W-1:0] read_addr_r;
  logic [WORD_IDX_W-1:0] ram_word_addr_r;
  logic [WORD_IDX_W-1:0] skid_addr_r;
  always_ff @(posedge i_clk) begin
    if (start) head_addr_r <= {tail_r, 1'b0};
    else if (i_word_pop) head_addr_r <= word_inc(head_addr_r);
    if (fetch) read_addr_r <= fetch_addr_r;
    if (fetch_r) ram_word_addr_r <= read_addr_r;
    if (fetch_r && ram_valid_r) skid_addr_r <= ram_word_addr_r;
  end
  a_word_matches_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_word_valid |-> (skid_valid_r ? skid_addr_r : ram_word_addr_r) == head_addr_r);
  a_read_ahead_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      fetch_r && ram_valid_r && skid_valid_r |-> i_word_pop);
  a_fetch_ahead_of_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      active_r |-> 32'(words_left_r) == 32'(fetch_left_r) + 32'(fetch_r) + 32'(ram_valid_r) +
      32'(skid_valid_r));
  c_replay_full_rate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_word_pop ##1 i_word_pop ##1 i_word_pop);
  a_start_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> i_boundary && !i_write);

  // Acks arrive at most once in two cycles, because a good flit takes two beats. Two in a row
  // would both be measured against the same release point and free the flits twice.
  a_peer_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_peer_valid |=> !i_peer_valid);
  a_peer_ack_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_peer_valid |-> SEQ_W'(next_seq_r - 1'b1 - i_peer_ack) < SEQ_W'(1 << (SEQ_W - 1)));

  // release point never passes the newest ack
  logic [SEQ_W-1:0] newest_ack_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) newest_ack_r <= '1;
    else if (i_peer_valid && (SEQ_W'(i_peer_ack - newest_ack_r) < SEQ_W'(1 << (SEQ_W - 1))))
      newest_ack_r <= i_peer_ack;
  end
  a_release_acked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      SEQ_W'(newest_ack_r + 1'b1 - ack_seq_r) < SEQ_W'(1 << (SEQ_W - 1)));
  a_write_not_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_write && !i_write_last && (count_r != '0) |-> head_r != tail_r);
`endif

endmodule
