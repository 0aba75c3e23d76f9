package acg_tb_power_pkg;

  localparam int unsigned WIDE_BITS = 128;

  string site_paths[$];
  string site_labels[$];
  int unsigned site_bits[$];
  longint unsigned site_active[$];
  bit measuring;
  longint unsigned measured_cycles;

  function automatic int add_site(string path, string label, int unsigned bits);
    site_paths.push_back(path);
    site_labels.push_back(label);
    site_bits.push_back(bits);
    site_active.push_back(0);
    return site_paths.size() - 1;
  endfunction

endpackage

// counts the cycles in which one wide register's enable is active
module acg_tb_power_probe_site
  import acg_tb_power_pkg::*;
#(
    parameter string LABEL = "",
    parameter int unsigned BITS = 0
) (
    input logic i_clk,
    input logic i_enable
);

  int index;

  initial begin
    index = -1;
    if (BITS >= WIDE_BITS) index = add_site($sformatf("%m"), LABEL, BITS);
  end

  always @(posedge i_clk) if (index >= 0 && measuring && i_enable === 1'b1) site_active[index]++;

endmodule

// every design register of 128 bits or more that is loaded as a whole, with its load condition
// as written in the design's clocked and next-value logic; RAM macros behind the wrappers are
// not registers and are left out
bind acg_txp acg_tb_power_probe_site #(
    .LABEL("cur_data_r"),
    .BITS ($bits(cur_data_r) == 2048 ? 2048 : 0)
) u_power_probe_0 (
    .i_clk   (i_clk),
    .i_enable((((cur_load))) != 0)
);

bind acg_txp acg_tb_power_probe_site #(
    .LABEL("cur_mask_r"),
    .BITS ($bits(cur_mask_r) == 256 ? 256 : 0)
) u_power_probe_1 (
    .i_clk   (i_clk),
    .i_enable((((cur_load))) != 0)
);

bind acg_txp acg_tb_power_probe_site #(
    .LABEL("past_held"),
    .BITS ($bits(past_held) == 896 ? 896 : 0)
) u_power_probe_2 (
    .i_clk   (i_clk),
    .i_enable((((o_pay_valid))) != 0)
);

bind acg_txp acg_tb_power_probe_site #(
    .LABEL("past_slots"),
    .BITS ($bits(past_slots) == 896 ? 896 : 0)
) u_power_probe_3 (
    .i_clk   (i_clk),
    .i_enable((((o_pay_valid))) != 0)
);

bind acg_txp acg_tb_power_probe_site #(
    .LABEL("slots_r[127:0]"),
    .BITS ($bits(slots_r) == 896 ? 128 : 0)
) u_power_probe_4 (
    .i_clk   (i_clk),
    .i_enable((((((slot_we >> 3'h0) & {1{1'b1}})))) != 0)
);

bind acg_txp acg_tb_power_probe_site #(
    .LABEL("slots_r[255:128]"),
    .BITS ($bits(slots_r) == 896 ? 128 : 0)
) u_power_probe_5 (
    .i_clk   (i_clk),
    .i_enable((((((slot_we >> 3'h1) & {1{1'b1}})))) != 0)
);

bind acg_txp acg_tb_power_probe_site #(
    .LABEL("slots_r[383:256]"),
    .BITS ($bits(slots_r) == 896 ? 128 : 0)
) u_power_probe_6 (
    .i_clk   (i_clk),
    .i_enable((((((slot_we >> 3'h2) & {1{1'b1}})))) != 0)
);

bind acg_txp acg_tb_power_probe_site #(
    .LABEL("slots_r[511:384]"),
    .BITS ($bits(slots_r) == 896 ? 128 : 0)
) u_power_probe_7 (
    .i_clk   (i_clk),
    .i_enable((((((slot_we >> 3'h3) & {1{1'b1}})))) != 0)
);

bind acg_txp acg_tb_power_probe_site #(
    .LABEL("slots_r[639:512]"),
    .BITS ($bits(slots_r) == 896 ? 128 : 0)
) u_power_probe_8 (
    .i_clk   (i_clk),
    .i_enable((((((slot_we >> 3'h4) & {1{1'b1}})))) != 0)
);

bind acg_txp acg_tb_power_probe_site #(
    .LABEL("slots_r[767:640]"),
    .BITS ($bits(slots_r) == 896 ? 128 : 0)
) u_power_probe_9 (
    .i_clk   (i_clk),
    .i_enable((((((slot_we >> 3'h5) & {1{1'b1}})))) != 0)
);

bind acg_txp acg_tb_power_probe_site #(
    .LABEL("slots_r[895:768]"),
    .BITS ($bits(slots_r) == 896 ? 128 : 0)
) u_power_probe_10 (
    .i_clk   (i_clk),
    .i_enable((((((slot_we >> 3'h6) & {1{1'b1}})))) != 0)
);

bind acg_rxu acg_tb_power_probe_site #(
    .LABEL("hdr_r[127:0]"),
    .BITS ($bits(hdr_r) == 256 ? 128 : 0)
) u_power_probe_11 (
    .i_clk   (i_clk),
    .i_enable(((((beat_in & ((hdr_any >> 1'h0) & {1{1'b1}}))))) != 0)
);

bind acg_rxu acg_tb_power_probe_site #(
    .LABEL("hdr_r[255:128]"),
    .BITS ($bits(hdr_r) == 256 ? 128 : 0)
) u_power_probe_12 (
    .i_clk   (i_clk),
    .i_enable(((((beat_in & ((hdr_any >> 1'h1) & {1{1'b1}}))))) != 0)
);

bind acg_rxu acg_tb_power_probe_site #(
    .LABEL("slots_r"),
    .BITS ($bits(slots_r) == 896 ? 896 : 0)
) u_power_probe_13 (
    .i_clk   (i_clk),
    .i_enable((((beat_in))) != 0)
);

