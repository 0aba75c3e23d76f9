module acg_ibc_hazard
  import acg_pkg::*;
  import acg_ibc_pkg::*;
#(
    parameter  int unsigned ENTRIES  = IBC_IRT_ENTRIES,
    parameter  int unsigned TAG_BITS = BLOCK_TAG_W,
    localparam int unsigned INDEX_W  = $clog2(ENTRIES)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic     [TAG_BITS-1:0] i_lookup,
    output logic                    o_write_busy,
    output logic                    o_atomic_busy,
    input  logic                    i_insert,
    input  logic     [ INDEX_W-1:0] i_insert_idx,
    input  hz_kind_e                i_insert_kind,
    input  logic     [TAG_BITS-1:0] i_insert_tag,
    input  logic                    i_remove,
    input  logic     [ INDEX_W-1:0] i_remove_idx
);

  // one block tag per issued-request entry, where a tag collision only delays a request
  logic [ENTRIES-1:0]               write_valid_r;
  logic [ENTRIES-1:0]               atomic_valid_r;
  logic [ENTRIES-1:0][TAG_BITS-1:0] tag_r;
  logic [ENTRIES-1:0]               match;

  always_comb begin
    for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
      match[idx] = (tag_r[idx] == i_lookup);
    end
  end

  assign o_write_busy  = |(write_valid_r & match);
  assign o_atomic_busy = |(atomic_valid_r & match);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r  <= '0;
      atomic_valid_r <= '0;
    end else begin
      if (i_remove) begin
        write_valid_r[i_remove_idx]  <= 1'b0;
        atomic_valid_r[i_remove_idx] <= 1'b0;
      end
      if (i_insert) begin
        write_valid_r[i_insert_idx]  <= (i_insert_kind == HZ_WRITE);
        atomic_valid_r[i_insert_idx] <= (i_insert_kind == HZ_ATOMIC);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_insert) tag_r[i_insert_idx] <= i_insert_tag;
  end

`ifndef SYNTHESIS
  a_insert_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_insert |-> !write_valid_r[i_insert_idx] && !atomic_valid_r[i_insert_idx]);
  a_remove_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_remove |-> write_valid_r[i_remove_idx] || atomic_valid_r[i_remove_idx]);
  a_not_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (write_valid_r & atomic_valid_r) == '0);

  // an issued write or atomic stays visible to its block until it completes
  a_insert_visible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_insert |=> (tag_r[$past(
      i_insert_idx
  )] == $past(
      i_insert_tag
  )) && (write_valid_r[$past(
      i_insert_idx
  )] == ($past(
      i_insert_kind
  ) == HZ_WRITE)) && (atomic_valid_r[$past(
      i_insert_idx
  )] == ($past(
      i_insert_kind
  ) == HZ_ATOMIC)));
  a_remove_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_remove && !(i_insert && (i_insert_idx == i_remove_idx)) |=>
      !write_valid_r[$past(
      i_remove_idx
  )] && !atomic_valid_r[$past(
      i_remove_idx
  )]);
`endif

endmodule
