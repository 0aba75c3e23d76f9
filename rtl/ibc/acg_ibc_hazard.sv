module acg_ibc_hazard
  import acg_pkg::*;
  import acg_ibc_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic     [BLOCK_TAG_W-1:0] i_lookup,
    output logic                       o_write_busy,
    output logic                       o_atomic_busy,
    input  logic                       i_insert,
    input  logic     [      IRT_W-1:0] i_insert_idx,
    input  hz_kind_e                   i_insert_kind,
    input  logic     [BLOCK_TAG_W-1:0] i_insert_tag,
    input  logic                       i_remove,
    input  logic     [      IRT_W-1:0] i_remove_idx
);

  // one block tag per issued-request entry, where a tag collision only delays a request
  logic [IBC_IRT_ENTRIES-1:0]                  write_valid_r;
  logic [IBC_IRT_ENTRIES-1:0]                  atomic_valid_r;
  logic [IBC_IRT_ENTRIES-1:0][BLOCK_TAG_W-1:0] tag_r;
  logic [IBC_IRT_ENTRIES-1:0]                  match;

  always_comb begin
    for (int unsigned idx = 0; idx < IBC_IRT_ENTRIES; idx++) begin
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
`endif

endmodule
