module acg_csr_log
  import acg_pkg::*;
#(
    localparam int unsigned WORD_W  = 32,
    localparam int unsigned COUNT_W = 16
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  err_report_t              i_report,
    input  logic                     i_second,
    input  logic                     i_clear,
    output logic        [WORD_W-1:0] o_info,
    output logic        [SLOT_W-1:0] o_data
);

  logic [ERR_CAUSE_W-1:0] cause_r;
  logic [FLIT_SLOT_W-1:0] slot_r;
  logic [    COUNT_W-1:0] count_r;
  logic [     SLOT_W-1:0] data_r;
  logic                   empty;
  logic                   capture;
  logic [    COUNT_W-1:0] step;
  logic [      COUNT_W:0] sum;

  // The log is empty while its count is zero, because a cause of zero is legal in some classes.
  assign empty   = (count_r == '0);
  assign capture = i_report.valid && (empty || i_clear);

  // first report
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cause_r <= '0;
      slot_r  <= '0;
    end else if (capture) begin
      cause_r <= i_report.cause;
      slot_r  <= i_report.slot;
    end else if (i_clear) begin
      cause_r <= '0;
      slot_r  <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) data_r <= '0;
    else if (capture) data_r <= i_report.data;
    else if (i_clear) data_r <= '0;
  end

  // report count, two when a second report shares the cycle
  assign step = COUNT_W'(i_report.valid) + COUNT_W'(i_report.valid && i_second);
  assign sum  = {1'b0, count_r} + {1'b0, step};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) count_r <= '0;
    else if (i_clear) count_r <= step;
    else if (sum[COUNT_W]) count_r <= '1;
    else count_r <= sum[COUNT_W-1:0];
  end

  assign o_info = {count_r, 4'b0000, slot_r, 4'b0000, cause_r};
  assign o_data = data_r;

`ifndef SYNTHESIS
  a_first_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !empty && !i_clear |=> $stable(
      data_r
  ) && $stable(
      cause_r
  ) && $stable(
      slot_r
  ));
  a_count_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r == '1) && !i_clear |=> count_r == '1);
  a_count_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_report.valid && !i_clear && !sum[COUNT_W] |=> count_r == $past(
      count_r
  ) + $past(
      step
  ));
  a_second_with_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_second |-> i_report.valid);
  a_empty_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      empty |-> (data_r == '0) && (cause_r == '0) && (slot_r == '0));
`endif

endmodule
