module acg_lpm
  import acg_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_link_enable,
    input  logic                   i_link_up,
    input  pm_cfg_t                i_cfg,
    // pcs lane handshake
    output logic       [LANES-1:0] o_pcs_lane_mask,
    output logic                   o_pcs_req,
    input  logic                   i_pcs_ack,
    // link layer
    output logic                   o_lanes_up,
    output logic                   o_pay_hold,
    input  logic                   i_pay_stopped,
    output pm_fields_t             o_pm_tx,
    input  logic                   i_pm_sent,
    input  logic                   i_pm_rx_valid,
    input  logic                   i_pm_rx_init,
    // the peer's agree, quiesced and id fields are informative only
    // verilator lint_off UNUSEDSIGNAL
    input  pm_fields_t             i_pm_rx,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                   i_tx_quiet,
    // traffic
    input  logic                   i_tx_valid,
    input  logic                   i_tx_ready,
    input  logic                   i_rx_valid,
    input  logic       [      7:0] i_backlog,
    output width_e                 o_width
);

  // Lanes that accept no beat for this long after a reset are taken as untrained, and x4 is
  // requested. Trained lanes carry init flits, and the peer's answer gives the mask to request.
  localparam int unsigned PROBE_CYCLES = 1024;
  localparam int unsigned PROBE_W = $clog2(PROBE_CYCLES + 1);

  // lane state
  logic                     known_r;
  logic                     known_nxt;
  width_e                   cur_r;
  width_e                   cur_nxt;
  logic                     idle_r;
  logic                     idle_nxt;

  // pcs request
  logic                     req_r;
  logic                     req_nxt;
  logic                     release_r;
  logic                     release_nxt;
  width_e                   req_width_r;
  width_e                   req_width_nxt;
  logic       [  LANES-1:0] mask_r;
  logic       [  LANES-1:0] mask_nxt;
  logic                     raise;
  width_e                   raise_width;
  logic                     take;
  logic                     lane_change;

  // width handshake
  width_e                   target_r;
  width_e                   target_nxt;
  logic                     hold_r;
  logic                     hold_nxt;
  logic                     quiesced_r;
  logic                     quiesced_nxt;
  logic       [        1:0] id_r;
  logic       [        1:0] id_nxt;
  logic                     peer_valid_r;
  logic                     peer_valid_nxt;
  width_e                   peer_target_r;
  width_e                   peer_target_nxt;
  logic                     peer_change;
  logic                     agree;
  logic                     own_start;

  // outputs
  pm_fields_t               pm_tx_r;
  logic                     lanes_up_r;
  width_e                   width_r;

  // after reset
  logic                     learned_r;
  width_e                   learned_width_r;
  logic                     live_r;
  logic       [PROBE_W-1:0] probe_r;
  logic                     probe_done;

  // idle
  logic                     wake_r;
  logic                     wake;
  logic                     idle_ok;

  // predictor
  logic                     wish_valid;
  width_e                   wish;
  logic                     from_history;
  logic                     dwell_done;
  logic                     idle_ready;
  logic                     waiting;
  logic                     held;

  function automatic logic [LANES-1:0] mask_of(input width_e width);
    case (width)
      WIDTH_X4: return 4'b1111;
      WIDTH_X2: return 4'b0011;
      WIDTH_X1: return 4'b0001;
      default:  return 4'b0000;
    endcase
  endfunction

  // power fields, unchanged by idle
  function automatic pm_fields_t pm_fields(input logic known, input width_e cur,
                                           input width_e target, input logic quiesced,
                                           input logic [1:0] id, input logic peer_agrees);
    pm_fields_t fields;
    fields          = '0;
    fields.target   = target;
    fields.agree    = known && (target != cur) && peer_agrees;
    fields.quiesced = quiesced;
    fields.id       = id;
    if (quiesced) fields.mask = mask_of(target);
    else if (known) fields.mask = mask_of(cur);
    return fields;
  endfunction

  // an unknown peer asks for x4
  function automatic width_e width_of(input logic [LANES-1:0] mask);
    case (mask)
      4'b0001: return WIDTH_X1;
      4'b0011: return WIDTH_X2;
      default: return WIDTH_X4;
    endcase
  endfunction

  // Transactions that wait while payload is held for a lane change or idle are not a backlog,
  // so the run only counts with the lanes up. Counting them would undo every downshift.
  assign waiting = (i_backlog >= 8'd2) && o_lanes_up;
  assign held    = (i_backlog != '0) && !o_lanes_up;

  acg_lpm_predict u_predict (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_tx_beat     (i_tx_valid && i_tx_ready),
      .i_rx_beat     (i_rx_valid),
      .i_waiting     (waiting),
      .i_held        (held),
      .i_restart     (take && lane_change),
      .o_wish_valid  (wish_valid),
      .o_wish        (wish),
      .o_from_history(from_history),
      .o_dwell_done  (dwell_done),
      .o_idle_ready  (idle_ready)
  );

  // peer power fields of the current link
  always_comb begin
    peer_valid_nxt  = peer_valid_r;
    peer_target_nxt = peer_target_r;
    if (!i_link_up) begin
      peer_valid_nxt  = 1'b0;
      peer_target_nxt = WIDTH_IDLE;
    end else if (i_pm_rx_valid && !i_pm_rx_init) begin
      peer_valid_nxt  = 1'b1;
      peer_target_nxt = width_e'(i_pm_rx.target);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peer_valid_r  <= 1'b0;
      peer_target_r <= WIDTH_IDLE;
    end else begin
      peer_valid_r  <= peer_valid_nxt;
      peer_target_r <= peer_target_nxt;
    end
  end

  assign peer_change = peer_valid_r && (peer_target_r != WIDTH_IDLE) && (peer_target_r != cur_r);
  assign agree       = peer_valid_r && (peer_target_r == target_r);

  // lane mask of the peer's first init flit after a reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      learned_r       <= 1'b0;
      learned_width_r <= WIDTH_X4;
      live_r          <= 1'b0;
      probe_r         <= '0;
    end else begin
      if (!known_r && !learned_r && i_pm_rx_valid && i_pm_rx_init) begin
        learned_r       <= 1'b1;
        learned_width_r <= width_of(i_pm_rx.mask);
      end
      if (i_tx_valid && i_tx_ready) live_r <= 1'b1;
      if (!known_r && !req_r && !live_r && i_link_enable && i_tx_valid && !i_tx_ready &&
          !probe_done) begin
        probe_r <= probe_r + 1'b1;
      end
    end
  end

  assign probe_done = (probe_r == PROBE_W'(PROBE_CYCLES));

  // idle entry and exit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wake_r <= 1'b0;
    else if (raise) wake_r <= 1'b0;
    else if (i_rx_valid && (idle_r || (req_r && (req_width_r == WIDTH_IDLE)))) wake_r <= 1'b1;
  end

  assign wake = !i_link_up || !i_tx_quiet || (i_backlog != '0) || wake_r || !i_cfg.idle_enable ||
      peer_change || (wish_valid && (wish != WIDTH_X1));
  assign idle_ok = (cur_r == WIDTH_X1) && i_cfg.idle_enable && idle_ready && i_tx_quiet &&
      (i_backlog == '0) && !i_rx_valid && (!wish_valid || (wish == WIDTH_X1));

  // own change from the predictor or the forced width
  assign own_start = wish_valid && (wish != cur_r);

  always_comb begin
    known_nxt     = known_r;
    cur_nxt       = cur_r;
    idle_nxt      = idle_r;
    req_nxt       = req_r;
    release_nxt   = release_r;
    req_width_nxt = req_width_r;
    mask_nxt      = mask_r;
    target_nxt    = target_r;
    hold_nxt      = hold_r;
    quiesced_nxt  = quiesced_r;
    id_nxt        = id_r;
    raise         = 1'b0;
    raise_width   = cur_r;
    take          = 1'b0;

    if (release_r) begin
      // four-phase return
      if (!i_pcs_ack) release_nxt = 1'b0;
    end else if (req_r) begin
      // lanes are taken at the acknowledge
      if (i_pcs_ack) begin
        take        = 1'b1;
        req_nxt     = 1'b0;
        release_nxt = 1'b1;
        if (req_width_r == WIDTH_IDLE) begin
          idle_nxt = 1'b1;
        end else begin
          known_nxt    = 1'b1;
          cur_nxt      = req_width_r;
          idle_nxt     = 1'b0;
          target_nxt   = req_width_r;
          hold_nxt     = 1'b0;
          quiesced_nxt = 1'b0;
          if (!idle_r) id_nxt = id_r + 2'd1;
        end
      end
    end else if (!known_r) begin
      // after reset, the peer's mask or x4 on untrained lanes
      if (i_link_enable && !i_pcs_ack && (learned_r || probe_done)) begin
        raise        = 1'b1;
        raise_width  = learned_r ? learned_width_r : WIDTH_X4;
        target_nxt   = raise_width;
        hold_nxt     = 1'b1;
        quiesced_nxt = 1'b1;
      end
    end else if (idle_r) begin
      if (wake) begin
        raise       = 1'b1;
        raise_width = WIDTH_X1;
      end
    end else if (!i_link_up) begin
      // a target without a request does not survive the link
      target_nxt   = cur_r;
      hold_nxt     = 1'b0;
      quiesced_nxt = 1'b0;
    end else if (target_r == cur_r) begin
      // at rest
      if (peer_change) begin
        target_nxt = (own_start && (wish > peer_target_r)) ? wish : peer_target_r;
      end else if (own_start) begin
        target_nxt = wish;
      end else if (idle_ok) begin
        raise       = 1'b1;
        raise_width = WIDTH_IDLE;
      end
    end else if (peer_change && (peer_target_r > target_r)) begin
      // collision, the wider target wins
      target_nxt   = peer_target_r;
      hold_nxt     = 1'b0;
      quiesced_nxt = 1'b0;
    end else begin
      // agreed: stop payload, advertise quiesced, then request the lanes
      hold_nxt     = agree;
      quiesced_nxt = agree && hold_r && i_pay_stopped;
      if (agree && quiesced_r && i_pm_sent) begin
        raise       = 1'b1;
        raise_width = target_r;
      end
    end

    if (raise) begin
      req_nxt       = 1'b1;
      req_width_nxt = raise_width;
      mask_nxt      = mask_of(raise_width);
    end
  end

  assign lane_change = (req_width_r != WIDTH_IDLE) && !idle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r     <= 1'b0;
      cur_r       <= WIDTH_X4;
      idle_r      <= 1'b0;
      req_r       <= 1'b0;
      release_r   <= 1'b0;
      req_width_r <= WIDTH_X4;
      mask_r      <= 4'b1111;
      target_r    <= WIDTH_IDLE;
      hold_r      <= 1'b0;
      quiesced_r  <= 1'b0;
      id_r        <= '0;
    end else begin
      known_r     <= known_nxt;
      cur_r       <= cur_nxt;
      idle_r      <= idle_nxt;
      req_r       <= req_nxt;
      release_r   <= release_nxt;
      req_width_r <= req_width_nxt;
      mask_r      <= mask_nxt;
      target_r    <= target_nxt;
      hold_r      <= hold_nxt;
      quiesced_r  <= quiesced_nxt;
      id_r        <= id_nxt;
    end
  end

  // The power fields, lanes up and width are registered from the next state, so each output
  // equals its decode of the current state in every cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pm_tx_r    <= pm_fields(1'b0, WIDTH_X4, WIDTH_IDLE, 1'b0, '0, 1'b0);
      lanes_up_r <= 1'b0;
      width_r    <= WIDTH_IDLE;
    end else begin
      pm_tx_r <= pm_fields(
          known_nxt,
          cur_nxt,
          target_nxt,
          quiesced_nxt,
          id_nxt,
          peer_valid_nxt && (peer_target_nxt == target_nxt)
      );
      lanes_up_r <= known_nxt && !idle_nxt && !req_nxt && !hold_nxt;
      width_r <= (known_nxt && !idle_nxt) ? cur_nxt : WIDTH_IDLE;
    end
  end

  assign o_pm_tx         = pm_tx_r;
  assign o_pcs_lane_mask = mask_r;
  assign o_pcs_req       = req_r;
  assign o_pay_hold      = hold_r;
  assign o_lanes_up      = lanes_up_r;
  assign o_width         = width_r;

`ifndef SYNTHESIS
  logic             rst_n_q;
  logic             req_q;
  logic             ack_q;
  logic [LANES-1:0] mask_q;

  always_ff @(posedge i_clk) begin
    rst_n_q <= i_rst_n;
    req_q   <= o_pcs_req;
    ack_q   <= i_pcs_ack;
    mask_q  <= o_pcs_lane_mask;
  end

  // four-phase handshake
  a_req_after_ack_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rst_n_q && o_pcs_req && !req_q |-> !ack_q);
  a_req_held_until_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rst_n_q && req_q && !o_pcs_req |-> ack_q);
  a_mask_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rst_n_q && o_pcs_req && req_q |-> o_pcs_lane_mask == mask_q);
  a_no_request_before_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_r |-> !o_pcs_req);

  // payload held while the lane count changes
  a_payload_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pcs_req && known_r && !idle_r && (req_width_r != WIDTH_IDLE) |->
      o_pay_hold && i_pay_stopped && !o_lanes_up);
  a_target_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rst_n_q && req_q && o_pcs_req |-> $stable(
      target_r
  ));

  // changes chosen by the history wait for the dwell time
  a_dwell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      known_r && !idle_r && !req_r && !release_r && i_link_up && (target_r == cur_r) &&
      (target_nxt != cur_r) && !peer_change && from_history |-> $past(
      dwell_done
  ));

  // registered outputs match their decode of the state
  a_outputs_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pm_tx == pm_fields(
      known_r, cur_r, target_r, quiesced_r, id_r, agree
  ) && o_lanes_up == (known_r && !idle_r && !req_r && !hold_r) &&
      o_width == ((known_r && !idle_r) ? cur_r : WIDTH_IDLE));

  // idle only from x1 with nothing to send
  a_idle_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      raise && (raise_width == WIDTH_IDLE) |-> (cur_r == WIDTH_X1) && i_tx_quiet && i_link_up);
  a_idle_at_x1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) idle_r |-> cur_r == WIDTH_X1);
  a_lanes_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      known_r |-> cur_r inside {WIDTH_X1, WIDTH_X2, WIDTH_X4});
`endif

endmodule