bind acg_ore_wbuf acg_tb_power_probe_site #(
    .LABEL("strb_r[127:0]"),
    .BITS ($bits(strb_r) == 512 ? 128 : 0)
) u_power_probe_14 (
    .i_clk(i_clk),
    .i_enable(((((load & (tail_r == ((32'sd0 >> 32'h0) & {1{1'b1}}))))) || (((!((load & (tail_r == ((32'sd0 >> 32'h0) & {1{1'b1}}))))) && ((write_en & (fill_buf_r == ((32'sd0 >> 32'h0) & {1{1'b1}}))))) && ((((((32'sd0 << 32'h8) >> 32'h0) & {9{1'b1}}) + (((word << 32'h7) >> 32'h0) & {8{1'b1}}))) == 0)) || (((!((load & (tail_r == ((32'sd1 >> 32'h0) & {1{1'b1}}))))) && ((write_en & (fill_buf_r == ((32'sd1 >> 32'h0) & {1{1'b1}}))))) && ((((((32'sd1 << 32'h8) >> 32'h0) & {9{1'b1}}) + (((word << 32'h7) >> 32'h0) & {8{1'b1}}))) == 0))) != 0)
);

bind acg_ore_wbuf acg_tb_power_probe_site #(
    .LABEL("strb_r[255:128]"),
    .BITS ($bits(strb_r) == 512 ? 128 : 0)
) u_power_probe_15 (
    .i_clk(i_clk),
    .i_enable(((((load & (tail_r == ((32'sd0 >> 32'h0) & {1{1'b1}}))))) || (((!((load & (tail_r == ((32'sd0 >> 32'h0) & {1{1'b1}}))))) && ((write_en & (fill_buf_r == ((32'sd0 >> 32'h0) & {1{1'b1}}))))) && ((((((32'sd0 << 32'h8) >> 32'h0) & {9{1'b1}}) + (((word << 32'h7) >> 32'h0) & {8{1'b1}}))) == 128)) || (((!((load & (tail_r == ((32'sd1 >> 32'h0) & {1{1'b1}}))))) && ((write_en & (fill_buf_r == ((32'sd1 >> 32'h0) & {1{1'b1}}))))) && ((((((32'sd1 << 32'h8) >> 32'h0) & {9{1'b1}}) + (((word << 32'h7) >> 32'h0) & {8{1'b1}}))) == 128))) != 0)
);

bind acg_ore_wbuf acg_tb_power_probe_site #(
    .LABEL("strb_r[383:256]"),
    .BITS ($bits(strb_r) == 512 ? 128 : 0)
) u_power_probe_16 (
    .i_clk(i_clk),
    .i_enable(((((!((load & (tail_r == ((32'sd0 >> 32'h0) & {1{1'b1}}))))) && ((write_en & (fill_buf_r == ((32'sd0 >> 32'h0) & {1{1'b1}}))))) && ((((((32'sd0 << 32'h8) >> 32'h0) & {9{1'b1}}) + (((word << 32'h7) >> 32'h0) & {8{1'b1}}))) == 256)) || (((load & (tail_r == ((32'sd1 >> 32'h0) & {1{1'b1}}))))) || (((!((load & (tail_r == ((32'sd1 >> 32'h0) & {1{1'b1}}))))) && ((write_en & (fill_buf_r == ((32'sd1 >> 32'h0) & {1{1'b1}}))))) && ((((((32'sd1 << 32'h8) >> 32'h0) & {9{1'b1}}) + (((word << 32'h7) >> 32'h0) & {8{1'b1}}))) == 256))) != 0)
);

bind acg_ore_wbuf acg_tb_power_probe_site #(
    .LABEL("strb_r[511:384]"),
    .BITS ($bits(strb_r) == 512 ? 128 : 0)
) u_power_probe_17 (
    .i_clk(i_clk),
    .i_enable(((((!((load & (tail_r == ((32'sd0 >> 32'h0) & {1{1'b1}}))))) && ((write_en & (fill_buf_r == ((32'sd0 >> 32'h0) & {1{1'b1}}))))) && ((((((32'sd0 << 32'h8) >> 32'h0) & {9{1'b1}}) + (((word << 32'h7) >> 32'h0) & {8{1'b1}}))) == 384)) || (((load & (tail_r == ((32'sd1 >> 32'h0) & {1{1'b1}}))))) || (((!((load & (tail_r == ((32'sd1 >> 32'h0) & {1{1'b1}}))))) && ((write_en & (fill_buf_r == ((32'sd1 >> 32'h0) & {1{1'b1}}))))) && ((((((32'sd1 << 32'h8) >> 32'h0) & {9{1'b1}}) + (((word << 32'h7) >> 32'h0) & {8{1'b1}}))) == 384))) != 0)
);

bind acg_rob_bank acg_tb_power_probe_site #(
    .LABEL("stage_r[1039:0]"),
    .BITS ($bits(stage_r) == 3120 ? 1040 : 0)
) u_power_probe_18 (
    .i_clk(i_clk),
    .i_enable(((((((push >> ((32'sd0 >> 32'h0) & {1{1'b1}})) & {1{1'b1}}))) && (((((push_addr >> (((32'sd0 << 32'h1) >> 32'h0) & {2{1'b1}})) & {2{1'b1}})) * 1040) == 0)) || (((((push >> ((32'sd1 >> 32'h0) & {1{1'b1}})) & {1{1'b1}}))) && (((((push_addr >> (((32'sd1 << 32'h1) >> 32'h0) & {2{1'b1}})) & {2{1'b1}})) * 1040) == 0))) != 0)
);

bind acg_rob_bank acg_tb_power_probe_site #(
    .LABEL("stage_r[2079:1040]"),
    .BITS ($bits(stage_r) == 3120 ? 1040 : 0)
) u_power_probe_19 (
    .i_clk(i_clk),
    .i_enable(((((((push >> ((32'sd0 >> 32'h0) & {1{1'b1}})) & {1{1'b1}}))) && (((((push_addr >> (((32'sd0 << 32'h1) >> 32'h0) & {2{1'b1}})) & {2{1'b1}})) * 1040) == 1040)) || (((((push >> ((32'sd1 >> 32'h0) & {1{1'b1}})) & {1{1'b1}}))) && (((((push_addr >> (((32'sd1 << 32'h1) >> 32'h0) & {2{1'b1}})) & {2{1'b1}})) * 1040) == 1040))) != 0)
);

bind acg_rob_bank acg_tb_power_probe_site #(
    .LABEL("stage_r[3119:2080]"),
    .BITS ($bits(stage_r) == 3120 ? 1040 : 0)
) u_power_probe_20 (
    .i_clk(i_clk),
    .i_enable(((((((push >> ((32'sd0 >> 32'h0) & {1{1'b1}})) & {1{1'b1}}))) && (((((push_addr >> (((32'sd0 << 32'h1) >> 32'h0) & {2{1'b1}})) & {2{1'b1}})) * 1040) == 2080)) || (((((push >> ((32'sd1 >> 32'h0) & {1{1'b1}})) & {1{1'b1}}))) && (((((push_addr >> (((32'sd1 << 32'h1) >> 32'h0) & {2{1'b1}})) & {2{1'b1}})) * 1040) == 2080))) != 0)
);

bind acg_rob_intake acg_tb_power_probe_site #(
    .LABEL("lanes_r[1023:0]"),
    .BITS ($bits(lanes_r) == 2048 ? 1024 : 0)
) u_power_probe_21 (
    .i_clk   (i_clk),
    .i_enable((((((any_in >> ((32'sd0 >> 32'h0) & {1{1'b1}})) & {1{1'b1}})))) != 0)
);

bind acg_rob_intake acg_tb_power_probe_site #(
    .LABEL("lanes_r[2047:1024]"),
    .BITS ($bits(lanes_r) == 2048 ? 1024 : 0)
) u_power_probe_22 (
    .i_clk   (i_clk),
    .i_enable((((((any_in >> ((32'sd1 >> 32'h0) & {1{1'b1}})) & {1{1'b1}})))) != 0)
);

bind acg_rob_intake acg_tb_power_probe_site #(
    .LABEL("merge_data_r"),
    .BITS ($bits(merge_data_r) == 1024 ? 1024 : 0)
) u_power_probe_23 (
    .i_clk   (i_clk),
    .i_enable(((((merge_load & (8'h0 != merge_mask_nxt))))) != 0)
);

bind acg_rob_rdrain acg_tb_power_probe_site #(
    .LABEL("out_queue_r[1034:0]"),
    .BITS ($bits(out_queue_r) == 3105 ? 1035 : 0)
) u_power_probe_24 (
    .i_clk   (i_clk),
    .i_enable(((((out_valid_r)) && (((out_wr_ptr_r) * 1035) == 0))) != 0)
);

bind acg_rob_rdrain acg_tb_power_probe_site #(
    .LABEL("out_queue_r[2069:1035]"),
    .BITS ($bits(out_queue_r) == 3105 ? 1035 : 0)
) u_power_probe_25 (
    .i_clk   (i_clk),
    .i_enable(((((out_valid_r)) && (((out_wr_ptr_r) * 1035) == 1035))) != 0)
);

bind acg_rob_rdrain acg_tb_power_probe_site #(
    .LABEL("out_queue_r[3104:2070]"),
    .BITS ($bits(out_queue_r) == 3105 ? 1035 : 0)
) u_power_probe_26 (
    .i_clk   (i_clk),
    .i_enable(((((out_valid_r)) && (((out_wr_ptr_r) * 1035) == 2070))) != 0)
);

bind acg_rob_tags acg_tb_power_probe_site #(
    .LABEL("has_data_r"),
    .BITS ($bits(has_data_r) == 512 ? 512 : 0)
) u_power_probe_27 (
    .i_clk   (i_clk),
    .i_enable((((i_link_reset))) != 0)
);

bind acg_txp_queue acg_tb_power_probe_site #(
    .LABEL("head_r"),
    .BITS ($bits(head_r) == 2432 ? 2432 : 0)
) u_power_probe_28 (
    .i_clk   (i_clk),
    .i_enable((((head_load))) != 0)
);

bind acg_txp_queue acg_tb_power_probe_site #(
    .LABEL("tail_r"),
    .BITS ($bits(tail_r) == 2432 ? 2432 : 0)
) u_power_probe_29 (
    .i_clk   (i_clk),
    .i_enable((((tail_load))) != 0)
);

bind acg_dll_rx acg_tb_power_probe_site #(
    .LABEL("hdr_r"),
    .BITS ($bits(hdr_r) == 128 ? 128 : 0)
) u_power_probe_30 (
    .i_clk   (i_clk),
    .i_enable((((good))) != 0)
);

bind acg_dll_rx acg_tb_power_probe_site #(
    .LABEL("hold0_r"),
    .BITS ($bits(hold0_r) == 1024 ? 1024 : 0)
) u_power_probe_31 (
    .i_clk   (i_clk),
    .i_enable(((((in_valid_r & (~in_last_r))))) != 0)
);

bind acg_dll_rx acg_tb_power_probe_site #(
    .LABEL("hold1_r"),
    .BITS ($bits(hold1_r) == 1024 ? 1024 : 0)
) u_power_probe_32 (
    .i_clk   (i_clk),
    .i_enable(((((in_valid_r & in_last_r)))) != 0)
);

bind acg_dll_rx acg_tb_power_probe_site #(
    .LABEL("in_beat_r"),
    .BITS ($bits(in_beat_r) == 1024 ? 1024 : 0)
) u_power_probe_33 (
    .i_clk   (i_clk),
    .i_enable((((i_rx_valid))) != 0)
);

bind acg_dll_rx acg_tb_power_probe_site #(
    .LABEL("out_beat_r"),
    .BITS ($bits(out_beat_r) == 910 ? 910 : 0)
) u_power_probe_34 (
    .i_clk   (i_clk),
    .i_enable((((commit)) || ((!(commit)) && (second_r))) != 0)
);

bind acg_dll_tx acg_tb_power_probe_site #(
    .LABEL("a_beat_r"),
    .BITS ($bits(a_beat_r) == 1024 ? 1024 : 0)
) u_power_probe_35 (
    .i_clk   (i_clk),
    .i_enable((((a_load))) != 0)
);

bind acg_dll_tx acg_tb_power_probe_site #(
    .LABEL("b_beat_r"),
    .BITS ($bits(b_beat_r) == 1024 ? 1024 : 0)
) u_power_probe_36 (
    .i_clk   (i_clk),
    .i_enable((((b_load))) != 0)
);

bind acg_dll_tx acg_tb_power_probe_site #(
    .LABEL("out_beat_r"),
    .BITS ($bits(out_beat_r) == 1024 ? 1024 : 0)
) u_power_probe_37 (
    .i_clk   (i_clk),
    .i_enable((((out_load))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("opnd_r[255:0]"),
    .BITS ($bits(opnd_r) == 2048 ? 256 : 0)
) u_power_probe_38 (
    .i_clk(i_clk),
    .i_enable(((((i_opnd_valid)) && (((((i_opnd_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 0))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("opnd_r[511:256]"),
    .BITS ($bits(opnd_r) == 2048 ? 256 : 0)
) u_power_probe_39 (
    .i_clk(i_clk),
    .i_enable(((((i_opnd_valid)) && (((((i_opnd_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 256))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("opnd_r[767:512]"),
    .BITS ($bits(opnd_r) == 2048 ? 256 : 0)
) u_power_probe_40 (
    .i_clk(i_clk),
    .i_enable(((((i_opnd_valid)) && (((((i_opnd_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 512))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("opnd_r[1023:768]"),
    .BITS ($bits(opnd_r) == 2048 ? 256 : 0)
) u_power_probe_41 (
    .i_clk(i_clk),
    .i_enable(((((i_opnd_valid)) && (((((i_opnd_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 768))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("opnd_r[1279:1024]"),
    .BITS ($bits(opnd_r) == 2048 ? 256 : 0)
) u_power_probe_42 (
    .i_clk(i_clk),
    .i_enable(((((i_opnd_valid)) && (((((i_opnd_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 1024))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("opnd_r[1535:1280]"),
    .BITS ($bits(opnd_r) == 2048 ? 256 : 0)
) u_power_probe_43 (
    .i_clk(i_clk),
    .i_enable(((((i_opnd_valid)) && (((((i_opnd_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 1280))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("opnd_r[1791:1536]"),
    .BITS ($bits(opnd_r) == 2048 ? 256 : 0)
) u_power_probe_44 (
    .i_clk(i_clk),
    .i_enable(((((i_opnd_valid)) && (((((i_opnd_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 1536))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("opnd_r[2047:1792]"),
    .BITS ($bits(opnd_r) == 2048 ? 256 : 0)
) u_power_probe_45 (
    .i_clk(i_clk),
    .i_enable(((((i_opnd_valid)) && (((((i_opnd_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 1792))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("orig_r[255:0]"),
    .BITS ($bits(orig_r) == 2048 ? 256 : 0)
) u_power_probe_46 (
    .i_clk   (i_clk),
    .i_enable(((((i_r_valid)) && (((((i_r_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 0))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("orig_r[511:256]"),
    .BITS ($bits(orig_r) == 2048 ? 256 : 0)
) u_power_probe_47 (
    .i_clk   (i_clk),
    .i_enable(((((i_r_valid)) && (((((i_r_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 256))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("orig_r[767:512]"),
    .BITS ($bits(orig_r) == 2048 ? 256 : 0)
) u_power_probe_48 (
    .i_clk   (i_clk),
    .i_enable(((((i_r_valid)) && (((((i_r_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 512))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("orig_r[1023:768]"),
    .BITS ($bits(orig_r) == 2048 ? 256 : 0)
) u_power_probe_49 (
    .i_clk   (i_clk),
    .i_enable(((((i_r_valid)) && (((((i_r_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 768))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("orig_r[1279:1024]"),
    .BITS ($bits(orig_r) == 2048 ? 256 : 0)
) u_power_probe_50 (
    .i_clk   (i_clk),
    .i_enable(((((i_r_valid)) && (((((i_r_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 1024))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("orig_r[1535:1280]"),
    .BITS ($bits(orig_r) == 2048 ? 256 : 0)
) u_power_probe_51 (
    .i_clk   (i_clk),
    .i_enable(((((i_r_valid)) && (((((i_r_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 1280))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("orig_r[1791:1536]"),
    .BITS ($bits(orig_r) == 2048 ? 256 : 0)
) u_power_probe_52 (
    .i_clk   (i_clk),
    .i_enable(((((i_r_valid)) && (((((i_r_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 1536))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("orig_r[2047:1792]"),
    .BITS ($bits(orig_r) == 2048 ? 256 : 0)
) u_power_probe_53 (
    .i_clk   (i_clk),
    .i_enable(((((i_r_valid)) && (((((i_r_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 1792))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("result_r[255:0]"),
    .BITS ($bits(result_r) == 2048 ? 256 : 0)
) u_power_probe_54 (
    .i_clk   (i_clk),
    .i_enable(((((alu_valid)) && (((((alu_out_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 0))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("result_r[511:256]"),
    .BITS ($bits(result_r) == 2048 ? 256 : 0)
) u_power_probe_55 (
    .i_clk(i_clk),
    .i_enable(((((alu_valid)) && (((((alu_out_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 256))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("result_r[767:512]"),
    .BITS ($bits(result_r) == 2048 ? 256 : 0)
) u_power_probe_56 (
    .i_clk(i_clk),
    .i_enable(((((alu_valid)) && (((((alu_out_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 512))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("result_r[1023:768]"),
    .BITS ($bits(result_r) == 2048 ? 256 : 0)
) u_power_probe_57 (
    .i_clk(i_clk),
    .i_enable(((((alu_valid)) && (((((alu_out_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 768))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("result_r[1279:1024]"),
    .BITS ($bits(result_r) == 2048 ? 256 : 0)
) u_power_probe_58 (
    .i_clk(i_clk),
    .i_enable(((((alu_valid)) && (((((alu_out_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 1024))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("result_r[1535:1280]"),
    .BITS ($bits(result_r) == 2048 ? 256 : 0)
) u_power_probe_59 (
    .i_clk(i_clk),
    .i_enable(((((alu_valid)) && (((((alu_out_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 1280))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("result_r[1791:1536]"),
    .BITS ($bits(result_r) == 2048 ? 256 : 0)
) u_power_probe_60 (
    .i_clk(i_clk),
    .i_enable(((((alu_valid)) && (((((alu_out_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 1536))) != 0)
);

bind acg_ibc_atomic acg_tb_power_probe_site #(
    .LABEL("result_r[2047:1792]"),
    .BITS ($bits(result_r) == 2048 ? 256 : 0)
) u_power_probe_61 (
    .i_clk(i_clk),
    .i_enable(((((alu_valid)) && (((((alu_out_slot << 32'h8) >> 32'h0) & {11{1'b1}})) == 1792))) != 0)
);

bind acg_ibc_intake acg_tb_power_probe_site #(
    .LABEL("asm_data_r[127:0]"),
    .BITS ($bits(asm_data_r) == 2048 ? 128 : 0)
) u_power_probe_62 (
    .i_clk(i_clk),
    .i_enable(((((old_continues & ((beat_lanes >> ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd0 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) || ((!((old_continues & ((beat_lanes >> ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd0 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) && ((new_opens & ((beat_lanes >> (5'h10 + ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd0 >> 32'h0) & {3{1'b1}})))) & {1{1'b1}}))))) != 0)
);

bind acg_ibc_intake acg_tb_power_probe_site #(
    .LABEL("asm_data_r[255:128]"),
    .BITS ($bits(asm_data_r) == 2048 ? 128 : 0)
) u_power_probe_63 (
    .i_clk(i_clk),
    .i_enable(((((old_continues & ((beat_lanes >> ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd1 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) || ((!((old_continues & ((beat_lanes >> ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd1 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) && ((new_opens & ((beat_lanes >> (5'h10 + ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd1 >> 32'h0) & {3{1'b1}})))) & {1{1'b1}}))))) != 0)
);

bind acg_ibc_intake acg_tb_power_probe_site #(
    .LABEL("asm_data_r[383:256]"),
    .BITS ($bits(asm_data_r) == 2048 ? 128 : 0)
) u_power_probe_64 (
    .i_clk(i_clk),
    .i_enable(((((old_continues & ((beat_lanes >> ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd2 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) || ((!((old_continues & ((beat_lanes >> ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd2 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) && ((new_opens & ((beat_lanes >> (5'h10 + ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd2 >> 32'h0) & {3{1'b1}})))) & {1{1'b1}}))))) != 0)
);

bind acg_ibc_intake acg_tb_power_probe_site #(
    .LABEL("asm_data_r[511:384]"),
    .BITS ($bits(asm_data_r) == 2048 ? 128 : 0)
) u_power_probe_65 (
    .i_clk(i_clk),
    .i_enable(((((old_continues & ((beat_lanes >> ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd3 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) || ((!((old_continues & ((beat_lanes >> ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd3 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) && ((new_opens & ((beat_lanes >> (5'h10 + ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd3 >> 32'h0) & {3{1'b1}})))) & {1{1'b1}}))))) != 0)
);

bind acg_ibc_intake acg_tb_power_probe_site #(
    .LABEL("asm_data_r[639:512]"),
    .BITS ($bits(asm_data_r) == 2048 ? 128 : 0)
) u_power_probe_66 (
    .i_clk(i_clk),
    .i_enable(((((old_continues & ((beat_lanes >> ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd4 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) || ((!((old_continues & ((beat_lanes >> ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd4 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) && ((new_opens & ((beat_lanes >> (5'h10 + ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd4 >> 32'h0) & {3{1'b1}})))) & {1{1'b1}}))))) != 0)
);

bind acg_ibc_intake acg_tb_power_probe_site #(
    .LABEL("asm_data_r[767:640]"),
    .BITS ($bits(asm_data_r) == 2048 ? 128 : 0)
) u_power_probe_67 (
    .i_clk(i_clk),
    .i_enable(((((old_continues & ((beat_lanes >> ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd5 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) || ((!((old_continues & ((beat_lanes >> ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd5 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) && ((new_opens & ((beat_lanes >> (5'h10 + ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd5 >> 32'h0) & {3{1'b1}})))) & {1{1'b1}}))))) != 0)
);

bind acg_ibc_intake acg_tb_power_probe_site #(
    .LABEL("asm_data_r[895:768]"),
    .BITS ($bits(asm_data_r) == 2048 ? 128 : 0)
) u_power_probe_68 (
    .i_clk(i_clk),
    .i_enable(((((old_continues & ((beat_lanes >> ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd6 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) || ((!((old_continues & ((beat_lanes >> ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd6 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) && ((new_opens & ((beat_lanes >> (5'h10 + ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd6 >> 32'h0) & {3{1'b1}})))) & {1{1'b1}}))))) != 0)
);

bind acg_ibc_intake acg_tb_power_probe_site #(
    .LABEL("asm_data_r[1023:896]"),
    .BITS ($bits(asm_data_r) == 2048 ? 128 : 0)
) u_power_probe_69 (
    .i_clk(i_clk),
    .i_enable(((((old_continues & ((beat_lanes >> ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd7 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) || ((!((old_continues & ((beat_lanes >> ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd7 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) && ((new_opens & ((beat_lanes >> (5'h10 + ((((32'sd0 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd7 >> 32'h0) & {3{1'b1}})))) & {1{1'b1}}))))) != 0)
);

bind acg_ibc_intake acg_tb_power_probe_site #(
    .LABEL("asm_data_r[1151:1024]"),
    .BITS ($bits(asm_data_r) == 2048 ? 128 : 0)
) u_power_probe_70 (
    .i_clk(i_clk),
    .i_enable(((((old_continues & ((beat_lanes >> ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd0 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) || ((!((old_continues & ((beat_lanes >> ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd0 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) && ((new_opens & ((beat_lanes >> (5'h10 + ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd0 >> 32'h0) & {3{1'b1}})))) & {1{1'b1}}))))) != 0)
);

bind acg_ibc_intake acg_tb_power_probe_site #(
    .LABEL("asm_data_r[1279:1152]"),
    .BITS ($bits(asm_data_r) == 2048 ? 128 : 0)
) u_power_probe_71 (
    .i_clk(i_clk),
    .i_enable(((((old_continues & ((beat_lanes >> ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd1 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) || ((!((old_continues & ((beat_lanes >> ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd1 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) && ((new_opens & ((beat_lanes >> (5'h10 + ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd1 >> 32'h0) & {3{1'b1}})))) & {1{1'b1}}))))) != 0)
);

bind acg_ibc_intake acg_tb_power_probe_site #(
    .LABEL("asm_data_r[1407:1280]"),
    .BITS ($bits(asm_data_r) == 2048 ? 128 : 0)
) u_power_probe_72 (
    .i_clk(i_clk),
    .i_enable(((((old_continues & ((beat_lanes >> ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd2 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) || ((!((old_continues & ((beat_lanes >> ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd2 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) && ((new_opens & ((beat_lanes >> (5'h10 + ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd2 >> 32'h0) & {3{1'b1}})))) & {1{1'b1}}))))) != 0)
);

bind acg_ibc_intake acg_tb_power_probe_site #(
    .LABEL("asm_data_r[1535:1408]"),
    .BITS ($bits(asm_data_r) == 2048 ? 128 : 0)
) u_power_probe_73 (
    .i_clk(i_clk),
    .i_enable(((((old_continues & ((beat_lanes >> ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd3 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) || ((!((old_continues & ((beat_lanes >> ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd3 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) && ((new_opens & ((beat_lanes >> (5'h10 + ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd3 >> 32'h0) & {3{1'b1}})))) & {1{1'b1}}))))) != 0)
);

bind acg_ibc_intake acg_tb_power_probe_site #(
    .LABEL("asm_data_r[1663:1536]"),
    .BITS ($bits(asm_data_r) == 2048 ? 128 : 0)
) u_power_probe_74 (
    .i_clk(i_clk),
    .i_enable(((((old_continues & ((beat_lanes >> ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd4 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) || ((!((old_continues & ((beat_lanes >> ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd4 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) && ((new_opens & ((beat_lanes >> (5'h10 + ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd4 >> 32'h0) & {3{1'b1}})))) & {1{1'b1}}))))) != 0)
);

bind acg_ibc_intake acg_tb_power_probe_site #(
    .LABEL("asm_data_r[1791:1664]"),
    .BITS ($bits(asm_data_r) == 2048 ? 128 : 0)
) u_power_probe_75 (
    .i_clk(i_clk),
    .i_enable(((((old_continues & ((beat_lanes >> ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd5 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) || ((!((old_continues & ((beat_lanes >> ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd5 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) && ((new_opens & ((beat_lanes >> (5'h10 + ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd5 >> 32'h0) & {3{1'b1}})))) & {1{1'b1}}))))) != 0)
);

bind acg_ibc_intake acg_tb_power_probe_site #(
    .LABEL("asm_data_r[1919:1792]"),
    .BITS ($bits(asm_data_r) == 2048 ? 128 : 0)
) u_power_probe_76 (
    .i_clk(i_clk),
    .i_enable(((((old_continues & ((beat_lanes >> ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd6 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) || ((!((old_continues & ((beat_lanes >> ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd6 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) && ((new_opens & ((beat_lanes >> (5'h10 + ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd6 >> 32'h0) & {3{1'b1}})))) & {1{1'b1}}))))) != 0)
);

bind acg_ibc_intake acg_tb_power_probe_site #(
    .LABEL("asm_data_r[2047:1920]"),
    .BITS ($bits(asm_data_r) == 2048 ? 128 : 0)
) u_power_probe_77 (
    .i_clk(i_clk),
    .i_enable(((((old_continues & ((beat_lanes >> ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd7 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) || ((!((old_continues & ((beat_lanes >> ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd7 >> 32'h0) & {3{1'b1}}))) & {1{1'b1}})))) && ((new_opens & ((beat_lanes >> (5'h10 + ((((32'sd1 << 32'h3) >> 32'h0) & {4{1'b1}}) + ((32'sd7 >> 32'h0) & {3{1'b1}})))) & {1{1'b1}}))))) != 0)
);

bind acg_ibc_intake acg_tb_power_probe_site #(
    .LABEL("asm_mask_r[127:0]"),
    .BITS ($bits(asm_mask_r) == 256 ? 128 : 0)
) u_power_probe_78 (
    .i_clk(i_clk),
    .i_enable(((((old_continues & ((beat_mask_hit >> ((32'sd0 >> 32'h0) & {1{1'b1}})) & {1{1'b1}})))) || ((!((old_continues & ((beat_mask_hit >> ((32'sd0 >> 32'h0) & {1{1'b1}})) & {1{1'b1}})))) && ((new_opens & ((beat_mask_hit >> (2'h2 + ((32'sd0 >> 32'h0) & {1{1'b1}}))) & {1{1'b1}}))))) != 0)
);

bind acg_ibc_intake acg_tb_power_probe_site #(
    .LABEL("asm_mask_r[255:128]"),
    .BITS ($bits(asm_mask_r) == 256 ? 128 : 0)
) u_power_probe_79 (
    .i_clk(i_clk),
    .i_enable(((((old_continues & ((beat_mask_hit >> ((32'sd1 >> 32'h0) & {1{1'b1}})) & {1{1'b1}})))) || ((!((old_continues & ((beat_mask_hit >> ((32'sd1 >> 32'h0) & {1{1'b1}})) & {1{1'b1}})))) && ((new_opens & ((beat_mask_hit >> (2'h2 + ((32'sd1 >> 32'h0) & {1{1'b1}}))) & {1{1'b1}}))))) != 0)
);

bind acg_ibc_rsp acg_tb_power_probe_site #(
    .LABEL("c1_chunk_r"),
    .BITS ($bits(c1_chunk_r) == 128 ? 128 : 0)
) u_power_probe_80 (
    .i_clk   (i_clk),
    .i_enable(((((c0_go & ((c0_grant >> 2'h2) & {1{1'b1}}))))) != 0)
);

bind acg_ibc_rsp acg_tb_power_probe_site #(
    .LABEL("out_data_r"),
    .BITS ($bits(out_data_r) == 2048 ? 2048 : 0)
) u_power_probe_81 (
    .i_clk   (i_clk),
    .i_enable(((((out_load & ((rsp_hdr >> 32'h5d) & {1{1'b1}}))))) != 0)
);

bind acg_ibc_rsp acg_tb_power_probe_site #(
    .LABEL("out_hdr_r"),
    .BITS ($bits(out_hdr_r) == 128 ? 128 : 0)
) u_power_probe_82 (
    .i_clk   (i_clk),
    .i_enable((((out_load))) != 0)
);

bind acg_ibc_alu acg_tb_power_probe_site #(
    .LABEL("s1_opnd_r"),
    .BITS ($bits(s1_opnd_r) == 256 ? 256 : 0)
) u_power_probe_83 (
    .i_clk   (i_clk),
    .i_enable((((i_valid))) != 0)
);

bind acg_ibc_alu acg_tb_power_probe_site #(
    .LABEL("s1_orig_r"),
    .BITS ($bits(s1_orig_r) == 256 ? 256 : 0)
) u_power_probe_84 (
    .i_clk   (i_clk),
    .i_enable((((i_valid))) != 0)
);

bind acg_ibc_alu acg_tb_power_probe_site #(
    .LABEL("s2_result_r"),
    .BITS ($bits(s2_result_r) == 256 ? 256 : 0)
) u_power_probe_85 (
    .i_clk   (i_clk),
    .i_enable((((s1_valid_r))) != 0)
);

bind acg_ibc_rbuf acg_tb_power_probe_site #(
    .LABEL("in_data_r"),
    .BITS ($bits(in_data_r) == 1024 ? 1024 : 0)
) u_power_probe_86 (
    .i_clk   (i_clk),
    .i_enable((((i_r_valid))) != 0)
);

bind acg_ibc_fifo2 acg_tb_power_probe_site #(
    .LABEL("store_r[1167:0]"),
    .BITS ($bits(store_r) == 3504 ? 1168 : 0)
) u_power_probe_87 (
    .i_clk(i_clk),
    .i_enable(((((i_push_first)) && (((((32'h490 * wr_ptr_r) >> 32'h0) & {12{1'b1}})) == 0)) || (((i_push_second) && (i_push_first)) && (((((32'h490 * wr_next) >> 32'h0) & {12{1'b1}})) == 0)) || (((i_push_second) && (!(i_push_first))) && (((((32'h490 * wr_ptr_r) >> 32'h0) & {12{1'b1}})) == 0))) != 0)
);

bind acg_ibc_fifo2 acg_tb_power_probe_site #(
    .LABEL("store_r[2335:1168]"),
    .BITS ($bits(store_r) == 3504 ? 1168 : 0)
) u_power_probe_88 (
    .i_clk(i_clk),
    .i_enable(((((i_push_first)) && (((((32'h490 * wr_ptr_r) >> 32'h0) & {12{1'b1}})) == 1168)) || (((i_push_second) && (i_push_first)) && (((((32'h490 * wr_next) >> 32'h0) & {12{1'b1}})) == 1168)) || (((i_push_second) && (!(i_push_first))) && (((((32'h490 * wr_ptr_r) >> 32'h0) & {12{1'b1}})) == 1168))) != 0)
);

bind acg_ibc_fifo2 acg_tb_power_probe_site #(
    .LABEL("store_r[3503:2336]"),
    .BITS ($bits(store_r) == 3504 ? 1168 : 0)
) u_power_probe_89 (
    .i_clk(i_clk),
    .i_enable(((((i_push_first)) && (((((32'h490 * wr_ptr_r) >> 32'h0) & {12{1'b1}})) == 2336)) || (((i_push_second) && (i_push_first)) && (((((32'h490 * wr_next) >> 32'h0) & {12{1'b1}})) == 2336)) || (((i_push_second) && (!(i_push_first))) && (((((32'h490 * wr_ptr_r) >> 32'h0) & {12{1'b1}})) == 2336))) != 0)
);

bind acg_ibc_fifo2 acg_tb_power_probe_site #(
    .LABEL("store_r[1023:0]"),
    .BITS ($bits(store_r) == 4096 ? 1024 : 0)
) u_power_probe_90 (
    .i_clk(i_clk),
    .i_enable(((((i_push_first)) && (((((wr_ptr_r << 32'ha) >> 32'h0) & {12{1'b1}})) == 0)) || (((i_push_second) && (i_push_first)) && (((((wr_next << 32'ha) >> 32'h0) & {12{1'b1}})) == 0)) || (((i_push_second) && (!(i_push_first))) && (((((wr_ptr_r << 32'ha) >> 32'h0) & {12{1'b1}})) == 0))) != 0)
);

bind acg_ibc_fifo2 acg_tb_power_probe_site #(
    .LABEL("store_r[2047:1024]"),
    .BITS ($bits(store_r) == 4096 ? 1024 : 0)
) u_power_probe_91 (
    .i_clk(i_clk),
    .i_enable(((((i_push_first)) && (((((wr_ptr_r << 32'ha) >> 32'h0) & {12{1'b1}})) == 1024)) || (((i_push_second) && (i_push_first)) && (((((wr_next << 32'ha) >> 32'h0) & {12{1'b1}})) == 1024)) || (((i_push_second) && (!(i_push_first))) && (((((wr_ptr_r << 32'ha) >> 32'h0) & {12{1'b1}})) == 1024))) != 0)
);

bind acg_ibc_fifo2 acg_tb_power_probe_site #(
    .LABEL("store_r[3071:2048]"),
    .BITS ($bits(store_r) == 4096 ? 1024 : 0)
) u_power_probe_92 (
    .i_clk(i_clk),
    .i_enable(((((i_push_first)) && (((((wr_ptr_r << 32'ha) >> 32'h0) & {12{1'b1}})) == 2048)) || (((i_push_second) && (i_push_first)) && (((((wr_next << 32'ha) >> 32'h0) & {12{1'b1}})) == 2048)) || (((i_push_second) && (!(i_push_first))) && (((((wr_ptr_r << 32'ha) >> 32'h0) & {12{1'b1}})) == 2048))) != 0)
);

bind acg_ibc_fifo2 acg_tb_power_probe_site #(
    .LABEL("store_r[4095:3072]"),
    .BITS ($bits(store_r) == 4096 ? 1024 : 0)
) u_power_probe_93 (
    .i_clk(i_clk),
    .i_enable(((((i_push_first)) && (((((wr_ptr_r << 32'ha) >> 32'h0) & {12{1'b1}})) == 3072)) || (((i_push_second) && (i_push_first)) && (((((wr_next << 32'ha) >> 32'h0) & {12{1'b1}})) == 3072)) || (((i_push_second) && (!(i_push_first))) && (((((wr_ptr_r << 32'ha) >> 32'h0) & {12{1'b1}})) == 3072))) != 0)
);

bind acg_ibc_fifo2 acg_tb_power_probe_site #(
    .LABEL("store_r[128:0]"),
    .BITS ($bits(store_r) == 516 ? 129 : 0)
) u_power_probe_94 (
    .i_clk(i_clk),
    .i_enable(((((i_push_first)) && (((((32'h81 * wr_ptr_r) >> 32'h0) & {10{1'b1}})) == 0)) || (((i_push_second) && (i_push_first)) && (((((32'h81 * wr_next) >> 32'h0) & {10{1'b1}})) == 0)) || (((i_push_second) && (!(i_push_first))) && (((((32'h81 * wr_ptr_r) >> 32'h0) & {10{1'b1}})) == 0))) != 0)
);

bind acg_ibc_fifo2 acg_tb_power_probe_site #(
    .LABEL("store_r[257:129]"),
    .BITS ($bits(store_r) == 516 ? 129 : 0)
) u_power_probe_95 (
    .i_clk(i_clk),
    .i_enable(((((i_push_first)) && (((((32'h81 * wr_ptr_r) >> 32'h0) & {10{1'b1}})) == 129)) || (((i_push_second) && (i_push_first)) && (((((32'h81 * wr_next) >> 32'h0) & {10{1'b1}})) == 129)) || (((i_push_second) && (!(i_push_first))) && (((((32'h81 * wr_ptr_r) >> 32'h0) & {10{1'b1}})) == 129))) != 0)
);

bind acg_ibc_fifo2 acg_tb_power_probe_site #(
    .LABEL("store_r[386:258]"),
    .BITS ($bits(store_r) == 516 ? 129 : 0)
) u_power_probe_96 (
    .i_clk(i_clk),
    .i_enable(((((i_push_first)) && (((((32'h81 * wr_ptr_r) >> 32'h0) & {10{1'b1}})) == 258)) || (((i_push_second) && (i_push_first)) && (((((32'h81 * wr_next) >> 32'h0) & {10{1'b1}})) == 258)) || (((i_push_second) && (!(i_push_first))) && (((((32'h81 * wr_ptr_r) >> 32'h0) & {10{1'b1}})) == 258))) != 0)
);

bind acg_ibc_fifo2 acg_tb_power_probe_site #(
    .LABEL("store_r[515:387]"),
    .BITS ($bits(store_r) == 516 ? 129 : 0)
) u_power_probe_97 (
    .i_clk(i_clk),
    .i_enable(((((i_push_first)) && (((((32'h81 * wr_ptr_r) >> 32'h0) & {10{1'b1}})) == 387)) || (((i_push_second) && (i_push_first)) && (((((32'h81 * wr_next) >> 32'h0) & {10{1'b1}})) == 387)) || (((i_push_second) && (!(i_push_first))) && (((((32'h81 * wr_ptr_r) >> 32'h0) & {10{1'b1}})) == 387))) != 0)
);

bind acg_fifo acg_tb_power_probe_site #(
    .LABEL("store_r[909:0]"),
    .BITS ($bits(store_r) == 1820 ? 910 : 0)
) u_power_probe_98 (
    .i_clk   (i_clk),
    .i_enable(((((push)) && (((((32'h38e * wr_ptr_r) >> 32'h0) & {11{1'b1}})) == 0))) != 0)
);

bind acg_fifo acg_tb_power_probe_site #(
    .LABEL("store_r[1819:910]"),
    .BITS ($bits(store_r) == 1820 ? 910 : 0)
) u_power_probe_99 (
    .i_clk   (i_clk),
    .i_enable(((((push)) && (((((32'h38e * wr_ptr_r) >> 32'h0) & {11{1'b1}})) == 910))) != 0)
);
