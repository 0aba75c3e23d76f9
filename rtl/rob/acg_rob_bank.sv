module acg_rob_bank
  import acg_pkg::*;
  import acg_rob_pkg::*;
#(
    parameter int unsigned STAGE_DEPTH = 3,
    localparam int unsigned INPUTS = 2,
    localparam int unsigned PTR_W = $clog2(STAGE_DEPTH),
    localparam int unsigned COUNT_W = $clog2(STAGE_DEPTH + 1)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic        [       INPUTS-1:0] i_write_valid,
    input  word_write_t [       INPUTS-1:0] i_write,
    input  logic                            i_write_intent,
    input  logic                            i_clear_valid,
    input  logic        [ROB_GRANULE_W-1:0] i_clear_granule,
    input  logic        [ROB_GRANULE_W-1:0] i_lookup_granule,
    output logic                            o_lookup_valid,
    output logic                            o_busy,
    output logic                            o_empty,
    input  logic                            i_read_valid,
    input  logic        [ROB_GRANULE_W-1:0] i_read_granule,
    output logic        [       BEAT_W-1:0] o_rdata
);

  word_write_t stage_r[STAGE_DEPTH];
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [ROB_GRANULES-1:0] word_valid_r;
  logic [INPUTS-1:0] push;
  logic [INPUTS-1:0][PTR_W-1:0] push_addr;
  logic [COUNT_W-1:0] pushes;
  logic write_now;
  logic pop;
  word_write_t write_word;

  function automatic logic [PTR_W-1:0] ptr_add(input logic [PTR_W-1:0] ptr,
                                               input logic [COUNT_W-1:0] step);
    logic [PTR_W:0] sum;
    sum = (PTR_W + 1)'(ptr) + (PTR_W + 1)'(step);
    if (sum >= (PTR_W + 1)'(STAGE_DEPTH)) sum = sum - (PTR_W + 1)'(STAGE_DEPTH);
    return PTR_W'(sum);
  endfunction

  assign o_busy         = (count_r != '0) || i_write_intent;
  assign o_empty        = (count_r == '0);
  assign o_lookup_valid = word_valid_r[i_lookup_granule];

  // staged writes go first; an empty stage passes input 0 straight to the RAM
  always_comb begin
    push       = i_write_valid;
    pop        = 1'b0;
    write_now  = 1'b0;
    write_word = i_write[0];
    if (count_r != '0) begin
      pop        = 1'b1;
      write_now  = 1'b1;
      write_word = stage_r[rd_ptr_r];
    end else if (i_write_valid[0]) begin
      push[0]   = 1'b0;
      write_now = 1'b1;
    end else if (i_write_valid[1]) begin
      push[1]    = 1'b0;
      write_now  = 1'b1;
      write_word = i_write[1];
    end
    pushes = '0;
    for (int unsigned input_idx = 0; input_idx < INPUTS; input_idx++) begin
      push_addr[input_idx] = ptr_add(wr_ptr_r, pushes);
      pushes               = pushes + COUNT_W'(push[input_idx]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r     <= '0;
      wr_ptr_r     <= '0;
      count_r      <= '0;
      word_valid_r <= '0;
    end else begin
      if (pop) rd_ptr_r <= ptr_add(rd_ptr_r, COUNT_W'(1));
      wr_ptr_r <= ptr_add(wr_ptr_r, pushes);
      count_r  <= count_r + pushes - COUNT_W'(pop);
      if (write_now) word_valid_r[write_word.granule] <= 1'b1;
      if (i_clear_valid) word_valid_r[i_clear_granule] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned input_idx = 0; input_idx < INPUTS; input_idx++) begin
      if (push[input_idx]) stage_r[push_addr[input_idx]] <= i_write[input_idx];
    end
  end

  acg_ram_sp #(
      .DEPTH (ROB_GRANULES),
      .WIDTH (BEAT_W),
      .GROUPS(LANES_PER_WORD)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (write_now || i_read_valid),
      .i_we   (write_now),
      .i_wmask(write_word.mask),
      .i_addr (write_now ? write_word.granule : i_read_granule),
      .i_wdata(write_word.data),
      .o_rdata(o_rdata)
  );

`ifndef SYNTHESIS
  a_stage_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) + 32'(pushes) - 32'(pop) <= STAGE_DEPTH);
  a_read_idle_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_valid |-> !o_busy);
  a_intent_covers_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_write_valid != '0) |-> i_write_intent);
  a_clear_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear_valid && write_now |-> write_word.granule != i_clear_granule);
`endif

endmodule
