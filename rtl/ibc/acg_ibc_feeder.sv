module acg_ibc_feeder
  import acg_pkg::*;
  import acg_ibc_pkg::*;
#(
    parameter int unsigned W_DEPTH = 4
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_job_valid,
    input  job_t                                 i_job,
    output logic                                 o_job_ready,
    input  logic [              1:0]             i_read_free,
    output logic [              1:0]             o_read,
    output logic [IBC_GRANULE_W-1:0]             o_read_granule,
    input  logic [              1:0][BANK_W-1:0] i_read_data,
    output logic                                 o_gran_release,
    output logic [IBC_GRANULE_W-1:0]             o_gran_release_idx,
    output logic                                 o_credit_req_data,
    input  logic [      EPOCH_W-1:0]             i_epoch,
    output logic                                 o_opnd_valid,
    output logic [   SLOT_IDX_W-1:0]             o_opnd_slot,
    output logic [        WIN_W-1:0]             o_opnd_data,
    output logic [   SLOT_IDX_W-1:0]             o_wslot,
    input  logic [        WIN_W-1:0]             i_slot_window,
    input  logic [    WIN_BYTES-1:0]             i_slot_strb,
    input  logic [              1:0]             i_slot_pos,
    output logic                                 o_m_wvalid,
    input  logic                                 i_m_wready,
    output logic [   AXI_DATA_W-1:0]             o_m_wdata,
    output logic [   AXI_STRB_W-1:0]             o_m_wstrb,
    output logic                                 o_m_wlast
);

  localparam int unsigned JOB_DEPTH = 8;
  localparam int unsigned W_COUNT_W = $clog2(W_DEPTH + 1);
  localparam int unsigned TAIL_W = AXI_STRB_W + 1;
  localparam int unsigned WIN_PER_WORD = BEAT_BYTES / WIN_BYTES;

  if (W_DEPTH < 2) begin : g_depth_check
    $error("acg_ibc_feeder needs a W_DEPTH of at least 2");
  end

  typedef enum logic [1:0] {
    F_WRITE  = 2'd0,
    F_OPND   = 2'd1,
    F_ATOMIC = 2'd2
  } f1_kind_e;

  logic                               job_valid;
  job_t                               job;
  logic                               job_pop;
  logic     [$clog2(JOB_DEPTH+1)-1:0] job_count;
  logic                               word_started_r;
  logic                               word;
  logic                               two_words;
  logic     [                    1:0] f1_beats;
  logic     [            W_COUNT_W:0] w_used;
  logic                               room_one;
  logic                               room_two;
  logic                               dual;
  logic                               step;
  logic                               step_last;
  logic     [                    1:0] read_banks;
  logic                               credit_data_r;

  logic                               f1_valid_r;
  f1_kind_e                           f1_kind_r;
  logic                               f1_dual_r;
  logic                               f1_word_r;
  logic                               f1_last_r;
  logic                               f1_has_mask_r;
  logic     [        BLOCK_OFS_W-1:0] f1_start_r;
  logic     [        BLOCK_OFS_W-1:0] f1_stop_r;
  logic     [         SLOT_IDX_W-1:0] f1_slot_r;

  logic                               first_word;
  logic     [             BANK_W-1:0] first_read;
  logic                               w_push_first;
  logic                               w_push_second;
  logic     [         AXI_DATA_W-1:0] first_data;
  logic     [             TAIL_W-1:0] first_tail;
  logic     [         AXI_DATA_W-1:0] second_data;
  logic     [             TAIL_W-1:0] second_tail;
  logic     [             TAIL_W-1:0] w_tail;
  logic                               tail_valid;
  logic     [          W_COUNT_W-1:0] w_count;
  logic     [          W_COUNT_W-1:0] tail_count;

  acg_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(i_job_valid),
      .o_ready(o_job_ready),
      .i_data (i_job),
      .o_valid(job_valid),
      .i_ready(job_pop),
      .o_data (job),
      .o_count(job_count)
  );

  // both words of a write leave in one cycle when both banks are free
  assign word = word_started_r ? 1'b1 : job.first_word;
  assign two_words = (job.first_word != job.last_word);
  assign f1_beats = f1_valid_r ? ((f1_kind_r == F_OPND) ? 2'd0 : f1_dual_r ? 2'd2 : 2'd1) : 2'd0;
  assign w_used = (W_COUNT_W + 1)'(w_count) + (W_COUNT_W + 1)'(f1_beats);
  assign room_one = (32'(w_used) + 1 <= W_DEPTH);
  assign room_two = (32'(w_used) + 2 <= W_DEPTH);
  assign dual      = (job.kind == JOB_WRITE) && two_words && !word_started_r && (&i_read_free) &&
      room_two;

  always_comb begin
    step       = 1'b0;
    step_last  = 1'b1;
    read_banks = '0;
    case (job.kind)
      JOB_WRITE: begin
        if (dual) begin
          step       = job_valid;
          read_banks = 2'b11;
        end else begin
          step       = job_valid && room_one && i_read_free[word];
          step_last  = (word == job.last_word);
          read_banks = 2'(1) << word;
        end
      end
      JOB_OPND: begin
        step       = job_valid && i_read_free[word];
        read_banks = 2'(1) << word;
      end
      JOB_ATOMIC: step = job_valid && room_one;
      default:    step = job_valid;
    endcase
  end

  assign job_pop            = step && step_last;
  assign o_read             = step ? read_banks : 2'b00;
  assign o_read_granule     = job.granule;

  // the granule is free once its last word has been read
  assign o_gran_release     = job_pop && (job.kind != JOB_ATOMIC);
  assign o_gran_release_idx = job.granule;
  assign o_credit_req_data  = credit_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) credit_data_r <= 1'b0;
    else credit_data_r <= o_gran_release && job.credit && (job.epoch == i_epoch);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_started_r <= 1'b0;
      f1_valid_r     <= 1'b0;
      f1_kind_r      <= F_WRITE;
      f1_dual_r      <= 1'b0;
    end else begin
      if (step) word_started_r <= !step_last;
      f1_valid_r <= step && (job.kind != JOB_DROP);
      if (step) begin
        f1_dual_r <= dual;
        case (job.kind)
          JOB_OPND:   f1_kind_r <= F_OPND;
          JOB_ATOMIC: f1_kind_r <= F_ATOMIC;
          default:    f1_kind_r <= F_WRITE;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (step) begin
      f1_word_r     <= word;
      f1_last_r     <= step_last;
      f1_has_mask_r <= job.has_mask;
      f1_start_r    <= job.start;
      f1_stop_r     <= job.stop;
      f1_slot_r     <= job.slot;
    end
  end

  function automatic logic [AXI_STRB_W-1:0] range_strb(input logic word_idx,
                                                       input logic [BLOCK_OFS_W-1:0] start,
                                                       input logic [BLOCK_OFS_W-1:0] stop);
    logic [AXI_STRB_W-1:0] strb;
    for (int unsigned byte_idx = 0; byte_idx < AXI_STRB_W; byte_idx++) begin
      logic [BLOCK_OFS_W-1:0] block_byte;
      block_byte     = {word_idx, 7'(byte_idx)};
      strb[byte_idx] = (block_byte >= start) && (block_byte <= stop);
    end
    return strb;
  endfunction

  // the operand comes from the word that the first beat selects
  assign first_word   = f1_dual_r ? 1'b0 : f1_word_r;
  assign first_read   = i_read_data[first_word];

  assign o_wslot      = f1_slot_r;
  assign o_opnd_valid = f1_valid_r && (f1_kind_r == F_OPND);
  assign o_opnd_slot  = f1_slot_r;
  assign o_opnd_data  = first_read[f1_start_r[6:5]*WIN_W+:WIN_W];

  // beats in word order
  always_comb begin
    logic [AXI_STRB_W-1:0] first_strb;
    if (f1_kind_r == F_ATOMIC) begin
      first_data = {WIN_PER_WORD{i_slot_window}};
      first_strb = AXI_STRB_W'(i_slot_strb) << (WIN_BYTES * i_slot_pos);
      first_tail = {1'b1, first_strb};
    end else begin
      first_data = first_read[AXI_DATA_W-1:0];
      first_strb = f1_has_mask_r ? first_read[AXI_DATA_W+:AXI_STRB_W] :
          range_strb(first_word, f1_start_r, f1_stop_r);
      first_tail = {f1_last_r && !f1_dual_r, first_strb};
    end
    second_data = i_read_data[1][AXI_DATA_W-1:0];
    second_tail = {
      1'b1,
      f1_has_mask_r ? i_read_data[1][AXI_DATA_W+:AXI_STRB_W] : range_strb(
        1'b1, f1_start_r, f1_stop_r
      )
    };
  end

  assign w_push_first  = f1_valid_r && (f1_kind_r != F_OPND);
  assign w_push_second = f1_valid_r && f1_dual_r;

  // data and strobes in two fifos, so neither array passes the size limit for flops
  acg_ibc_fifo2 #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(W_DEPTH)
  ) u_wdata (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push_first (w_push_first),
      .i_first      (first_data),
      .i_push_second(w_push_second),
      .i_second     (second_data),
      .o_valid      (o_m_wvalid),
      .o_data       (o_m_wdata),
      .i_pop        (i_m_wready),
      .o_count      (w_count)
  );

  acg_ibc_fifo2 #(
      .WIDTH(TAIL_W),
      .DEPTH(W_DEPTH)
  ) u_wtail (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push_first (w_push_first),
      .i_first      (first_tail),
      .i_push_second(w_push_second),
      .i_second     (second_tail),
      .o_valid      (tail_valid),
      .o_data       (w_tail),
      .i_pop        (i_m_wready),
      .o_count      (tail_count)
  );

  assign o_m_wlast = w_tail[AXI_STRB_W];
  assign o_m_wstrb = w_tail[AXI_STRB_W-1:0];

`ifndef SYNTHESIS
  a_w_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(w_used) <= W_DEPTH);
  a_w_fifos_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tail_valid == o_m_wvalid && tail_count == w_count);
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_wvalid && !i_m_wready |=> o_m_wvalid && $stable(
      o_m_wdata
  ) && $stable(
      o_m_wstrb
  ) && $stable(
      o_m_wlast
  ));
  a_job_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> o_job_ready);
  a_job_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(job_count) <= JOB_DEPTH);
  a_opnd_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_opnd_valid |-> !f1_dual_r);
  a_dual_starts_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step && dual |-> job_pop);
`endif

endmodule
