module acg_ibc_alu
  import acg_pkg::*;
  import acg_ibc_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  logic [SLOT_IDX_W-1:0] i_slot,
    input  logic [     WIN_W-1:0] i_orig,
    input  logic [     WIN_W-1:0] i_opnd,
    input  logic [AXI_ATOP_W-1:0] i_atop,
    input  logic [AXI_SIZE_W-1:0] i_size,
    input  logic [           4:0] i_offset,
    output logic                  o_valid,
    output logic [SLOT_IDX_W-1:0] o_slot,
    output logic [     WIN_W-1:0] o_result,
    output logic [ WIN_BYTES-1:0] o_strb,
    output logic                  o_write
);

  localparam int unsigned OPER_W = 64;
  localparam int unsigned OPER_BYTES = OPER_W / 8;

  function automatic logic [OPER_W-1:0] byte_reverse(input logic [OPER_W-1:0] value);
    logic [OPER_W-1:0] result;
    for (int unsigned i = 0; i < OPER_BYTES; i++) begin
      result[8*i+:8] = value[8*(OPER_BYTES-1-i)+:8];
    end
    return result;
  endfunction

  // stage 1 registers
  logic                  s1_valid_r;
  logic [SLOT_IDX_W-1:0] s1_slot_r;
  logic [    OPER_W-1:0] s1_a_r;
  logic [    OPER_W-1:0] s1_b_r;
  logic [           2:0] s1_op_r;
  logic                  s1_swap_r;
  logic                  s1_compare_r;
  logic                  s1_big_r;
  logic [           2:0] s1_shift_le_r;
  logic [           2:0] s1_byte_r;
  logic [           1:0] s1_lane_r;
  logic                  s1_equal_r;
  logic [ WIN_BYTES-1:0] s1_strb_r;
  logic [ WIN_BYTES-1:0] s1_half_strb_r;
  logic [     WIN_W-1:0] s1_orig_r;
  logic [     WIN_W-1:0] s1_opnd_r;
  logic [           4:0] s1_half_r;

  // stage 1 justifies the operands to the top of 64 bits, so one adder and comparator in stage 2
  // serve every size
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      logic [1:0] lane;
      logic [2:0] byte_ofs;
      logic [3:0] bytes;
      logic [2:0] shift_le;
      logic big;
      logic [OPER_W-1:0] a;
      logic [OPER_W-1:0] b;
      logic [OPER_W-1:0] keep;
      logic [WIN_BYTES-1:0] half_strb;
      logic [WIN_BYTES-1:0] equal_bytes;
      logic [4:0] half;

      lane = i_offset[4:3];
      byte_ofs = i_offset[2:0];
      bytes = (i_size <= 3'd3) ? 4'd1 << i_size : 4'd8;
      shift_le = 3'(4'd8 - 4'(byte_ofs) - bytes);
      big      = i_atop[3] &&
          (atop_kind_e'(i_atop[5:4]) == ATOP_STORE || atop_kind_e'(i_atop[5:4]) == ATOP_LOAD);
      a = i_orig[OPER_W*lane+:OPER_W];
      b = i_opnd[OPER_W*lane+:OPER_W];
      keep = ~(OPER_W'(0)) << (OPER_W - 8 * bytes);
      if (big) begin
        a = byte_reverse(a) << (8 * byte_ofs);
        b = byte_reverse(b) << (8 * byte_ofs);
      end else begin
        a = a << (8 * shift_le);
        b = b << (8 * shift_le);
      end
      a         = a & keep;
      b         = b & keep;

      half      = (i_size != 3'd0) ? 5'd1 << (i_size - 1'b1) : 5'd0;
      half_strb = ((WIN_BYTES'(1) << half) - 1'b1) << i_offset;
      for (int unsigned i = 0; i < WIN_BYTES; i++) begin
        equal_bytes[i] = (i_orig[8*i+:8] == i_opnd[8*i+:8]) || !half_strb[i];
      end

      s1_slot_r      <= i_slot;
      s1_a_r         <= a;
      s1_b_r         <= b;
      s1_op_r        <= i_atop[2:0];
      s1_swap_r      <= (i_atop == ATOP_SWAP);
      s1_compare_r   <= (i_atop == ATOP_COMPARE);
      s1_big_r       <= big;
      s1_shift_le_r  <= shift_le;
      s1_byte_r      <= byte_ofs;
      s1_lane_r      <= lane;
      s1_equal_r     <= &equal_bytes;
      s1_strb_r      <= ((WIN_BYTES'(1) << bytes) - 1'b1) << i_offset;
      s1_half_strb_r <= half_strb;
      s1_orig_r      <= i_orig;
      s1_opnd_r      <= i_opnd;
      s1_half_r      <= half;
    end
  end

  // stage 2 registers
  logic                  s2_valid_r;
  logic [SLOT_IDX_W-1:0] s2_slot_r;
  logic [     WIN_W-1:0] s2_result_r;
  logic [ WIN_BYTES-1:0] s2_strb_r;
  logic                  s2_write_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_valid_r <= 1'b0;
    else s2_valid_r <= s1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      logic [OPER_W-1:0] value;
      logic [OPER_W-1:0] placed;
      logic [OPER_W-1:0] sum;
      logic unsigned_less;
      logic signed_less;
      logic [WIN_W-1:0] result;

      sum           = s1_a_r + s1_b_r;
      unsigned_less = s1_a_r < s1_b_r;
      signed_less   = $signed(s1_a_r) < $signed(s1_b_r);
      if (s1_swap_r) value = s1_b_r;
      else begin
        case (atomic_op_e'(s1_op_r))
          AOP_ADD:  value = sum;
          AOP_CLR:  value = s1_a_r & ~s1_b_r;
          AOP_EOR:  value = s1_a_r ^ s1_b_r;
          AOP_SET:  value = s1_a_r | s1_b_r;
          AOP_SMAX: value = signed_less ? s1_b_r : s1_a_r;
          AOP_SMIN: value = signed_less ? s1_a_r : s1_b_r;
          AOP_UMAX: value = unsigned_less ? s1_b_r : s1_a_r;
          default:  value = unsigned_less ? s1_a_r : s1_b_r;
        endcase
      end
      if (s1_big_r) placed = byte_reverse(value >> (8 * s1_byte_r));
      else placed = value >> (8 * s1_shift_le_r);

      result = s1_orig_r;
      if (s1_compare_r) begin
        // the swap value sits in the other half of the operand window
        for (int unsigned i = 0; i < WIN_BYTES; i++) begin
          result[8*i+:8] = s1_opnd_r[8*(i^32'(s1_half_r))+:8];
        end
      end else begin
        result[OPER_W*s1_lane_r+:OPER_W] = placed;
      end

      s2_slot_r   <= s1_slot_r;
      s2_result_r <= result;
      s2_strb_r   <= s1_compare_r ? s1_half_strb_r : s1_strb_r;
      s2_write_r  <= !s1_compare_r || s1_equal_r;
    end
  end

  assign o_valid  = s2_valid_r;
  assign o_slot   = s2_slot_r;
  assign o_result = s2_result_r;
  assign o_strb   = s2_strb_r;
  assign o_write  = s2_write_r;

endmodule
