module acg_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [N-1:0]     i_req,
    input  logic             i_advance,
    output logic             o_valid,
    output logic [N-1:0]     o_grant,
    output logic [IDX_W-1:0] o_grant_idx
);

  // one-hot priority pointer; the grant moves past the winner on advance
  logic [N-1:0] prio_r;
  logic [2*N-1:0] double_req;
  logic [2*N-1:0] double_grant;
  logic [N-1:0] grant;

  assign double_req = {i_req, i_req};
  assign double_grant = double_req & ~(double_req - {{N{1'b0}}, prio_r});
  assign grant = double_grant[N-1:0] | double_grant[2*N-1:N];
  assign o_grant = grant;
  assign o_valid = |i_req;

  always_comb begin
    o_grant_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant[i]) o_grant_idx = IDX_W'(i);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) prio_r <= N'(1);
    else if (i_advance && o_valid) prio_r <= (N > 1) ? ((grant << 1) | (grant >> (N - 1))) : grant;
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~i_req) == '0);
  a_prio_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(prio_r));
`endif

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      f_prio_onehot : assert ((prio_r != '0) && ((prio_r & (prio_r - 1'b1)) == '0));
    end
  end
`endif

endmodule
