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
    input  logic             i_tx_valid,
    input  logic             i_tx_last,
    output logic             o_tx_ready,
    output logic             o_ack,
    output logic [LANES-1:0] o_lanes
);

  // knobs
  int unsigned lane_delay;
  int unsigned wake_delay;
  int unsigned same_delay;

  logic [LANES-1:0] target;
  logic in_flit;
  logic training;
  logic [1:0] pace;
  longint unsigned started;
  bit timing;
  int unsigned changes;
  longint unsigned lane_cycles[LANES+1];
  longint unsigned request_cycle;

  initial begin
    lane_delay = 1000;
    wake_delay = 200;
    same_delay = 16;
    o_lanes = 4'b0000;
    o_ack = 1'b0;
    in_flit = 1'b0;
    training = 1'b0;
    pace = '0;
    timing = 0;
    changes = 0;
    foreach (lane_cycles[i]) lane_cycles[i] = 0;
  end

  function automatic int unsigned lane_count(logic [LANES-1:0] mask);
    return $countones(mask);
  endfunction

  // beats accepted by lane count
  always_comb begin
    case (o_lanes)
      4'b1111: o_tx_ready = !training;
      4'b0011: o_tx_ready = !training && pace[0] == 1'b0;
      4'b0001: o_tx_ready = !training && pace == 2'd0;
      default: o_tx_ready = 1'b0;
    endcase
  end

  always @(posedge i_clk) begin
    pace <= pace + 2'd1;
    lane_cycles[lane_count(o_lanes)]++;
    if (i_tx_valid && o_tx_ready) in_flit <= !i_tx_last;
    if (!i_rst_n) begin
      o_ack    <= 1'b0;
      training <= 1'b0;
      timing = 0;
      in_flit  <= 1'b0;
      o_lanes  <= 4'b0000;
    end else if (!i_req) begin
      o_ack    <= 1'b0;
      training <= 1'b0;
      timing = 0;
    end else if (!o_ack) begin
      // training starts at a flit boundary only
      if (!training && !(in_flit && !(i_tx_valid && o_tx_ready && i_tx_last))) begin
        training <= 1'b1;
        target <= i_mask;
        request_cycle = cycle;
      end
      if (training) begin
        bit joint;
        int unsigned delay;
        joint = (target != o_lanes) && target != '0 && o_lanes != '0 &&
            lane_count(target) != lane_count(o_lanes);
        delay = (target == o_lanes) ? same_delay : joint ? lane_delay : wake_delay;
        if (!timing && (!joint || (i_peer_req && i_peer_mask == target))) begin
          timing = 1;
          started = cycle;
        end
        if (timing && cycle - started >= delay) begin
          o_ack    <= 1'b1;
          training <= 1'b0;
          if (target != o_lanes) changes++;
          o_lanes <= target;
          $display("[%0d] node %0d PCS lanes %b -> %b after %0d cycles", cycle, NODE, o_lanes,
                   target, cycle - request_cycle);
        end
      end
    end
  end

  // four-phase handshake rules
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req && !o_ack |=> i_req)
  else tb_error($sformatf("node %0d: PCS request dropped before its acknowledge", NODE));
  logic req_q;
  logic [LANES-1:0] mask_q;

  always @(posedge i_clk) begin
    req_q  <= i_req;
    mask_q <= i_mask;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_q && i_req |-> i_mask == mask_q)
  else tb_error($sformatf("node %0d: PCS lane mask changed while requested", NODE));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_req && o_ack |=> !i_req)
  else tb_error($sformatf("node %0d: PCS request raised before the acknowledge fell", NODE));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ack && !i_req |=> !o_ack);

endmodule
