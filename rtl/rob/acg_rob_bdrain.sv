module acg_rob_bdrain
  import acg_pkg::*;
  import acg_rob_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 4,
    parameter int unsigned RELEASE_DEPTH = 4,
    localparam int unsigned ID_W = AXI_ID_MAX_W,
    localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1),
    localparam int unsigned RELEASE_COUNT_W = $clog2(RELEASE_DEPTH + 1)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_alloc_valid,
    input  logic [          TAG_W-1:0] i_alloc_tag,
    input  logic [           ID_W-1:0] i_alloc_id,
    input  logic                       i_alloc_last_piece,
    input  logic [          GEN_W-1:0] i_alloc_gen,
    input  logic                       i_alloc_local_err,
    input  logic [     AXI_RESP_W-1:0] i_alloc_local_resp,
    input  logic                       i_ready_valid,
    input  logic [          TAG_W-1:0] i_ready_tag,
    output logic                       o_pick,
    output logic                       o_retire_valid,
    output logic [           ID_W-1:0] o_retire_id,
    output logic [          TAG_W-1:0] o_retire_tag,
    output logic [          GEN_W-1:0] o_retire_gen,
    input  logic [     AXI_RESP_W-1:0] i_lookup_resp,
    input  logic [RELEASE_COUNT_W-1:0] i_release_count,
    output logic                       o_s_bvalid,
    output logic [           ID_W-1:0] o_s_bid,
    output logic [     AXI_RESP_W-1:0] o_s_bresp,
    input  logic                       i_s_bready
);

  typedef struct packed {
    logic [ID_W-1:0]       id;
    logic [AXI_RESP_W-1:0] resp;
  } b_rsp_t;

  // static fields of a write piece
  typedef struct packed {
    logic [ID_W-1:0]       id;
    logic                  last_piece;
    logic [GEN_W-1:0]      gen;
    logic                  local_err;
    logic [AXI_RESP_W-1:0] local_resp;
  } b_piece_t;

  b_piece_t alloc_piece;
  b_piece_t piece_rdata;
  logic write_valid_r;
  logic [TAG_W-1:0] write_tag_r;
  b_piece_t write_piece_r;
  logic bypass_r;
  b_piece_t bypass_piece_r;
  b_piece_t piece;
  logic [ID_W-1:0] lookup_id;
  logic lookup_last_piece;
  logic [AXI_RESP_W-1:0] piece_resp;

  logic fetch_valid_r;
  logic [TAG_W-1:0] fetch_tag_r;
  logic [NUM_IDS-1:0][AXI_RESP_W-1:0] worst_r;
  logic [NUM_IDS-1:0] worst_valid_r;
  logic [AXI_RESP_W-1:0] burst_resp;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_ready;
  logic send;
  b_rsp_t b_in;
  b_rsp_t b_head;

  assign o_pick = i_ready_valid &&
      ((32'(out_count) + 32'(fetch_valid_r)) < OUT_DEPTH) &&
      ((32'(i_release_count) + 32'(fetch_valid_r)) < RELEASE_DEPTH);

  assign alloc_piece = '{
          id: i_alloc_id,
          last_piece: i_alloc_last_piece,
          gen: i_alloc_gen,
          local_err: i_alloc_local_err,
          local_resp: i_alloc_local_resp
      };

  // the piece is written a cycle after its allocation to keep load off the allocation bus, so a
  // pick in the cycle of that write takes the word from the write register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
      bypass_r      <= 1'b0;
    end else begin
      write_valid_r <= i_alloc_valid;
      if (o_pick) bypass_r <= write_valid_r && (write_tag_r == i_ready_tag);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      write_tag_r   <= i_alloc_tag;
      write_piece_r <= alloc_piece;
    end
    if (o_pick) bypass_piece_r <= write_piece_r;
  end

  acg_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH($bits(b_piece_t))
  ) u_piece (
      .i_clk  (i_clk),
      .i_ren  (o_pick),
      .i_raddr(i_ready_tag),
      .o_rdata(piece_rdata),
      .i_wen  (write_valid_r),
      .i_waddr(write_tag_r),
      .i_wdata(write_piece_r)
  );

  assign piece = bypass_r ? bypass_piece_r : piece_rdata;
  assign lookup_id = piece.id;
  assign lookup_last_piece = piece.last_piece;
  assign o_retire_valid = fetch_valid_r;
  assign o_retire_id = lookup_id;
  assign o_retire_tag = fetch_tag_r;
  assign o_retire_gen = piece.gen;
  assign piece_resp = piece.local_err ? piece.local_resp : i_lookup_resp;

  // worst status over the pieces of a burst
  assign burst_resp = worst_valid_r[lookup_id] ? worse_resp(
      worst_r[lookup_id], piece_resp
  ) : piece_resp;
  assign send = fetch_valid_r && lookup_last_piece;
  assign b_in.id = lookup_id;
  assign b_in.resp = burst_resp;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
      worst_valid_r <= '0;
    end else begin
      fetch_valid_r <= o_pick;
      if (fetch_valid_r) worst_valid_r[lookup_id] <= !lookup_last_piece;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_pick) fetch_tag_r <= i_ready_tag;
    if (fetch_valid_r) worst_r[lookup_id] <= burst_resp;
  end

  acg_fifo #(
      .WIDTH($bits(b_rsp_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(send),
      .o_ready(out_ready),
      .i_data (b_in),
      .o_valid(o_s_bvalid),
      .i_ready(i_s_bready),
      .o_data (b_head),
      .o_count(out_count)
  );

  assign o_s_bid   = b_head.id;
  assign o_s_bresp = b_head.resp;

`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send |-> out_ready);
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_bvalid && !i_s_bready |=> o_s_bvalid && $stable(
      {o_s_bid, o_s_bresp}
  ));
`endif

endmodule
