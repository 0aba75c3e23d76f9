module acg_dll_tx_out
  import acg_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // beat with its partial remainder
    input  logic                     i_b_valid,
    output logic                     o_b_ready,
    input  logic                     i_b_last,
    input  logic                     i_b_cut,
    input  logic                     i_b_full,
    input  logic [LINK_HDR_USED-1:0] i_b_link,
    input  logic [        PAY_W-1:0] i_b_slots,
    input  logic [        CRC_W-1:0] i_b_rem,
    output logic                     o_empty,
    // pcs
    output logic                     o_tx_valid,
    input  logic                     i_tx_ready,
    output logic [       BEAT_W-1:0] o_tx_data,
    output logic                     o_tx_last
);

  logic                     out_valid_r;
  logic                     out_last_r;
  logic                     out_full_r;
  logic [LINK_HDR_USED-1:0] out_link_r;
  logic [        PAY_W-1:0] out_slots_r;
  logic [        CRC_W-1:0] out_crc_r;
  logic [        CRC_W-1:0] rem0_r;
  logic                     out_free;
  logic                     out_load;
  logic [        CRC_W-1:0] flit_crc;

  assign out_free  = !out_valid_r || i_tx_ready;
  assign out_load  = i_b_valid && out_free;
  assign o_b_ready = out_free;
  assign o_empty   = !out_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_valid_r <= 1'b0;
    else if (out_free) out_valid_r <= i_b_valid;
  end

  // stage 2 of the crc
  acg_dll_crc_fold u_fold (
      .i_rem0(rem0_r),
      .i_rem1(i_b_rem),
      .o_crc (flit_crc)
  );

  // stage out: crc into the trailer of beat 1
  always_ff @(posedge i_clk) begin
    if (out_load && !i_b_last) rem0_r <= i_b_rem;
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_link_r <= i_b_link;
      out_full_r <= i_b_full;
      out_last_r <= i_b_last;
    end
    if (out_load && i_b_last) out_crc_r <= i_b_cut ? ~flit_crc : flit_crc;
  end

  always_ff @(posedge i_clk) begin
    if (out_load && i_b_full) out_slots_r <= i_b_slots;
  end

  assign o_tx_valid = out_valid_r;
  assign o_tx_data  = wire_beat(out_link_r, out_full_r, out_slots_r, out_last_r, out_crc_r);
  assign o_tx_last  = out_last_r;

`ifndef SYNTHESIS
  logic [BEAT_W:0] tx_word;
  assign tx_word = {o_tx_last, o_tx_data};
  a_tx_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tx_valid && !i_tx_ready |=> o_tx_valid && (tx_word == $past(
      tx_word
  )));
  logic expect_last_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) expect_last_r <= 1'b0;
    else if (o_tx_valid && i_tx_ready) expect_last_r <= !o_tx_last;
  end
  a_beat1_follows_beat0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tx_valid |-> o_tx_last == expect_last_r);
`endif

endmodule
