module acg_fv_dll_rx
  import acg_pkg::*;
(
    input logic                     i_clk,
    input logic                     rst_n,
    input logic [             15:0] replay_timeout,
    input logic [        LANES-1:0] lane_mask,
    input logic                     lanes_up,
    input logic                     rx_valid,
    input logic [LINK_HDR_USED-1:0] rx_live,
    input logic                     rx_last,
    input logic                     rx_fec_err,
    input logic                     link_up,
    input logic                     accept
);

  logic      [BEAT_W-1:0] rx_data;
  logic                   rx_out_valid;
  pay_beat_t              rx_out;
  logic                   flit_valid;

  // Only the link fields of a beat are free. Payload slots are zero, because the sequence
  // rules never look at them and the wide registers would only slow the proof.
  always_comb begin
    rx_data = '0;
    if (rx_last) begin
      rx_data[BEAT_W-1-:CRC_W]   = rx_live[CRC_W-1:0];
      rx_data[PAY_W+:SLOT_MAP_W] = rx_live[CRC_W+:SLOT_MAP_W];
    end else begin
      rx_data[LINK_HDR_USED-1:0] = rx_live;
    end
  end

  acg_dll_rx u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_replay_timeout(replay_timeout),
      .i_lane_mask     (lane_mask),
      .i_lanes_up      (lanes_up),
      .i_rx_valid      (rx_valid),
      .i_rx_data       (rx_data),
      .i_rx_last       (rx_last),
      .i_rx_fec_err    (rx_fec_err),
      .o_rx_valid      (rx_out_valid),
      .o_rx            (rx_out),
      .i_link_up       (link_up),
      .o_flit_valid    (flit_valid),
      .o_flit_hdr      (),
      .i_accept        (accept),
      .o_hdr_valid     (),
      .o_hdr_accept    (),
      .o_hdr           (),
      .o_ack           (),
      .o_nak_count     (),
      .o_nak_wait      (),
      .o_ack_force     (),
      .o_crc_error     (),
      .o_nak_event     (),
      .o_crc_report    (),
      .o_nak_report    ()
  );

  logic first_r = 1'b1;

  // the link state accepts only good flits
  always_comb begin
    if (first_r) assume (!rst_n);
    if (accept) assume (flit_valid);
  end

  // delivered flits, counted at the output in this session
  logic                  second_r;
  logic [     SEQ_W-1:0] delivered_r;
  logic                  map_valid_r;
  logic [SLOT_MAP_W-1:0] map_r;
  logic                  session;
  logic                  first_beat;

  assign session    = link_up || accept;
  assign first_beat = rx_out_valid && !second_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!rst_n) begin
      second_r    <= 1'b0;
      map_valid_r <= 1'b0;
    end else begin
      second_r    <= first_beat;
      map_valid_r <= u_dut.commit;
    end
    if (!rst_n || !session) delivered_r <= '0;
    else if (first_beat) delivered_r <= delivered_r + 1'b1;
    if (u_dut.commit) map_r <= u_dut.header.slot_map;
  end

  always_comb begin
    if (!first_r && rst_n) begin
      // each committed flit is the next in sequence, so every number is delivered once and in
      // order whatever the channel dropped, repeated or replayed
      if (u_dut.commit) assert (u_dut.header.seq == delivered_r);
      // beat 0 of the committed flit leaves next, and beat 1 right after it
      assert (map_valid_r == first_beat);
      if (first_beat) assert (rx_out.map == map_r);
      if (second_r) assert (rx_out_valid);
    end
  end

endmodule
