module acg_skid #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             out_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic             skid_valid_r;
  logic [WIDTH-1:0] skid_data_r;
  logic             out_load;
  logic             skid_load;

  // registered ready; the skid entry catches the beat accepted while the output stalls
  assign o_ready = !skid_valid_r;
  assign o_valid = out_valid_r;
  assign o_data = out_data_r;
  assign out_load = !out_valid_r || i_ready;
  assign skid_load = i_valid && o_ready && !out_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (out_load) out_valid_r <= skid_valid_r || i_valid;
      if (out_load) skid_valid_r <= 1'b0;
      else if (skid_load) skid_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load && (skid_valid_r || i_valid)) out_data_r <= skid_valid_r ? skid_data_r : i_data;
    if (skid_load) skid_data_r <= i_data;
  end

`ifndef SYNTHESIS
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(o_data));
`endif

endmodule
