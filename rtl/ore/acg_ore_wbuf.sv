module acg_ore_wbuf
  import acg_pkg::*;
  import acg_ore_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_piece_valid,
    output logic                            o_piece_ready,
    input  piece_t                          i_piece,
    input  logic                            i_wvalid,
    output logic                            o_wready,
    input  logic        [   AXI_DATA_W-1:0] i_wdata,
    input  logic        [   AXI_STRB_W-1:0] i_wstrb,
    input  logic                            i_wlast,
    output logic                            o_head_valid,
    output piece_t                          o_head,
    output logic                            o_head_has_mask,
    output logic        [BLOCK_BYTES*8-1:0] o_head_data,
    output logic        [  BLOCK_BYTES-1:0] o_head_strb,
    input  logic                            i_head_pop,
    output err_report_t                     o_wlast_report
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned BUF_W = 1;
  localparam int unsigned WORDS = BLOCK_BYTES / AXI_STRB_W;
  localparam int unsigned LANE_W = $clog2(AXI_STRB_W);

  logic        [    BUFFERS-1:0]                            busy_r;
  logic        [    BUFFERS-1:0]                            done_r;
  logic        [    BUFFERS-1:0]                            hole_r;
  piece_t      [    BUFFERS-1:0]                            desc_r;
  logic        [    BUFFERS-1:0][WORDS-1:0][AXI_DATA_W-1:0] data_r;
  logic        [    BUFFERS-1:0][WORDS-1:0][AXI_STRB_W-1:0] strb_r;
  logic        [      BUF_W-1:0]                            head_r;
  logic        [      BUF_W-1:0]                            tail_r;

  logic                                                     fill_valid_r;
  logic        [      BUF_W-1:0]                            fill_buf_r;
  logic        [BLOCK_OFS_W-1:0]                            fill_ofs_r;
  logic        [    BEATS_W-1:0]                            fill_left_r;
  logic        [ AXI_SIZE_W-1:0]                            fill_size_r;
  logic                                                     fill_local_r;
  logic                                                     fill_last_r;

  logic                                                     w_accept;
  logic                                                     fill_end;
  logic                                                     tail_free;
  logic                                                     load;
  logic                                                     write_en;
  logic        [BLOCK_OFS_W-1:0]                            size_mask;
  logic        [     LANE_W-1:0]                            lane_lo;
  logic        [     LANE_W-1:0]                            lane_hi;
  logic        [ AXI_STRB_W-1:0]                            lanes;
  logic                                                     word;
  logic        [BLOCK_OFS_W-1:0]                            ofs_nxt;
  logic                                                     beat_hole;
  logic                                                     wlast_bad;
  // only the request fields of the piece are reported
  /* verilator lint_off UNUSEDSIGNAL */
  piece_t                                                   fill_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  err_report_t                                              wlast_report_r;

  // handshakes
  assign o_wready      = fill_valid_r;
  assign w_accept      = i_wvalid && fill_valid_r;
  assign fill_end      = w_accept && (fill_left_r == BEATS_W'(1));
  assign tail_free     = !busy_r[tail_r] || (i_head_pop && (head_r == tail_r));
  assign o_piece_ready = (!fill_valid_r || fill_end) && tail_free;
  assign load          = i_piece_valid && o_piece_ready;
  assign write_en      = w_accept && !fill_local_r;

  // beat lanes
  assign size_mask     = ~(8'hFF << fill_size_r);
  assign lane_lo       = fill_ofs_r[LANE_W-1:0];
  assign lane_hi       = fill_ofs_r[LANE_W-1:0] | size_mask[LANE_W-1:0];
  assign lanes         = ({AXI_STRB_W{1'b1}} << lane_lo) & ({AXI_STRB_W{1'b1}} >> (~lane_hi));
  assign word          = fill_ofs_r[LANE_W];
  assign ofs_nxt       = (fill_ofs_r & ~size_mask) + size_mask + 1'b1;
  assign beat_hole     = |(lanes & ~i_wstrb);

  // fill state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid_r <= 1'b0;
    end else if (load) begin
      fill_valid_r <= 1'b1;
    end else if (fill_end) begin
      fill_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      fill_buf_r   <= tail_r;
      fill_ofs_r   <= i_piece.first_ofs;
      fill_left_r  <= i_piece.wbeats;
      fill_size_r  <= i_piece.size;
      fill_local_r <= i_piece.local_err;
      fill_last_r  <= i_piece.last_piece;
    end else if (w_accept) begin
      fill_ofs_r  <= ofs_nxt;
      fill_left_r <= fill_left_r - 1'b1;
    end
  end

  // buffer state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      done_r <= '0;
      hole_r <= '0;
      head_r <= '0;
      tail_r <= '0;
    end else begin
      if (w_accept) hole_r[fill_buf_r] <= hole_r[fill_buf_r] || beat_hole;
      if (fill_end) done_r[fill_buf_r] <= 1'b1;
      if (i_head_pop) begin
        busy_r[head_r] <= 1'b0;
        done_r[head_r] <= 1'b0;
        head_r         <= head_r + 1'b1;
      end
      if (load) begin
        busy_r[tail_r] <= 1'b1;
        done_r[tail_r] <= 1'b0;
        hole_r[tail_r] <= 1'b0;
        tail_r         <= tail_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) desc_r[tail_r] <= i_piece;
  end

  // byte merge
  always_ff @(posedge i_clk) begin
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      for (int lane = 0; lane < AXI_STRB_W; lane++) begin
        if (write_en && (fill_buf_r == BUF_W'(buffer)) && lanes[lane]) begin
          data_r[buffer][word][8*lane+:8] <= i_wdata[8*lane+:8];
        end
      end
    end
  end

  // strobes are cleared when a piece takes the buffer
  always_ff @(posedge i_clk) begin
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      if (load && (tail_r == BUF_W'(buffer))) begin
        strb_r[buffer] <= '0;
      end else if (write_en && (fill_buf_r == BUF_W'(buffer))) begin
        strb_r[buffer][word] <= (strb_r[buffer][word] & ~lanes) | (lanes & i_wstrb);
      end
    end
  end

  // W beats are counted by AWLEN, so a misplaced WLAST is only reported
  assign wlast_bad = w_accept && (i_wlast != ((fill_left_r == BEATS_W'(1)) && fill_last_r));
  assign fill_desc = desc_r[fill_buf_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wlast_report_r.valid <= 1'b0;
    else wlast_report_r.valid <= wlast_bad;
  end

  always_ff @(posedge i_clk) begin
    if (wlast_bad) begin
      wlast_report_r.cause <= PROTO_WLAST;
      wlast_report_r.slot <= '0;
      wlast_report_r.data <= axi_record(
          fill_desc.addr,
          fill_desc.id,
          fill_desc.len,
          fill_desc.size,
          fill_desc.burst,
          1'b1,
          fill_desc.atop,
          fill_left_r,
          i_wlast
      );
    end
  end

  assign o_wlast_report  = wlast_report_r;

  assign o_head_valid    = busy_r[head_r] && done_r[head_r];
  assign o_head          = desc_r[head_r];
  assign o_head_has_mask = hole_r[head_r];
  assign o_head_data     = data_r[head_r];
  assign o_head_strb     = strb_r[head_r];

`ifndef SYNTHESIS
  a_fill_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_valid_r |-> fill_left_r != '0);
  a_load_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> i_piece.wbeats != '0);
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_pop |-> o_head_valid);
  a_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (done_r & ~busy_r) == '0);
  a_fill_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_valid_r |-> busy_r[fill_buf_r] && !done_r[fill_buf_r]);
  a_fill_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_accept && !fill_end && !fill_local_r |-> ofs_nxt > fill_ofs_r);
`endif

endmodule
