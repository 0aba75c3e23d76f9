// Link layer of one side as the power manager sees it: flit choice at flit boundaries, init
// flits and epochs, acknowledges, the power fields of every flit and the repeat of unanswered
// power fields. Payload flits are never lost here. Acknowledges can be, so the oldest flit is
// sent again after a timeout, which the peer drops as a duplicate and acknowledges.
module tb_lpm_link
  import acg_pkg::*;
  import tb_lpm_pkg::*;
#(
    parameter int SIDE = 0
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       link_enable,
    // power manager
    input  logic       pay_hold,
    input  logic       lanes_up,
    input  pm_fields_t pm_tx,
    output logic       pay_stopped,
    output logic       pm_sent,
    output logic       pm_rx_valid,
    output logic       pm_rx_init,
    output pm_fields_t pm_rx,
    output logic       tx_quiet,
    output logic       link_up,
    output logic       payload_open,
    // pcs
    output logic       tx_valid,
    input  logic       tx_ready,
    // channel
    output logic       out_valid,
    output flit_t      out_flit,
    input  logic       in_beat,
    input  logic       in_valid,
    input  flit_t      in_flit
);

  localparam int unsigned WINDOW = 32;

  // knobs
  int unsigned ctrl_interval = 64;
  int unsigned ack_delay = 16;
  int unsigned quiet_time = 400;
  int unsigned load_ppm = 0;
  int unsigned pending_max = 64;
  bit trace = 1'b0;

  // session
  bit up = 1'b0;
  logic [7:0] epoch = 8'd0;
  logic [7:0] rec_epoch = 8'd0;
  logic [7:0] recent[$];
  int unsigned quiet_left = 0;
  int unsigned ups = 0;
  int unsigned downs = 0;

  // transmit
  int unsigned pending = 0;
  int unsigned next_seq = 0;
  int unsigned acked = 0;
  bit flit_busy = 1'b0;
  int unsigned beat = 0;
  flit_t cur;
  pm_fields_t pm_sent_fields = '0;
  int unsigned init_timer = 0;
  int unsigned idle_timer = 0;
  bit answer_owed = 1'b0;
  int unsigned replay_timer = 0;
  int unsigned replay_timeout = 1024;
  longint unsigned replays = 0;
  longint unsigned payload_sent = 0;
  longint unsigned control_sent = 0;
  longint unsigned init_sent = 0;
  longint unsigned payload_beats = 0;

  // receive
  int unsigned expected = 0;
  bit ack_owed = 1'b0;
  int unsigned ack_timer = 0;
  longint unsigned payload_received = 0;

  function automatic logic [7:0] new_epoch();
    logic [7:0] value;
    // each side draws from its own half, so that the two never share an epoch
    // and recent epochs are not reused, so that the peer always sees a reset
    do value = {1'(SIDE), 7'($urandom_range(127, 1))}; while (value inside {recent});
    recent.push_front(value);
    if (recent.size() > 16) void'(recent.pop_back());
    return value;
  endfunction

  function automatic bit handshake();
    return pm_tx.quiesced || (mask_of(width_e'(pm_tx.target)) != pm_tx.mask);
  endfunction

  function automatic int unsigned unacked();
    return next_seq - acked;
  endfunction

  task automatic add(int unsigned flits);
    pending += flits;
  endtask

  task automatic take_down();
    up = 1'b0;
    downs++;
    epoch = new_epoch();
    next_seq = 0;
    acked = 0;
    expected = 0;
    ack_owed = 1'b0;
    answer_owed = 1'b0;
    init_timer = 0;
    pm_sent_fields = '0;
  endtask

  task automatic come_up();
    up = 1'b1;
    ups++;
    next_seq = 0;
    acked = 0;
    expected = 0;
    ack_owed = 1'b0;
    pm_sent_fields = '0;
  endtask

  initial begin
    link_up      = 1'b0;
    tx_valid     = 1'b0;
    pay_stopped  = 1'b0;
    pm_sent      = 1'b0;
    payload_open = 1'b0;
    tx_quiet     = 1'b1;
    out_valid    = 1'b0;
    pm_rx_valid  = 1'b0;
    pm_rx_init   = 1'b0;
    pm_rx        = '0;
  end

  // Models run on the falling edge and publish with nonblocking updates, so that the design
  // and the other models sample settled values.
  always @(negedge clk) begin
    out_valid   <= 1'b0;
    pm_rx_valid <= 1'b0;
    pm_rx_init  <= 1'b0;
    if (!rst_n) begin
      up         = 1'b0;
      rec_epoch  = 8'd0;
      quiet_left = quiet_time;
      pending    = 0;
      flit_busy  = 1'b0;
      beat       = 0;
      init_timer = 0;
      idle_timer = 0;
      take_down();
      downs--;
    end else begin
      // offered load
      if (load_ppm != 0 && $urandom_range(999_999) < load_ppm && pending < pending_max) pending++;

      // receive
      if (quiet_left != 0) quiet_left--;
      if (in_valid && trace) $display("[%0d] side %0d gets kind %0d epoch %0d/%0d, own %0d rec %0d up %0d quiet %0d",
          cycle, SIDE, in_flit.kind, in_flit.epoch, in_flit.peer_epoch, epoch, rec_epoch, up, quiet_left);
      if (in_valid && quiet_left == 0) begin
        if (in_flit.kind == KIND_INIT) begin
          pm_rx_valid <= 1'b1;
          pm_rx_init  <= 1'b1;
          pm_rx       <= in_flit.pm;
          if (!link_enable) begin
          end else if (up) begin
            if (in_flit.epoch == rec_epoch) answer_owed = 1'b1;
            else begin
              take_down();
              rec_epoch = in_flit.epoch;
            end
          end else begin
            rec_epoch = in_flit.epoch;
            if (in_flit.peer_epoch == epoch) come_up();
          end
        end else if (link_enable) begin
          if (!up && in_flit.epoch == rec_epoch && in_flit.peer_epoch == epoch)
            come_up();
          if (up && in_flit.epoch == rec_epoch && in_flit.peer_epoch == epoch) begin
            pm_rx_valid <= 1'b1;
            pm_rx       <= in_flit.pm;
            if (in_flit.ack + 1 - acked <= unacked() && in_flit.ack + 1 != acked) begin
              acked = in_flit.ack + 1;
              replay_timer = 0;
            end
            if (in_flit.kind == KIND_PAYLOAD) begin
              if (in_flit.seq == expected) begin
                expected++;
                payload_received++;
              end
              ack_owed = 1'b1;
            end
          end
        end
      end
      if (ack_owed) ack_timer++;
      else ack_timer = 0;
      if (!up || unacked() == 0) replay_timer = 0;
      else if (lanes_up) replay_timer++;

      // transmit beats
      if (flit_busy && tx_ready) begin
        beat++;
        if (cur.kind == KIND_PAYLOAD) payload_beats++;
        if (beat == 2) begin
          flit_busy = 1'b0;
          out_valid <= 1'b1;
          out_flit  <= cur;
        end
      end

      // flit choice at a flit boundary
      if (init_timer != 0) init_timer--;
      idle_timer++;
      if (!flit_busy && link_enable) begin
        bit go;
        go = 1'b0;
        cur = '0;
        cur.epoch = epoch;
        cur.peer_epoch = rec_epoch;
        cur.pm = pm_tx;
        cur.ack = 16'(expected - 1);
        if (!up) begin
          if (init_timer == 0) begin
            cur.kind = KIND_INIT;
            go = 1'b1;
            init_timer = ctrl_interval;
            init_sent++;
          end
        end else if (lanes_up && !pay_hold && unacked() != 0 && replay_timer >= replay_timeout) begin
          cur.kind = KIND_PAYLOAD;
          cur.seq = 16'(acked);
          go = 1'b1;
          replay_timer = 0;
          replays++;
        end else if (lanes_up && !pay_hold && pending != 0 && unacked() < WINDOW) begin
          cur.kind = KIND_PAYLOAD;
          cur.seq = 16'(next_seq);
          next_seq++;
          pending--;
          go = 1'b1;
          payload_sent++;
        end else if ((pm_tx != pm_sent_fields) || answer_owed || (ack_owed && ack_timer >= ack_delay) ||
                     (handshake() && idle_timer >= ctrl_interval)) begin
          cur.kind = KIND_CONTROL;
          go = 1'b1;
          control_sent++;
        end
        if (go) begin
          flit_busy = 1'b1;
          beat = 0;
          idle_timer = 0;
          if (cur.kind != KIND_INIT) begin
            pm_sent_fields = pm_tx;
            ack_owed = 1'b0;
            answer_owed = 1'b0;
          end
        end
      end
    end
    link_up      <= up;
    tx_valid     <= flit_busy;
    pay_stopped  <= rst_n && pay_hold && !(flit_busy && cur.kind == KIND_PAYLOAD);
    pm_sent      <= (pm_sent_fields == pm_tx) && !flit_busy;
    payload_open <= flit_busy && (cur.kind == KIND_PAYLOAD);
    tx_quiet     <= (pending == 0) && (unacked() == 0) && !ack_owed && !answer_owed &&
        !flit_busy && (!up || (pm_sent_fields == pm_tx));
  end

endmodule
