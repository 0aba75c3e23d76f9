module acg_dll_rx
  import acg_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic        [      15:0] i_replay_timeout,
    input  logic        [ LANES-1:0] i_lane_mask,
    input  logic                     i_lanes_up,
    // pcs
    input  logic                     i_rx_valid,
    input  logic        [BEAT_W-1:0] i_rx_data,
    input  logic                     i_rx_last,
    input  logic                     i_rx_fec_err,
    // committed beats
    output logic                     o_rx_valid,
    output pay_beat_t                o_rx,
    // link state
    input  logic                     i_link_up,
    output logic                     o_flit_valid,
    output link_hdr_t                o_flit_hdr,
    input  logic                     i_accept,
    // header fields of good flits
    output logic                     o_hdr_valid,
    output logic                     o_hdr_accept,
    output link_hdr_t                o_hdr,
    // ack and nak levels for the transmitter
    output logic        [ SEQ_W-1:0] o_ack,
    output logic        [ NAK_W-1:0] o_nak_count,
    output logic                     o_nak_wait,
    output logic                     o_ack_force,
    // events
    output logic                     o_crc_error,
    output logic                     o_nak_event,
    // error logs
    output err_report_t              o_crc_report,
    output err_report_t              o_nak_report
);

  localparam int unsigned HALF_SEQ = 1 << (SEQ_W - 1);

  // error log causes
  localparam logic [ERR_CAUSE_W-1:0] CRC_CAUSE_CRC = 4'd1;
  localparam logic [ERR_CAUSE_W-1:0] CRC_CAUSE_FEC = 4'd2;
  localparam logic [ERR_CAUSE_W-1:0] CRC_CAUSE_LONE = 4'd3;
  localparam logic [ERR_CAUSE_W-1:0] NAK_CAUSE_GAP = 4'd1;
  localparam logic [ERR_CAUSE_W-1:0] NAK_CAUSE_TIMER = 4'd2;

  // live link fields of a beat: the header, or the crc and slot map of the trailer
  typedef logic [LINK_HDR_USED-1:0] live_t;

  // port stage
  logic                     in_valid_r;
  logic                     in_last_r;
  logic                     in_fec_r;
  live_t                    in_live_r;
  logic        [BEAT_W-1:0] in_rest_r;
  logic                     in_rest_full_r;
  logic        [BEAT_W-1:0] rx_rest;
  logic        [BEAT_W-1:0] in_beat;
  logic        [ CRC_W-1:0] in_rem;

  // flit hold
  logic                     have0_r;
  logic                     fec0_r;
  logic        [BEAT_W-1:0] hold0_r;
  logic        [ CRC_W-1:0] rem0_r;
  logic                     check_r;
  logic                     broken_r;
  logic                     fec1_r;
  logic        [BEAT_W-1:0] hold1_r;
  logic        [ CRC_W-1:0] rem1_r;
  logic        [ CRC_W-1:0] flit_crc;
  link_hdr_t                header;
  // the reserved trailer bits are not checked
  // verilator lint_off UNUSEDSIGNAL
  link_trl_t                trailer;
  // verilator lint_on UNUSEDSIGNAL
  logic                     good;

  // sequence state
  logic        [ SEQ_W-1:0] expected_r;
  logic        [ SEQ_W-1:0] distance;
  logic                     is_payload;
  logic                     commit;
  logic                     duplicate;
  logic                     gap;
  logic        [ NAK_W-1:0] nak_count_r;
  logic                     nak_wait_r;
  logic        [      17:0] nak_timer_r;
  logic        [      17:0] nak_limit;
  logic                     nak_expire;
  logic                     nak_raise;
  logic                     ack_force_r;
  logic                     session;

  logic                     out_valid_r;
  logic                     second_r;
  pay_beat_t                out_beat_r;
  logic                     out_full_r;
  logic                     hold0_full;
  logic                     hold1_full;
  logic                     out_load;
  logic                     hdr_valid_r;
  logic                     hdr_accept_r;
  link_hdr_t                hdr_r;
  logic                     crc_error_r;
  logic                     nak_event_r;
  err_report_t              crc_report_r;
  err_report_t              nak_report_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) in_valid_r <= 1'b0;
    else in_valid_r <= i_rx_valid;
  end

  // The live link fields are loaded with every beat, and the other bits only when they are not
  // all zero, so control flits and empty slots leave the wide register alone.
  function automatic logic [BEAT_W-1:0] live_bits(input logic last);
    logic [BEAT_W-1:0] bits;
    bits = '0;
    if (last) begin
      bits[BEAT_W-1-:CRC_W]   = '1;
      bits[PAY_W+:SLOT_MAP_W] = '1;
    end else begin
      bits[LINK_HDR_USED-1:0] = '1;
    end
    return bits;
  endfunction

  assign rx_rest = i_rx_data & ~live_bits(i_rx_last);

  always_ff @(posedge i_clk) begin
    if (i_rx_valid) begin
      in_live_r      <= i_rx_last ? live_t'({i_rx_data[BEAT_W-1-:CRC_W],
                                             i_rx_data[PAY_W+:SLOT_MAP_W]}) :
          i_rx_data[LINK_HDR_USED-1:0];
      in_rest_full_r <= (rx_rest != '0);
      in_last_r <= i_rx_last;
      in_fec_r <= i_rx_fec_err;
    end
    if (i_rx_valid && (rx_rest != '0)) in_rest_r <= rx_rest;
  end

  always_comb begin
    in_beat = in_rest_full_r ? in_rest_r : '0;
    if (in_last_r) begin
      in_beat[BEAT_W-1-:CRC_W]   = in_live_r[SLOT_MAP_W+:CRC_W];
      in_beat[PAY_W+:SLOT_MAP_W] = in_live_r[SLOT_MAP_W-1:0];
    end else begin
      in_beat[LINK_HDR_USED-1:0] = in_live_r;
    end
  end

  // stage 1 remainder of each beat
  acg_dll_crc u_crc (
      .i_beat(in_beat),
      .i_last(in_last_r),
      .o_rem (in_rem),
      .i_rem0(rem0_r),
      .i_rem1(rem1_r),
      .o_crc (flit_crc)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have0_r <= 1'b0;
      check_r <= 1'b0;
    end else begin
      check_r <= in_valid_r && in_last_r;
      if (in_valid_r) have0_r <= !in_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r && !in_last_r) begin
      hold0_r <= in_beat;
      rem0_r  <= in_rem;
      fec0_r  <= in_fec_r;
    end
    if (in_valid_r && in_last_r) begin
      hold1_r  <= in_beat;
      rem1_r   <= in_rem;
      fec1_r   <= in_fec_r;
      broken_r <= !have0_r;
    end
  end

  // flit check
  assign header       = link_hdr_t'(hold0_r[SLOT_W-1:0]);
  assign trailer      = link_trl_t'(hold1_r[BEAT_W-1-:SLOT_W]);
  assign good         = check_r && !broken_r && !fec0_r && !fec1_r && (flit_crc == trailer.crc);

  assign o_flit_valid = good;
  assign o_flit_hdr   = header;

  // sequence check of accepted payload flits
  assign session      = i_link_up || i_accept;
  assign is_payload   = (header.kind == FLIT_PAYLOAD);
  assign distance     = header.seq - expected_r;
  assign commit       = i_accept && is_payload && (distance == '0);
  assign duplicate    = i_accept && is_payload && (distance >= SEQ_W'(HALF_SEQ));
  assign gap          = i_accept && is_payload && (distance != '0) && (distance < SEQ_W'(HALF_SEQ));

  // nak repeat interval grows as lanes narrow
  always_comb begin
    nak_limit = {2'b00, i_replay_timeout};
    if (i_lane_mask == 4'b0011) nak_limit = {1'b0, i_replay_timeout, 1'b0};
    else if (i_lane_mask == 4'b0001) nak_limit = {i_replay_timeout, 2'b00};
  end

  assign nak_expire = nak_wait_r && i_lanes_up && (i_replay_timeout != '0) &&
      (nak_timer_r >= nak_limit);
  assign nak_raise = (gap && !nak_wait_r) || (nak_expire && !commit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !session) begin
      expected_r  <= '0;
      nak_count_r <= '0;
      nak_wait_r  <= 1'b0;
      nak_timer_r <= '0;
      ack_force_r <= 1'b0;
    end else begin
      if (commit) expected_r <= expected_r + 1'b1;
      if (nak_raise) nak_count_r <= nak_count_r + 1'b1;
      if (commit) nak_wait_r <= 1'b0;
      else if (nak_raise) nak_wait_r <= 1'b1;
      if (nak_raise || !nak_wait_r) nak_timer_r <= '0;
      else if (i_lanes_up) nak_timer_r <= nak_timer_r + 1'b1;
      ack_force_r <= duplicate;
    end
  end

  // committed beats, beat 1 follows in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      second_r    <= 1'b0;
    end else begin
      out_valid_r <= commit || second_r;
      second_r    <= commit;
    end
  end

  // Slots that are all zero are not loaded. Each hold is tested on its own, so that the late
  // commit only selects.
  assign hold0_full = (hold0_r[BEAT_W-1:SLOT_W] != '0);
  assign hold1_full = (hold1_r[PAY_W-1:0] != '0);
  assign out_load   = (commit && hold0_full) || (second_r && hold1_full);

  always_ff @(posedge i_clk) begin
    if (commit || second_r) begin
      out_beat_r.map <= commit ? header.slot_map : trailer.slot_map;
      out_full_r     <= commit ? hold0_full : hold1_full;
    end
    if (out_load) out_beat_r.slots <= commit ? hold0_r[BEAT_W-1:SLOT_W] : hold1_r[PAY_W-1:0];
  end

  assign o_rx_valid = out_valid_r;
  assign o_rx.map   = out_beat_r.map;
  assign o_rx.slots = out_full_r ? out_beat_r.slots : '0;

  // header fields of every good flit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_valid_r  <= 1'b0;
      hdr_accept_r <= 1'b0;
      crc_error_r  <= 1'b0;
      nak_event_r  <= 1'b0;
    end else begin
      hdr_valid_r  <= good;
      hdr_accept_r <= i_accept;
      crc_error_r  <= check_r && !good;
      nak_event_r  <= nak_raise;
    end
  end

  always_ff @(posedge i_clk) begin
    if (good) hdr_r <= header;
  end

  // error reports, loaded only on the event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_report_r.valid <= 1'b0;
      nak_report_r.valid <= 1'b0;
    end else begin
      crc_report_r.valid <= check_r && !good;
      nak_report_r.valid <= nak_raise;
    end
  end

  always_ff @(posedge i_clk) begin
    if (check_r && !good) begin
      crc_report_r.slot <= '0;
      if (broken_r) begin
        crc_report_r.cause <= CRC_CAUSE_LONE;
        crc_report_r.data  <= hold1_r[SLOT_W-1:0];
      end else begin
        crc_report_r.cause <= (fec0_r || fec1_r) ? CRC_CAUSE_FEC : CRC_CAUSE_CRC;
        crc_report_r.data  <= hold0_r[SLOT_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (nak_raise) begin
      nak_report_r.cause <= gap ? NAK_CAUSE_GAP : NAK_CAUSE_TIMER;
      nak_report_r.slot <= '0;
      nak_report_r.data <= SLOT_W'({
        6'd0, nak_count_r + 1'b1, 4'd0, gap ? header.seq : SEQ_W'(0), 4'd0, expected_r
      });
    end
  end

  assign o_crc_report = crc_report_r;
  assign o_nak_report = nak_report_r;

  assign o_hdr_valid  = hdr_valid_r;
  assign o_hdr_accept = hdr_accept_r;
  assign o_hdr        = hdr_r;
  assign o_ack        = expected_r - 1'b1;
  assign o_nak_count  = nak_count_r;
  assign o_nak_wait   = nak_wait_r;
  assign o_ack_force  = ack_force_r;
  assign o_crc_error  = crc_error_r;
  assign o_nak_event  = nak_event_r;

`ifndef SYNTHESIS
  logic [SEQ_W-1:0] last_commit_r;
  logic             any_commit_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !session) any_commit_r <= 1'b0;
    else if (commit) any_commit_r <= 1'b1;
    if (commit) last_commit_r <= header.seq;
  end
  a_commit_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit && any_commit_r |-> header.seq == last_commit_r + 1'b1);
  a_commit_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |=> !commit);
  a_accept_good :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> good);

  // flits delivered in this session, counted at beat 0 of the output
  logic [SEQ_W-1:0] delivered_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !session) delivered_r <= '0;
    else if (out_valid_r && second_r) delivered_r <= delivered_r + 1'b1;
  end
  a_commit_next_delivered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> header.seq == delivered_r);
  a_commit_beat0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit |=> o_rx_valid && second_r && (o_rx.map == $past(
      header.slot_map
  )));
  a_beat1_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rx_valid && second_r |=> o_rx_valid && !second_r);
`endif

endmodule
