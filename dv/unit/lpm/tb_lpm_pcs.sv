// Lanes are shared by the two sides and survive a reset of either side. A lane-count change is
// trained jointly once both sides request the same mask, and beats are accepted at the old width
// until then. Idle (0000) and the return to 0001 are per side. Training never cuts a flit.
module tb_lpm_pcs
  import acg_pkg::*;
  import tb_lpm_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n     [2],
    input  logic             req       [2],
    input  logic [LANES-1:0] mask      [2],
    input  logic             tx_valid  [2],
    input  logic             payload_open[2],
    input  logic             pay_held  [2],
    output logic             tx_ready  [2],
    output logic             ack       [2]
);

  typedef enum {
    PH_NONE,
    PH_WAIT,
    PH_JOINT,
    PH_ACKED
  } phase_e;

  int unsigned lane_delay = 1000;
  int unsigned wake_delay = 200;
  int unsigned same_delay = 16;
  int unsigned release_delay = 1;
  int unsigned reset_wake = 0;
  bit stop_on_request = 1'b0;
  longint unsigned asleep_until[2] = '{0, 0};

  bit trained = 1'b0;
  logic [LANES-1:0] lanes = 4'b0000;
  bit lpi[2] = '{1'b0, 1'b0};
  phase_e phase[2] = '{PH_NONE, PH_NONE};
  logic [LANES-1:0] want[2];
  longint unsigned due[2];
  longint unsigned release_at[2];
  bit in_flit[2] = '{1'b0, 1'b0};
  bit training[2] = '{1'b0, 1'b0};
  longint unsigned joint_due = 0;
  logic [LANES-1:0] joint_mask;
  logic [1:0] pace = '0;
  int unsigned changes = 0;
  int unsigned joint_starts = 0;
  logic [LANES-1:0] taken[$];
  longint unsigned lane_cycles[5] = '{0, 0, 0, 0, 0};

  logic req_q[2] = '{1'b0, 1'b0};
  logic rst_q[2] = '{1'b0, 1'b0};
  logic [LANES-1:0] mask_q[2];

  initial begin
    ack[0] = 1'b0;
    ack[1] = 1'b0;
    tx_ready[0] = 1'b0;
    tx_ready[1] = 1'b0;
  end

  function automatic bit paced(int s);
    if (!trained || lpi[s] || training[s] || cycle < asleep_until[s]) return 1'b0;
    // some PCS stop a side's beats as soon as it requests a lane-count change
    if (stop_on_request && phase[s] == PH_WAIT && due[s] == 0 && !in_flit[s]) return 1'b0;
    case (lanes)
      4'b1111: return 1'b1;
      4'b0011: return pace[0] == 1'b0;
      4'b0001: return pace == 2'd0;
      default: return 1'b0;
    endcase
  endfunction

  always @(negedge clk) begin
    pace = pace + 2'd1;
    lane_cycles[$countones(lanes)]++;
    for (int s = 0; s < 2; s++) begin
      if (tx_valid[s] && tx_ready[s]) in_flit[s] = !in_flit[s];
      if (!rst_n[s]) begin
        // the transmit half leaves low-power idle when its side is reset
        in_flit[s] = 1'b0;
        lpi[s] = 1'b0;
        asleep_until[s] = cycle + reset_wake;
        if (phase[s] != PH_JOINT) begin
          phase[s] = PH_NONE;
          ack[s] <= 1'b0;
        end
      end else begin
        // handshake rules
        if (req[s] && !req_q[s] && ack[s]) fail($sformatf("side %0d request raised with ack high", s));
        if (req[s] && req_q[s] && mask[s] != mask_q[s]) fail($sformatf("side %0d mask changed", s));
        if (!req[s] && req_q[s] && rst_q[s] && !ack[s] && phase[s] != PH_NONE)
          fail($sformatf("side %0d request dropped before acknowledge", s));
        case (phase[s])
          PH_NONE: begin
            if (req[s] && !ack[s]) begin
              want[s] = mask[s];
              if (mask[s] == 4'b0000) begin
                if (!trained || lanes != 4'b0001)
                  fail($sformatf("side %0d idle requested at lanes %b", s, lanes));
                due[s] = cycle + wake_delay;
              end else if (lpi[s]) begin
                if (mask[s] != 4'b0001)
                  fail($sformatf("side %0d left idle with mask %b", s, mask[s]));
                due[s] = cycle + wake_delay;
              end else if (!trained) begin
                due[s] = cycle + wake_delay;
              end else if (mask[s] == lanes) begin
                due[s] = cycle + same_delay;
              end else begin
                due[s] = 0;
              end
              phase[s] = PH_WAIT;
            end
          end
          PH_WAIT: begin
            if (due[s] != 0 && cycle >= due[s] && !in_flit[s]) begin
              if (want[s] == 4'b0000) lpi[s] = 1'b1;
              else if (lpi[s]) lpi[s] = 1'b0;
              else if (!trained) begin
                trained = 1'b1;
                if (lanes != want[s]) changes++;
                lanes = want[s];
                taken.push_back(lanes);
              end
              ack[s] <= 1'b1;
              phase[s] = PH_ACKED;
            end
          end
          PH_ACKED: begin
            if (!req[s]) begin
              if (release_at[s] == 0) release_at[s] = cycle + release_delay;
              if (cycle + 1 >= release_at[s]) begin
                ack[s] <= 1'b0;
                release_at[s] = 0;
                phase[s] = PH_NONE;
              end
            end
          end
          default: ;
        endcase
      end
      req_q[s] = req[s];
      mask_q[s] = mask[s];
      rst_q[s] = rst_n[s];
    end

    // joint lane-count change
    if (phase[0] == PH_WAIT && phase[1] == PH_WAIT && due[0] == 0 && due[1] == 0 &&
        want[0] == want[1] && !in_flit[0] && !in_flit[1]) begin
      for (int s = 0; s < 2; s++) begin
        if (!pay_held[s] || payload_open[s])
          fail($sformatf("side %0d lane training starts with payload not held", s));
        training[s] = 1'b1;
        phase[s] = PH_JOINT;
      end
      joint_mask = want[0];
      joint_due = cycle + lane_delay;
      joint_starts++;
    end
    if (phase[0] == PH_JOINT && cycle >= joint_due) begin
      changes++;
      lanes = joint_mask;
      taken.push_back(joint_mask);
      for (int s = 0; s < 2; s++) begin
        training[s] = 1'b0;
        phase[s] = PH_NONE;
        if (rst_n[s] && req[s] && mask[s] == joint_mask) begin
          ack[s] <= 1'b1;
          phase[s] = PH_ACKED;
        end
      end
    end
    tx_ready[0] <= paced(0);
    tx_ready[1] <= paced(1);
  end

endmodule
