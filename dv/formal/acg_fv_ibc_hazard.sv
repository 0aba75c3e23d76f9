module acg_fv_ibc_hazard
  import acg_ibc_pkg::*;
#(
    parameter  int unsigned ENTRIES  = 4,
    parameter  int unsigned TAG_BITS = 3,
    localparam int unsigned INDEX_W  = $clog2(ENTRIES)
) (
    input logic                    i_clk,
    input logic                    rst_n,
    input logic     [TAG_BITS-1:0] lookup,
    input logic                    insert,
    input logic     [ INDEX_W-1:0] insert_idx,
    input hz_kind_e                insert_kind,
    input logic     [TAG_BITS-1:0] insert_tag,
    input logic                    remove,
    input logic     [ INDEX_W-1:0] remove_idx,
    input logic                    track
);

  logic write_busy;
  logic atomic_busy;

  acg_ibc_hazard #(
      .ENTRIES (ENTRIES),
      .TAG_BITS(TAG_BITS)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_lookup     (lookup),
      .o_write_busy (write_busy),
      .o_atomic_busy(atomic_busy),
      .i_insert     (insert),
      .i_insert_idx (insert_idx),
      .i_insert_kind(insert_kind),
      .i_insert_tag (insert_tag),
      .i_remove     (remove),
      .i_remove_idx (remove_idx)
  );

  // entries in flight, as the scheduler sees them
  logic               first_r = 1'b1;
  logic [ENTRIES-1:0] busy_r;

  always_comb begin
    if (first_r) assume (!rst_n);
    if (insert) assume (!busy_r[insert_idx] && (insert_kind inside {HZ_WRITE, HZ_ATOMIC}));
    if (remove) assume (busy_r[remove_idx]);
    if (insert && remove) assume (insert_idx != remove_idx);
  end

  // one write or atomic followed from issue to completion
  logic                    tracking_r;
  logic     [ INDEX_W-1:0] track_idx_r;
  logic     [TAG_BITS-1:0] track_tag_r;
  hz_kind_e                track_kind_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!rst_n) begin
      busy_r     <= '0;
      tracking_r <= 1'b0;
    end else begin
      if (remove) busy_r[remove_idx] <= 1'b0;
      if (insert) busy_r[insert_idx] <= 1'b1;
      if (tracking_r && remove && (remove_idx == track_idx_r)) begin
        tracking_r <= 1'b0;
      end else if (!tracking_r && track && insert) begin
        tracking_r   <= 1'b1;
        track_idx_r  <= insert_idx;
        track_tag_r  <= insert_tag;
        track_kind_r <= insert_kind;
      end
    end
  end

  // a request to the block of a write or atomic in flight sees it, and nothing else is busy
  always_comb begin
    if (!first_r && rst_n) begin
      if (tracking_r && (lookup == track_tag_r)) begin
        assert (track_kind_r == HZ_WRITE ? write_busy : atomic_busy);
      end
      if (write_busy || atomic_busy) assert (busy_r != '0);
      assert ((u_dut.write_valid_r | u_dut.atomic_valid_r) == busy_r);
      assert ((u_dut.write_valid_r & u_dut.atomic_valid_r) == '0);
      if (tracking_r) begin
        assert (busy_r[track_idx_r]);
        assert (u_dut.tag_r[track_idx_r] == track_tag_r);
        assert (track_kind_r == HZ_WRITE ? u_dut.write_valid_r[track_idx_r] :
                u_dut.atomic_valid_r[track_idx_r]);
      end
    end
  end

endmodule
