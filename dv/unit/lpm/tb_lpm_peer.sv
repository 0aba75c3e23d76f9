// Power manager of the peer, written from the link-layer rules: adopt the peer's target (the
// wider one on a collision), stop payload at a flit boundary, advertise quiesced, request the
// lanes, take them at the acknowledge. Own changes and idle come from the test.
module tb_lpm_peer
  import acg_pkg::*;
  import tb_lpm_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             link_enable,
    input  logic             link_up,
    output logic [LANES-1:0] pcs_mask,
    output logic             pcs_req,
    input  logic             pcs_ack,
    output logic             lanes_up,
    output logic             pay_hold,
    input  logic             pay_stopped,
    output pm_fields_t       pm_tx,
    input  logic             pm_sent,
    input  logic             pm_rx_valid,
    input  logic             pm_rx_init,
    input  pm_fields_t       pm_rx,
    input  logic             tx_quiet,
    input  logic             tx_valid,
    input  logic             tx_ready,
    input  logic             rx_beat
);

  // knobs and commands
  bit request_early = 1'b0;
  bit idle_allowed = 1'b0;
  int unsigned idle_after = 500;
  width_e command = WIDTH_IDLE;
  int unsigned probe_cycles = 1024;

  // state
  width_e cur = WIDTH_IDLE;
  bit idle = 1'b0;
  bit req = 1'b0;
  bit releasing = 1'b0;
  width_e req_width = WIDTH_X4;
  logic [LANES-1:0] mask = 4'b1111;
  width_e target = WIDTH_IDLE;
  bit hold = 1'b0;
  bit quiesced = 1'b0;
  bit peer_valid = 1'b0;
  width_e peer_target = WIDTH_IDLE;
  bit learned = 1'b0;
  width_e learned_width = WIDTH_X4;
  bit live = 1'b0;
  int unsigned probe = 0;
  int unsigned quiet_cycles = 0;
  bit woken = 1'b0;
  logic [1:0] id = '0;
  int unsigned takes = 0;

  initial begin
    pcs_mask = 4'b1111;
    pcs_req  = 1'b0;
    lanes_up = 1'b0;
    pay_hold = 1'b0;
    pm_tx    = '0;
  end

  task automatic raise(width_e width);
    req = 1'b1;
    req_width = width;
    mask = mask_of(width);
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      cur = WIDTH_IDLE;
      idle = 1'b0;
      req = 1'b0;
      releasing = 1'b0;
      mask = 4'b1111;
      target = WIDTH_IDLE;
      hold = 1'b0;
      quiesced = 1'b0;
      peer_valid = 1'b0;
      learned = 1'b0;
      live = 1'b0;
      probe = 0;
      woken = 1'b0;
      id = '0;
    end else begin
      if (!link_up) peer_valid = 1'b0;
      else if (pm_rx_valid && !pm_rx_init) begin
        peer_valid  = 1'b1;
        peer_target = width_e'(pm_rx.target);
      end
      if (cur == WIDTH_IDLE && !learned && pm_rx_valid && pm_rx_init) begin
        learned = 1'b1;
        learned_width = (pm_rx.mask == 4'b0000) ? WIDTH_X4 : width_of(pm_rx.mask);
      end
      if (tx_valid && tx_ready) live = 1'b1;
      if (cur == WIDTH_IDLE && !req && !live && link_enable && tx_valid && !tx_ready) probe++;
      if (rx_beat && (idle || (req && req_width == WIDTH_IDLE))) woken = 1'b1;
      if (tx_quiet && !rx_beat) quiet_cycles++;
      else quiet_cycles = 0;

      if (releasing) begin
        if (!pcs_ack) releasing = 1'b0;
      end else if (req) begin
        if (pcs_ack) begin
          req = 1'b0;
          releasing = 1'b1;
          takes++;
          if (req_width == WIDTH_IDLE) idle = 1'b1;
          else begin
            if (!idle) id++;
            idle = 1'b0;
            cur = req_width;
            target = cur;
            hold = 1'b0;
            quiesced = 1'b0;
          end
        end
      end else if (cur == WIDTH_IDLE) begin
        if (link_enable && !pcs_ack && (learned || probe >= probe_cycles)) begin
          raise(learned ? learned_width : WIDTH_X4);
          target = req_width;
          hold = 1'b1;
          quiesced = 1'b1;
        end
      end else if (idle) begin
        if (!link_up || !tx_quiet || woken || !idle_allowed ||
            (command != WIDTH_IDLE && command != WIDTH_X1)) begin
          raise(WIDTH_X1);
          woken = 1'b0;
        end
      end else if (!link_up) begin
        target = cur;
        hold = 1'b0;
        quiesced = 1'b0;
      end else if (target == cur) begin
        if (peer_valid && peer_target != WIDTH_IDLE && peer_target != cur) begin
          target = (command != WIDTH_IDLE && command > peer_target) ? command : peer_target;
          if (command != WIDTH_IDLE && command <= target) command = WIDTH_IDLE;
        end else if (command != WIDTH_IDLE && command != cur) begin
          target = command;
          command = WIDTH_IDLE;
        end else if (idle_allowed && cur == WIDTH_X1 && quiet_cycles >= idle_after &&
                   (command == WIDTH_IDLE || command == WIDTH_X1)) begin
          raise(WIDTH_IDLE);
          woken = 1'b0;
        end else if (command == cur) begin
          command = WIDTH_IDLE;
        end
      end else if (peer_valid && peer_target != WIDTH_IDLE && peer_target != cur &&
                   peer_target > target) begin
        target = peer_target;
        hold = 1'b0;
        quiesced = 1'b0;
      end else if (peer_valid && peer_target == target) begin
        if (hold && pay_stopped) quiesced = 1'b1;
        hold = 1'b1;
        if (quiesced && (request_early || pm_sent)) raise(target);
      end else begin
        hold = 1'b0;
        quiesced = 1'b0;
      end
    end

    pcs_mask <= mask;
    pcs_req  <= req;
    lanes_up <= (cur != WIDTH_IDLE) && !idle && !req && !hold;
    pay_hold <= hold;
    pm_tx.target   <= target;
    pm_tx.agree    <= (cur != WIDTH_IDLE) && target != cur && peer_valid && peer_target == target;
    pm_tx.quiesced <= quiesced;
    pm_tx.mask     <= quiesced ? mask_of(target) : mask_of(cur);
    pm_tx.id       <= id;
  end

endmodule
