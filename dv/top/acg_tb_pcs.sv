module acg_tb_pcs
  import acg_pkg::*;
  import acg_tb_pkg::*;
#(
    parameter int NODE = 0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_req,
    input  logic [LANES-1:0] i_mask,
    input  logic             i_peer_req,
    input  logic [LANES-1:0] i_peer_mask,
    input  logic             i_peer_stopped,
    input  logic             i_tx_valid,
    input  logic             i_tx_last,
    output logic             o_tx_ready,
    output logic             o_ack,
    output logic             o_stopped,
    output logic [LANES-1:0] o_lanes
);

  typedef enum int {
    REQ_NONE,
    REQ_SAME,
    REQ_SOLO,
    REQ_JOINT,
    REQ_DONE
  } req_state_e;

  typedef struct {
    longint unsigned cycle;
    longint unsigned requested;
    logic [LANES-1:0] from;
    logic [LANES-1:0] to;
    req_state_e kind;
  } ack_record_t;

  // knobs
  int unsigned lane_delay;
  int unsigned wake_delay;
  int unsigned same_delay;

  // lanes trained on the link; the peer's model keeps the same value
  logic [LANES-1:0] lanes;
  logic tx_idle;
  logic in_flit;
  logic stop_wanted;
  logic [1:0] pace;
  req_state_e state;
  logic [LANES-1:0] target;
  longint unsigned requested_at;
  longint unsigned timer_from;
  bit timing;
  bit collision_seen;

  // figures
  int unsigned changes;
  int unsigned violations;
  int unsigned joint_cancels;
  longint unsigned lane_cycles[LANES+1];
  longint unsigned stopped_cycles;
  ack_record_t acks[$];

  initial begin
    lane_delay     = 1000;
    wake_delay     = 200;
    same_delay     = 16;
    lanes          = '0;
    tx_idle        = 1'b0;
    in_flit        = 1'b0;
    stop_wanted    = 1'b0;
    o_stopped      = 1'b0;
    o_ack          = 1'b0;
    pace           = '0;
    state          = REQ_NONE;
    timing         = 0;
    collision_seen = 0;
    changes        = 0;
    violations     = 0;
    joint_cancels  = 0;
    stopped_cycles = 0;
    foreach (lane_cycles[i]) lane_cycles[i] = 0;
  end

  function automatic bit legal_mask(logic [LANES-1:0] mask);
    return mask == 4'b0000 || mask == 4'b0001 || mask == 4'b0011 || mask == 4'b1111;
  endfunction

  function automatic void violation(string msg);
    violations++;
    tb_error($sformatf("node %0d PCS: %s", NODE, msg));
  endfunction

  assign o_lanes = tx_idle ? 4'b0000 : lanes;

  // beats accepted by lane count
  always_comb begin
    o_tx_ready = 1'b0;
    if (!o_stopped && !tx_idle) begin
      case (lanes)
        4'b1111: o_tx_ready = 1'b1;
        4'b0011: o_tx_ready = pace[0] == 1'b0;
        4'b0001: o_tx_ready = pace == 2'd0;
        default: o_tx_ready = 1'b0;
      endcase
    end
  end

  task automatic acknowledge();
    ack_record_t record;
    record.cycle     = cycle;
    record.requested = requested_at;
    record.from      = o_lanes;
    record.to        = target;
    record.kind      = state;
    acks.push_back(record);
    case (state)
      REQ_SOLO: begin
        if (target == 4'b0000) tx_idle <= 1'b1;
        else if (tx_idle) tx_idle <= 1'b0;
        else lanes <= target;
      end
      REQ_JOINT: begin
        lanes <= target;
        changes++;
      end
      default: ;
    endcase
    o_ack     <= 1'b1;
    o_stopped <= 1'b0;
    stop_wanted = 1'b0;
    timing      = 0;
    state       = REQ_DONE;
    $display("[%0d] node %0d PCS %b -> %b acknowledged %0d cycles after the request", cycle, NODE,
             record.from, target, cycle - requested_at);
  endtask

  // a new request is classified against the lanes it finds
  task automatic take_request();
    target       = i_mask;
    requested_at = cycle;
    timer_from   = cycle;
    timing       = 0;
    if (!legal_mask(i_mask)) violation($sformatf("lane request with mask %b", i_mask));
    if (tx_idle) begin
      if (i_mask != 4'b0001) violation($sformatf("request for %b from idle", i_mask));
      state = REQ_SOLO;
    end else if (lanes == 4'b0000) begin
      state = REQ_SOLO;
    end else if (i_mask == lanes) begin
      state = REQ_SAME;
    end else if (i_mask == 4'b0000) begin
      if (lanes != 4'b0001) violation($sformatf("idle requested at lanes %b", lanes));
      state       = REQ_SOLO;
      stop_wanted = 1'b1;
    end else begin
      state = REQ_JOINT;
    end
  endtask

  task automatic joint_step();
    if (i_peer_req && i_peer_mask == target) begin
      if (!timing) begin
        timing      = 1;
        timer_from  = cycle;
        stop_wanted = 1'b1;
      end else if (cycle - timer_from >= lane_delay && o_stopped && i_peer_stopped) begin
        acknowledge();
      end
    end else begin
      // the peer was reset in the middle of training; wait for its new request
      if (timing) begin
        joint_cancels++;
        timing      = 0;
        stop_wanted = 1'b0;
        o_stopped <= 1'b0;
        $display("[%0d] node %0d PCS: peer request withdrawn by reset, training stopped", cycle,
                 NODE);
      end
      if (i_peer_req && i_peer_mask != lanes && i_peer_mask != 4'b0000 && !collision_seen) begin
        collision_seen = 1;
        violation($sformatf(
                  "lane requests %b and %b (peer) wait for each other", target, i_peer_mask));
      end
    end
  endtask

  always @(posedge i_clk) begin
    logic in_flit_next;
    pace <= pace + 2'd1;
    lane_cycles[$countones(o_lanes)]++;
    if (o_stopped) stopped_cycles++;
    in_flit_next = in_flit;
    if (i_tx_valid && o_tx_ready) in_flit_next = !i_tx_last;
    if (!i_rst_n) begin
      // the lanes stay trained and a transmit half leaves idle when its side is reset
      o_ack     <= 1'b0;
      o_stopped <= 1'b0;
      tx_idle   <= 1'b0;
      in_flit   <= 1'b0;
      stop_wanted = 1'b0;
      timing      = 0;
      state       = REQ_NONE;
    end else begin
      in_flit <= in_flit_next;
      // a flit in progress always finishes before the transmitter is held
      if (stop_wanted && !in_flit_next) o_stopped <= 1'b1;
      case (state)
        REQ_NONE: begin
          // a side that joins a waiting peer starts the joint timer in the same cycle as the peer
          if (i_req) take_request();
          if (state == REQ_JOINT) joint_step();
        end
        REQ_SAME:  if (cycle - timer_from >= same_delay) acknowledge();
        REQ_SOLO: begin
          if (cycle - timer_from >= wake_delay && (!stop_wanted || o_stopped)) acknowledge();
        end
        REQ_JOINT: joint_step();
        default: begin
          if (!i_req) begin
            o_ack <= 1'b0;
            state = REQ_NONE;
          end
        end
      endcase
    end
  end

  // four-phase handshake
  logic req_q;
  logic [LANES-1:0] mask_q;

  always @(posedge i_clk) begin
    req_q  <= i_req;
    mask_q <= i_mask;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req && !o_ack |=> i_req)
  else violation("request dropped before its acknowledge");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_q && i_req |-> i_mask == mask_q)
  else violation("lane mask changed while requested");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_req && o_ack |=> !i_req)
  else violation("request raised again before the acknowledge fell");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ack && !i_req |=> !o_ack);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stopped |-> !in_flit)
  else violation("transmitter held inside a flit");

endmodule
