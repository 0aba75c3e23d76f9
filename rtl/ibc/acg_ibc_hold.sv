module acg_ibc_hold
  import acg_pkg::*;
  import acg_ibc_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  hold_limit_t [  NUM_SOURCES-1:0] i_hold_limit,
    input  logic                            i_alloc,
    input  logic        [        SRC_W-1:0] i_alloc_src,
    input  logic                            i_alloc_data,
    input  logic        [IBC_GRANULE_W-1:0] i_alloc_granule,
    input  logic                            i_hdr_release,
    input  logic        [        SRC_W-1:0] i_hdr_release_src,
    input  logic                            i_gran_release,
    input  logic        [IBC_GRANULE_W-1:0] i_gran_release_idx,
    output logic                            o_excess
);

  localparam int unsigned HDR_COUNT_W = $clog2(IBC_HDR_ENTRIES + 1);
  localparam int unsigned GRAN_COUNT_W = $clog2(IBC_GRANULES + 1);

  logic [IBC_GRANULES-1:0][SRC_W-1:0] owner_r;
  logic [NUM_SOURCES-1:0][HDR_COUNT_W-1:0] hdr_held_r;
  logic [NUM_SOURCES-1:0][GRAN_COUNT_W-1:0] gran_held_r;
  logic [SRC_W-1:0] gran_release_src;
  logic gran_alloc;

  logic check_r;
  logic [SRC_W-1:0] check_src_r;
  logic check_data_r;
  logic hdr_over;
  logic gran_over;
  logic excess_r;

  assign gran_alloc       = i_alloc && i_alloc_data;
  assign gran_release_src = owner_r[i_gran_release_idx];

  always_ff @(posedge i_clk) begin
    if (gran_alloc) owner_r[i_alloc_granule] <= i_alloc_src;
  end

  // held counts per source
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_held_r  <= '0;
      gran_held_r <= '0;
    end else begin
      for (int unsigned src = 0; src < NUM_SOURCES; src++) begin
        logic hdr_up;
        logic hdr_down;
        logic gran_up;
        logic gran_down;
        hdr_up    = i_alloc && (i_alloc_src == SRC_W'(src));
        hdr_down  = i_hdr_release && (i_hdr_release_src == SRC_W'(src));
        gran_up   = gran_alloc && (i_alloc_src == SRC_W'(src));
        gran_down = i_gran_release && (gran_release_src == SRC_W'(src));
        if (hdr_up && !hdr_down) hdr_held_r[src] <= hdr_held_r[src] + 1'b1;
        else if (hdr_down && !hdr_up) hdr_held_r[src] <= hdr_held_r[src] - 1'b1;
        if (gran_up && !gran_down) gran_held_r[src] <= gran_held_r[src] + 1'b1;
        else if (gran_down && !gran_up) gran_held_r[src] <= gran_held_r[src] - 1'b1;
      end
    end
  end

  // limit check, one cycle after arrival so that the counts include the new request
  assign hdr_over = hdr_held_r[check_src_r] > HDR_COUNT_W'(i_hold_limit[check_src_r].hdr);
  assign gran_over = check_data_r &&
      (gran_held_r[check_src_r] > GRAN_COUNT_W'(i_hold_limit[check_src_r].granule));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r  <= 1'b0;
      excess_r <= 1'b0;
    end else begin
      check_r  <= i_alloc;
      excess_r <= check_r && (hdr_over || gran_over);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      check_src_r  <= i_alloc_src;
      check_data_r <= i_alloc_data;
    end
  end

  assign o_excess = excess_r;

`ifndef SYNTHESIS
  a_hdr_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hdr_release |-> hdr_held_r[i_hdr_release_src] != '0);
  a_gran_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_gran_release |-> gran_held_r[gran_release_src] != '0);
  a_hdr_held_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc |-> hdr_held_r[i_alloc_src] < HDR_COUNT_W'(IBC_HDR_ENTRIES));
  a_gran_held_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gran_alloc |-> gran_held_r[i_alloc_src] < GRAN_COUNT_W'(IBC_GRANULES));
  c_hdr_over :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) check_r && hdr_over && !gran_over);
  c_gran_over :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) check_r && gran_over && !hdr_over);
`endif

endmodule
