module acg_lpm_predict
  import acg_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    // idle enable is used by the handshake
    // verilator lint_off UNUSEDSIGNAL
    input  pm_cfg_t i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic    i_tx_beat,
    input  logic    i_rx_beat,
    input  logic    i_waiting,
    input  logic    i_restart,
    output logic    o_wish_valid,
    output width_e  o_wish,
    output logic    o_from_history,
    output logic    o_dwell_done,
    output logic    o_idle_ready
);

  localparam int unsigned HISTORY = 8;
  localparam int unsigned VOTE_W = $clog2(HISTORY + 1);
  localparam logic [VOTE_W-1:0] BUSY_VOTE = VOTE_W'(2);
  localparam logic [VOTE_W-1:0] MID_VOTE = VOTE_W'(4);
  localparam logic [VOTE_W-1:0] QUIET_VOTE = VOTE_W'(4);

  // window counting
  logic   [       15:0] cycle_r;
  logic   [       15:0] tx_count_r;
  logic   [       15:0] rx_count_r;
  logic                 window_end;
  logic   [       15:0] tx_total;
  logic   [       15:0] rx_total;

  // window results
  logic                 final_valid_r;
  logic   [       15:0] final_tx_r;
  logic   [       15:0] final_rx_r;
  logic   [       15:0] level;
  logic                 busy;
  logic                 quiet;
  logic                 silent;

  // history and vote
  logic   [HISTORY-1:0] seen_r;
  logic   [HISTORY-1:0] busy_r;
  logic   [HISTORY-1:0] quiet_r;
  logic   [HISTORY-1:0] mid;
  logic   [ VOTE_W-1:0] busy_votes;
  logic   [ VOTE_W-1:0] quiet_votes;
  logic   [ VOTE_W-1:0] mid_votes;
  logic                 vote_valid_r;
  width_e               vote_r;
  logic                 tally_r;

  // backlog, dwell, idle
  logic   [        7:0] backlog_run_r;
  logic                 backlog_hit_r;
  logic   [       15:0] dwell_r;
  logic   [        7:0] silent_windows_r;
  logic                 force_on;
  logic                 wish_valid_r;
  logic                 from_history_r;
  width_e               wish_r;

  function automatic logic [15:0] add_sat(input logic [15:0] count, input logic beat);
    return (beat && (count != '1)) ? count + 16'd1 : count;
  endfunction

  function automatic logic [VOTE_W-1:0] votes(input logic [HISTORY-1:0] bits);
    logic [VOTE_W-1:0] total;
    total = '0;
    for (int unsigned i = 0; i < HISTORY; i++) total = total + VOTE_W'(bits[i]);
    return total;
  endfunction

  // a window of 0 cycles is read as 65536
  assign window_end = (cycle_r >= (i_cfg.window - 16'd1));
  assign tx_total   = add_sat(tx_count_r, i_tx_beat);
  assign rx_total   = add_sat(rx_count_r, i_rx_beat);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      cycle_r       <= '0;
      tx_count_r    <= '0;
      rx_count_r    <= '0;
      final_valid_r <= 1'b0;
    end else begin
      final_valid_r <= window_end;
      if (window_end) begin
        cycle_r    <= '0;
        tx_count_r <= '0;
        rx_count_r <= '0;
      end else begin
        cycle_r    <= cycle_r + 16'd1;
        tx_count_r <= tx_total;
        rx_count_r <= rx_total;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (window_end) begin
      final_tx_r <= tx_total;
      final_rx_r <= rx_total;
    end
  end

  // classify by the busier direction
  assign level  = (final_tx_r > final_rx_r) ? final_tx_r : final_rx_r;
  assign busy   = (level > i_cfg.upper);
  assign quiet  = (level < i_cfg.lower);
  assign silent = (level == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      seen_r  <= '0;
      busy_r  <= '0;
      quiet_r <= '0;
      tally_r <= 1'b0;
    end else begin
      tally_r <= final_valid_r;
      if (final_valid_r) begin
        seen_r  <= {seen_r[HISTORY-2:0], 1'b1};
        busy_r  <= {busy_r[HISTORY-2:0], busy};
        quiet_r <= {quiet_r[HISTORY-2:0], quiet};
      end
    end
  end

  // vote, wider first
  assign mid         = seen_r & ~busy_r & ~quiet_r;
  assign busy_votes  = votes(busy_r);
  assign quiet_votes = votes(quiet_r);
  assign mid_votes   = votes(mid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      vote_valid_r <= 1'b0;
      vote_r       <= WIDTH_X4;
    end else if (tally_r) begin
      vote_valid_r <= 1'b1;
      if (busy_votes >= BUSY_VOTE) vote_r <= WIDTH_X4;
      else if (mid_votes >= MID_VOTE) vote_r <= WIDTH_X2;
      else if (quiet_votes >= QUIET_VOTE) vote_r <= WIDTH_X1;
      else vote_valid_r <= 1'b0;
    end
  end

  // backlog in cycles with a transaction waiting behind the one being packed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      backlog_run_r <= '0;
      backlog_hit_r <= 1'b0;
    end else begin
      if (!i_waiting) backlog_run_r <= '0;
      else if (backlog_run_r != '1) backlog_run_r <= backlog_run_r + 8'd1;
      backlog_hit_r <= i_waiting && (backlog_run_r > i_cfg.backlog);
    end
  end

  // dwell since the last lane change
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) dwell_r <= '0;
    else if (dwell_r != '1) dwell_r <= dwell_r + 16'd1;
  end

  // windows without a beat in either direction
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart || i_tx_beat || i_rx_beat) silent_windows_r <= '0;
    else if (final_valid_r && silent && (silent_windows_r != '1)) begin
      silent_windows_r <= silent_windows_r + 8'd1;
    end
  end

  assign force_on = i_cfg.force_enable && (i_cfg.force_width != WIDTH_IDLE);

  // a wish from before a lane change is dropped with the history
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      wish_valid_r   <= 1'b0;
      wish_r         <= WIDTH_X4;
      from_history_r <= 1'b0;
    end else begin
      wish_valid_r   <= 1'b0;
      wish_r         <= WIDTH_X4;
      from_history_r <= 1'b0;
      if (force_on) begin
        wish_valid_r <= 1'b1;
        wish_r       <= i_cfg.force_width;
      end else if (i_cfg.predict_enable) begin
        if (backlog_hit_r) wish_valid_r <= 1'b1;
        else if (vote_valid_r && o_dwell_done) begin
          wish_valid_r   <= 1'b1;
          wish_r         <= vote_r;
          from_history_r <= 1'b1;
        end
      end
    end
  end

  assign o_wish_valid   = wish_valid_r;
  assign o_wish         = wish_r;
  assign o_from_history = from_history_r;
  assign o_dwell_done   = (dwell_r >= i_cfg.dwell);
  assign o_idle_ready   = (silent_windows_r >= i_cfg.idle_windows);

`ifndef SYNTHESIS
  a_vote_after_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vote_valid_r |-> seen_r != '0);
  logic rst_n_q;
  always_ff @(posedge i_clk) rst_n_q <= i_rst_n;
  a_wish_from_history_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rst_n_q && from_history_r |-> $past(
      o_dwell_done
  ));
`endif

endmodule
