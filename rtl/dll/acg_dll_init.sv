module acg_dll_init
  import acg_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_link_enable,
    input  logic        [        7:0] i_ctrl_interval,
    // good flit at the receive decision
    input  logic                      i_flit_valid,
    input  logic        [        1:0] i_flit_kind,
    input  logic        [EPOCH_W-1:0] i_flit_epoch,
    input  logic        [EPOCH_W-1:0] i_flit_peer,
    input  credit_vec_t               i_flit_credit,
    output logic                      o_accept,
    output logic                      o_malformed,
    // transmit side
    input  logic                      i_link_down,
    input  logic                      i_init_sent,
    input  logic                      i_store_busy,
    output logic                      o_init_req,
    output logic                      o_answer,
    // link state
    output logic                      o_link_up,
    output logic                      o_link_reset,
    output logic                      o_peer_reset,
    output logic                      o_leaving,
    output logic        [EPOCH_W-1:0] o_epoch,
    output logic        [EPOCH_W-1:0] o_rec_epoch,
    output logic                      o_credit_init,
    output credit_vec_t               o_credit_grant
);

  typedef enum logic [1:0] {
    LINK_QUIET = 2'd0,
    LINK_INIT  = 2'd1,
    LINK_UP    = 2'd2
  } link_state_e;

  link_state_e               state_r;
  logic                      up_r;
  link_state_e               state_nxt;
  logic        [EPOCH_W-1:0] epoch_r;
  logic        [EPOCH_W-1:0] epoch_nxt;
  logic        [EPOCH_W-1:0] rec_r;
  logic        [EPOCH_W-1:0] rec_nxt;
  logic        [EPOCH_W-1:0] rec_seen;
  logic                      is_init;
  logic                      is_session;
  logic                      match;
  logic                      going_up;
  logic                      leaving;
  logic                      answer_nxt;
  logic                      peer_reset;
  logic                      record_grant;
  logic                      answer_r;
  logic                      link_reset_r;
  logic                      peer_reset_r;
  logic                      credit_init_r;
  credit_vec_t               grant_r;
  logic        [        7:0] init_timer_r;
  logic                      init_req_r;

  function automatic logic [EPOCH_W-1:0] epoch_inc(input logic [EPOCH_W-1:0] epoch);
    return (epoch == '1) ? EPOCH_W'(1) : epoch + 1'b1;
  endfunction

  assign is_init = (i_flit_kind == FLIT_INIT);
  assign is_session = (i_flit_kind == FLIT_PAYLOAD) || (i_flit_kind == FLIT_CONTROL);

  // an init flit of a known epoch is matched in the cycle that records it
  assign rec_seen = ((state_r == LINK_INIT) && is_init && (i_flit_epoch != '0)) ?
      i_flit_epoch : rec_r;
  assign match = (i_flit_epoch == rec_seen) && (rec_seen != '0) &&
      (i_flit_peer == epoch_r) && (epoch_r != '0);

  assign going_up = i_flit_valid && (state_r == LINK_INIT) && match && !i_link_down;
  assign peer_reset = i_flit_valid && (state_r == LINK_UP) && is_init && (i_flit_epoch != rec_r);
  assign leaving = (state_r == LINK_UP) && (peer_reset || i_link_down);
  assign record_grant = i_flit_valid && (state_r == LINK_INIT) && is_init && (i_flit_epoch != '0);

  assign o_accept = i_flit_valid && is_session && !leaving &&
      (going_up || ((state_r == LINK_UP) && match));
  assign o_malformed = i_flit_valid && (state_r == LINK_UP) && !leaving &&
      !is_init && !(is_session && match);
  assign answer_nxt = i_flit_valid && is_init && !leaving &&
      (going_up || ((state_r == LINK_UP) && (i_flit_epoch == rec_r)));

  always_comb begin
    state_nxt = state_r;
    epoch_nxt = epoch_r;
    rec_nxt   = rec_r;
    case (state_r)
      LINK_QUIET: begin
        if (i_link_enable) state_nxt = LINK_INIT;
      end
      LINK_INIT: begin
        if (i_flit_valid && (epoch_r == '0)) begin
          epoch_nxt = (i_flit_peer == '0) ? EPOCH_W'(1) : epoch_inc(i_flit_peer);
        end
        // the header hold is not reset and is loaded before its crc is known
        if (i_flit_valid) rec_nxt = rec_seen;
        if (going_up) state_nxt = LINK_UP;
      end
      LINK_UP: begin
        if (leaving) begin
          state_nxt = LINK_INIT;
          epoch_nxt = epoch_inc(epoch_r);
        end
      end
      default: state_nxt = LINK_QUIET;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= LINK_QUIET;
      up_r          <= 1'b0;
      epoch_r       <= '0;
      rec_r         <= '0;
      answer_r      <= 1'b0;
      link_reset_r  <= 1'b0;
      peer_reset_r  <= 1'b0;
      credit_init_r <= 1'b0;
      grant_r       <= '0;
    end else begin
      state_r       <= state_nxt;
      up_r          <= (state_nxt == LINK_UP);
      epoch_r       <= epoch_nxt;
      rec_r         <= rec_nxt;
      answer_r      <= answer_nxt;
      link_reset_r  <= leaving;
      peer_reset_r  <= peer_reset;
      credit_init_r <= going_up;
      if (record_grant) grant_r <= i_flit_credit;
    end
  end

  // init flits every ctrl_interval cycles while initializing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r != LINK_INIT)) begin
      init_timer_r <= '0;
      init_req_r   <= 1'b0;
    end else if (i_init_sent) begin
      init_timer_r <= i_ctrl_interval;
      init_req_r   <= 1'b0;
    end else if (!init_req_r) begin
      if (init_timer_r == '0) init_req_r <= 1'b1;
      else init_timer_r <= init_timer_r - 1'b1;
    end
  end

  // grants are only true once old granules have drained
  assign o_init_req     = init_req_r && (state_r == LINK_INIT) && !i_store_busy;
  assign o_answer       = answer_r;
  assign o_link_up      = up_r;
  assign o_link_reset   = link_reset_r;
  assign o_peer_reset   = peer_reset_r;
  assign o_leaving      = leaving;
  assign o_epoch        = epoch_r;
  assign o_rec_epoch    = rec_r;
  assign o_credit_init  = credit_init_r;
  assign o_credit_grant = grant_r;

`ifndef SYNTHESIS
  a_up_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) up_r == (state_r == LINK_UP));
  a_up_has_epochs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_link_up |-> (epoch_r != '0) && (rec_r != '0));
  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {LINK_QUIET, LINK_INIT, LINK_UP});
  a_record_good_flit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rec_nxt != rec_r) |-> i_flit_valid);
  a_init_only_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init_sent |-> state_r == LINK_INIT);
`endif

endmodule
