module acg_dll_tx_crc
  import acg_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // framed beat
    input  logic                     i_beat_valid,
    output logic                     o_beat_ready,
    input  logic                     i_beat_last,
    input  logic                     i_beat_cut,
    input  logic                     i_beat_full,
    input  logic [LINK_HDR_USED-1:0] i_beat_link,
    input  logic [        PAY_W-1:0] i_beat_slots,
    output logic                     o_empty,
    // beat with its partial remainder
    output logic                     o_b_valid,
    input  logic                     i_b_ready,
    output logic                     o_b_last,
    output logic                     o_b_cut,
    output logic                     o_b_full,
    output logic [LINK_HDR_USED-1:0] o_b_link,
    output logic [        PAY_W-1:0] o_b_slots,
    output logic [        CRC_W-1:0] o_b_rem,
    input  logic                     i_out_empty
);

  // stage b: link fields every beat, payload slots only when the beat carries any
  logic                     b_valid_r;
  logic                     b_last_r;
  logic                     b_cut_r;
  logic                     b_full_r;
  logic [LINK_HDR_USED-1:0] b_link_r;
  logic [        PAY_W-1:0] b_slots_r;
  logic [        CRC_W-1:0] b_rem_r;
  logic                     b_free;
  logic                     b_load;
  logic [       BEAT_W-1:0] a_beat;
  logic [        CRC_W-1:0] a_rem;

  assign b_free       = !b_valid_r || i_b_ready;
  assign b_load       = i_beat_valid && b_free;
  assign o_beat_ready = b_free;
  assign o_empty      = !b_valid_r && i_out_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) b_valid_r <= 1'b0;
    else if (b_free) b_valid_r <= i_beat_valid;
  end

  // stage 1 of the crc
  assign a_beat = wire_beat(i_beat_link, i_beat_full, i_beat_slots, i_beat_last, '0);

  acg_dll_crc_rem u_rem (
      .i_beat(a_beat),
      .i_last(i_beat_last),
      .o_rem (a_rem)
  );

  // stage b: partial remainder of each beat
  always_ff @(posedge i_clk) begin
    if (b_load) begin
      b_link_r <= i_beat_link;
      b_full_r <= i_beat_full;
      b_last_r <= i_beat_last;
      b_cut_r  <= i_beat_cut;
      b_rem_r  <= a_rem;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_load && i_beat_full) b_slots_r <= i_beat_slots;
  end

  assign o_b_valid = b_valid_r;
  assign o_b_last  = b_last_r;
  assign o_b_cut   = b_cut_r;
  assign o_b_full  = b_full_r;
  assign o_b_link  = b_link_r;
  assign o_b_slots = b_slots_r;
  assign o_b_rem   = b_rem_r;

`ifndef SYNTHESIS
  logic [PAY_W+LINK_HDR_USED+CRC_W+2:0] b_word;
  assign b_word = {o_b_last, o_b_cut, o_b_full, o_b_link, o_b_slots, o_b_rem};
  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_b_valid && !i_b_ready |=> o_b_valid && (b_word == $past(
      b_word
  )));
  logic expect_last_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) expect_last_r <= 1'b0;
    else if (i_beat_valid && o_beat_ready) expect_last_r <= !i_beat_last;
  end
  a_beats_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid |-> i_beat_last == expect_last_r);
`endif

endmodule
