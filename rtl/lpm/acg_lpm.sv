module acg_lpm
  import acg_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_link_enable,
    // verilator lint_off UNUSEDSIGNAL
    input  pm_cfg_t                i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    output logic       [LANES-1:0] o_pcs_lane_mask,
    output logic                   o_pcs_req,
    input  logic                   i_pcs_ack,
    output logic                   o_lanes_up,
    output logic                   o_pay_hold,
    input  logic                   i_pay_stopped,
    output pm_fields_t             o_pm_tx,
    input  logic                   i_pm_rx_valid,
    input  pm_fields_t             i_pm_rx,
    input  logic                   i_tx_beat,
    input  logic                   i_rx_beat,
    input  logic       [      7:0] i_backlog,
    input  logic                   i_tx_quiet,
    output width_e                 o_width
);

  localparam logic [LANES-1:0] MASK_X4 = '1;

  typedef enum logic [1:0] {
    ST_DOWN,
    ST_REQUEST,
    ST_RELEASE,
    ST_UP
  } state_e;

  state_e state_r;
  state_e state_nxt;
  logic req_r;
  logic req_nxt;
  logic [LANES-1:0] mask_r;
  logic [LANES-1:0] mask_nxt;
  logic lanes_up_r;
  logic lanes_up_nxt;

  // pcs lane handshake
  always_comb begin
    state_nxt    = state_r;
    req_nxt      = req_r;
    mask_nxt     = mask_r;
    lanes_up_nxt = lanes_up_r;
    unique case (state_r)
      ST_DOWN: begin
        // after a reset the pcs can still be acknowledging the request from before it
        if (i_link_enable && !i_pcs_ack) begin
          state_nxt = ST_REQUEST;
          req_nxt   = 1'b1;
          mask_nxt  = MASK_X4;
        end
      end
      ST_REQUEST: begin
        if (i_pcs_ack) begin
          state_nxt = ST_RELEASE;
          req_nxt   = 1'b0;
        end
      end
      ST_RELEASE: begin
        if (!i_pcs_ack) begin
          state_nxt    = ST_UP;
          lanes_up_nxt = 1'b1;
        end
      end
      ST_UP:   ;
      default: state_nxt = ST_DOWN;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= ST_DOWN;
      req_r      <= 1'b0;
      mask_r     <= '0;
      lanes_up_r <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      req_r      <= req_nxt;
      mask_r     <= mask_nxt;
      lanes_up_r <= lanes_up_nxt;
    end
  end

  assign o_pcs_req       = req_r;
  assign o_pcs_lane_mask = mask_r;
  assign o_lanes_up      = lanes_up_r;
  assign o_width         = lanes_up_r ? WIDTH_X4 : WIDTH_IDLE;

  // fixed at x4 until the predictor and the width handshake are in
  assign o_pay_hold      = 1'b0;
  assign o_pm_tx         = '{target: WIDTH_X4, agree: 1'b0, quiesced: 1'b0, mask: MASK_X4, id: '0};

  // The peer's power fields, the traffic counts and the quiet flags feed the predictor and the
  // width handshake, which this block does not have yet.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{i_pay_stopped, i_pm_rx_valid, i_pm_rx, i_tx_beat, i_rx_beat, i_backlog,
                    i_tx_quiet};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  logic rst_n_q;
  logic req_q;
  logic ack_q;
  logic lanes_up_q;
  logic [LANES-1:0] mask_q;

  always_ff @(posedge i_clk) begin
    rst_n_q    <= i_rst_n;
    req_q      <= o_pcs_req;
    ack_q      <= i_pcs_ack;
    lanes_up_q <= o_lanes_up;
    mask_q     <= o_pcs_lane_mask;
  end

  a_mask_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rst_n_q && o_pcs_req && req_q |-> o_pcs_lane_mask == mask_q);
  a_req_after_ack_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rst_n_q && o_pcs_req && !req_q |-> !ack_q);
  a_req_held_until_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rst_n_q && req_q && !o_pcs_req |-> ack_q);
  a_up_after_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rst_n_q && o_lanes_up && !lanes_up_q |-> !o_pcs_req && !ack_q);
`endif

endmodule
