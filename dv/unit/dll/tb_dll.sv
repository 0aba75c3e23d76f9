module tb_dll;
  import acg_pkg::*;
  `include "acg_crc_dpi.svh"

  localparam int unsigned SIDES = 2;
  localparam int unsigned HALF = 1 << (SEQ_W - 1);
  localparam int unsigned NAK_INTERVALS = 3;
  // count register and timer restart, then up to two beats of a flit already being framed
  localparam int NAK_SLACK = 4;
  localparam int unsigned PAUSE_AFTER = 50;
  localparam int unsigned CREDIT_BURST = 8;
  localparam int unsigned CREDIT_SPACING = 5;
  // width changes: the target, the wait before a change counts as stuck, and the latest lane
  // request after the last flit taken whole, the output stage and the request register with
  // two cycles to spare
  localparam int unsigned CHANGE_LIMIT = 2000;
  localparam int unsigned CHANGE_WAIT = 20000;
  localparam int unsigned REQUEST_SLACK = 4;
  localparam int unsigned SAME_DELAY = 16;
  // a flit is taken whole 5 cycles after it starts at x4 with the pcs always ready
  localparam int unsigned DRAIN_X4 = 5;
  // on an idle link at x4: an init flit's last beat in to the first beat of its answer out, and
  // the frame, crc and output stages between an owed acknowledge and the wire
  localparam int unsigned ANSWER_DELAY = 7;
  localparam int unsigned ACK_STAGES = 3;
  localparam int PCS_IDLE = 0;
  localparam int PCS_WAIT = 1;
  localparam int PCS_JOINT = 2;
  localparam int PCS_ACKED = 3;
  // a flit whose last beat the channel hands over in cycle c is checked by the receiver in
  // cycle c + 3, and its beats reach the unpacker in the two cycles after that
  localparam int CHECK_DELAY = 3;
  localparam int CUT_ROUND_LIMIT = 20000;

  typedef struct {
    pay_beat_t  beat;
    logic [7:0] epoch;
    longint     cycle;
  } sent_t;

  typedef struct {
    longint            due;
    logic [BEAT_W-1:0] data;
    logic              last;
    logic              fec;
    logic              bad;
  } wire_t;

  logic                      clk = 1'b0;
  longint                    cycle = 0;
  int                        errors = 0;

  // test settings
  string                     test_name;
  int                        max_cycles;
  int                        traffic_cycles;
  int                        delay;
  int                        load             [SIDES];
  int                        pace;
  int                        flip_ppm;
  int                        drop_ppm;
  int                        fec_ppm;
  int                        reset_at;
  int                        reset_len;
  int                        hold_ppm;
  int                        min_rate;
  int                        latency_mode;
  int                        lanes_delay;
  int                        seed;
  int                        err_side;
  int                        blackout_at;
  int                        blackout_len;
  int                        cfg_timeout;
  int                        cfg_limit;
  int                        cfg_ack_delay;
  int                        cfg_interval;
  int                        duplicates_seen  [SIDES];
  logic                      rst_prev         [SIDES];
  int                        expect_dups;
  int                        expect_down;
  int                        dup_ppm;
  int                        dup_init;
  int                        reset_side;
  int                        busy_until;
  logic                      store_busy       [SIDES];
  int                        duplicated_total;
  wire_t                     last_beat0       [SIDES];
  int                        link_downs       [SIDES];
  int                        nak_test;
  int                        nak_pause;
  int                        base_load;
  logic                      drop_next_payload[SIDES];
  logic                      cut              [SIDES];
  int                        payload_sent     [SIDES];
  logic        [  NAK_W-1:0] nak_sent         [SIDES];
  int                        credit_lost;
  int                        stale_reset;
  int                        dup_lag;
  int                        blank_flits      [SIDES];
  int                        cut_flits        [SIDES];
  int                        proto_mid_flit;
  logic                      proto_pending;
  credit_vec_t               payload_credit   [SIDES];
  logic                      corrupt_armed    [SIDES];
  credit_vec_t               corrupt_credit   [SIDES];
  int                        corrupted_kind   [SIDES];
  longint                    reset_cycle      [SIDES];
  longint                    deliver_floor    [SIDES];
  logic                      stale_armed;
  longint                    second_reset_at;
  int                        stale_resets;
  logic        [EPOCH_W-1:0] old_epochs       [    $];
  longint                    nak_moves        [SIDES] [  $];
  int                        proto_error_at;
  int                        proto_side;
  int                        busy_after_error;
  err_report_t               proto_report;
  int                        proto_downs      [SIDES];
  int                        bad_epoch_at;
  logic                      bad_epoch_armed;
  logic                      bad_epoch_flit;
  logic        [ BEAT_W-1:0] bad_beat0;
  link_hdr_t                 bad_header;
  int                        header_reports;
  int                        pause_test;
  int                        nak_once;
  int                        ctrl_repeat;
  int                        dup_payload_lag;
  int                        check_dup_ack;
  longint                    ack_deadline     [SIDES];
  int                        late_acks;
  int                        crc_exact;
  int                        corrupt_seen     [SIDES];
  int                        fec_beat         [SIDES];
  int                        expect_wrap;
  int                        wrap_replays     [SIDES];
  int                        replays_since    [SIDES];
  logic        [EPOCH_W-1:0] last_rx_epoch    [SIDES];
  logic        [EPOCH_W-1:0] stale_epoch      [SIDES];
  int                        session_flits    [SIDES];
  logic        [  SEQ_W-1:0] ack_hist         [SIDES] [  $];
  logic                      inject_beat      [SIDES];
  longint                    inject_cycle     [SIDES];
  err_report_t               rx_error_in      [SIDES];
  longint                    ctrl_cycles      [SIDES] [  $];
  err_report_t               error_out        [SIDES];
  logic                      credit_over_in   [SIDES];
  int                        proto_credit;

  // link taken down around the output beats of a committed flit at side 0
  string                     rx_cut;
  int                        cut_rounds;
  int                        cuts_done;
  int                        cut_offset;
  logic                      cut_hold         [SIDES];
  longint                    cut_release_at;
  logic                      cut_armed;
  logic                      cut_predict;
  longint                    cut_give_up;
  longint                    cut_check;
  longint                    cut_error_at;
  longint                    cut_reset;
  pay_beat_t                 cut_beat         [    2];
  logic                      cut_out_valid    [    2];
  pay_beat_t                 cut_out          [    2];
  logic        [EPOCH_W-1:0] cut_epoch;
  logic                      fresh_seen;
  pay_beat_t                 fresh_beat       [    2];
  int                        fresh_step;
  int                        burst_beats      [SIDES];

  // power managers and lanes of the width tests
  int                        lpm_mode;
  int                        width_test;
  int                        history_len;
  int                        lane_delay;
  logic                      dll_lanes_up     [SIDES];
  logic                      dll_hold         [SIDES];
  pm_fields_t                dll_pm           [SIDES];
  logic                      pm_sent          [SIDES];
  logic                      pm_rx_init       [SIDES];
  logic        [  LANES-1:0] lpm_mask         [SIDES];
  logic                      lpm_req          [SIDES];
  logic                      lpm_lanes_up     [SIDES];
  logic                      lpm_hold         [SIDES];
  pm_fields_t                lpm_pm           [SIDES];
  width_e                    lpm_width        [SIDES];
  logic                      pcs_ack          [SIDES];
  int                        pcs_phase        [SIDES];
  logic        [  LANES-1:0] pcs_want         [SIDES];
  longint                    pcs_due          [SIDES];
  logic        [  LANES-1:0] pcs_lanes;
  logic                      pcs_training;
  logic                      pcs_stopping;
  longint                    joint_due;
  logic                      change_open;
  logic                      req_prev         [SIDES];
  longint                    quiesced_out     [SIDES];
  longint                    last_flit_out    [SIDES];
  logic                      last_quiesced    [SIDES];
  int                        requests_checked;

  // init epochs and control flit intervals
  longint                    release_cycle    [SIDES];
  logic                      heard            [SIDES] [256];
  int                        init_damage;
  logic                      damage_armed;
  logic                      damage_flit;
  longint                    damage_until;
  logic        [EPOCH_W-1:0] damaged_epoch;
  int                        damage_inits;
  int                        stale_hold;
  logic                      stale_hold_armed;
  logic                      stale_hold_done;
  int                        quiet_inits      [SIDES];
  longint                    init_starts      [SIDES] [  $];
  logic                      rx_init_head     [SIDES];
  longint                    up_at            [SIDES];
  longint                    init_arrivals    [SIDES] [  $];
  logic                      control_starts   [SIDES] [longint];
  longint                    ctrl_port        [SIDES] [  $];
  logic        [  NAK_W-1:0] ctrl_port_nak    [SIDES] [  $];

  // error log reports
  typedef struct {
    logic [ERR_CAUSE_W-1:0] cause;
    logic [SLOT_W-1:0]      data;
  } report_t;
  err_report_t               err_crc         [SIDES];
  err_report_t               err_nak         [SIDES];
  err_report_t               err_replay      [SIDES];
  err_report_t               err_down        [SIDES];
  report_t                   crc_expect      [SIDES]          [$];
  logic        [ BEAT_W-1:0] rx_beat0_seen   [SIDES];
  logic                      rx_fec0_seen    [SIDES];
  logic        [  NAK_W-1:0] nak_model       [SIDES];
  logic                      down_replay_prev[SIDES];
  logic                      down_proto_prev [SIDES];
  logic                      down_credit_prev[SIDES];
  logic        [EPOCH_W-1:0] epoch_prev      [SIDES];
  int                        crc_reports     [SIDES];
  int                        gap_naks        [SIDES];
  int                        timer_naks      [SIDES];
  int                        replay_reports  [SIDES];
  int                        nak_rx_events   [SIDES];
  int                        down_reports    [SIDES]          [5];

  // per-side signals
  logic                      rst_n           [SIDES];
  logic                      pay_valid       [SIDES];
  logic                      pay_ready       [SIDES];
  pay_beat_t                 pay             [SIDES];
  logic                      tx_valid        [SIDES];
  logic                      tx_ready        [SIDES];
  logic        [ BEAT_W-1:0] tx_data         [SIDES];
  logic                      tx_last         [SIDES];
  logic                      rx_valid        [SIDES];
  logic        [ BEAT_W-1:0] rx_data         [SIDES];
  logic                      rx_last         [SIDES];
  logic                      rx_fec          [SIDES];
  logic                      out_valid       [SIDES];
  pay_beat_t                 out_beat        [SIDES];
  credit_vec_t               credit_cum      [SIDES];
  logic                      credit_init     [SIDES];
  credit_vec_t               credit_grant    [SIDES];
  logic                      credit_update   [SIDES];
  credit_vec_t               credit_peer     [SIDES];
  logic                      link_up         [SIDES];
  logic                      link_reset      [SIDES];
  logic        [EPOCH_W-1:0] epoch           [SIDES];
  logic                      lanes_up        [SIDES];
  logic                      pay_hold        [SIDES];
  logic                      pay_stopped     [SIDES];
  pm_fields_t                pm_tx           [SIDES];
  logic                      pm_rx_valid     [SIDES];
  pm_fields_t                pm_rx           [SIDES];
  logic                      tx_quiet        [SIDES];
  csr_cfg_t                  cfg             [SIDES];
  csr_event_t                events          [SIDES];
  csr_event_t                events_reg      [SIDES];
  err_report_t               error_reg       [SIDES];

  // models
  sent_t                     accepted        [SIDES]          [$];
  pay_beat_t                 tx_pending      [SIDES]          [$];
  logic        [        7:0] tx_pending_epoch[SIDES]          [$];
  longint                    tx_accept_cycle [SIDES]          [$];
  wire_t                     channel         [SIDES]          [$];
  pay_beat_t                 history0        [logic   [20:0]];
  pay_beat_t                 history1        [logic   [20:0]];
  int                        fresh_next      [logic   [ 8:0]];
  longint                    rx_flit_cycle   [SIDES]          [$];
  logic        [ BEAT_W-1:0] tx_beat0        [SIDES];
  logic                      tx_have0        [SIDES];
  longint                    tx_beat0_cycle  [SIDES];
  logic                      out_second      [SIDES];
  logic                      drop_flit       [SIDES];
  int                        flip_beat       [SIDES];
  int                        flip_bit        [SIDES];
  logic                      fec_flit        [SIDES];
  int unsigned               serial          [SIDES];
  credit_vec_t               last_peer       [SIDES];
  credit_vec_t               credit_model    [SIDES];
  credit_vec_t               credit_hist     [SIDES]          [$];
  logic                      sources_on;
  logic                      credits_on;

  // statistics
  int                        delivered       [SIDES];
  int                        empty_beats     [SIDES];
  int                        fresh_flits     [SIDES];
  int                        replay_flits    [SIDES];
  int                        control_flits   [SIDES];
  int                        init_flits      [SIDES];
  int                        crc_seen        [SIDES];
  int                        replays         [SIDES];
  int                        resets_seen     [SIDES];
  int                        up_count        [SIDES];
  int                        window_accepts  [SIDES];
  int                        window_cycles;
  int                        max_tx_latency;
  int                        max_rx_latency;
  int                        dropped_total;
  int                        flipped_total;

  always #1 clk = ~clk;

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    acg_dll u_dll (
        .i_clk             (clk),
        .i_rst_n           (rst_n[s]),
        .i_pay_valid       (pay_valid[s]),
        .o_pay_ready       (pay_ready[s]),
        .i_pay             (pay[s]),
        .o_tx_valid        (tx_valid[s]),
        .i_tx_ready        (tx_ready[s]),
        .o_tx_data         (tx_data[s]),
        .o_tx_last         (tx_last[s]),
        .i_rx_valid        (rx_valid[s]),
        .i_rx_data         (rx_data[s]),
        .i_rx_last         (rx_last[s]),
        .i_rx_fec_err      (rx_fec[s]),
        .o_rx_valid        (out_valid[s]),
        .o_rx              (out_beat[s]),
        .i_credit_cum      (credit_cum[s]),
        .o_credit_init     (credit_init[s]),
        .o_credit_grant    (credit_grant[s]),
        .o_credit_update   (credit_update[s]),
        .o_credit_cum      (credit_peer[s]),
        .o_link_up         (link_up[s]),
        .o_link_reset      (link_reset[s]),
        .o_epoch           (epoch[s]),
        .i_lanes_up        (dll_lanes_up[s]),
        .i_pay_hold        (dll_hold[s]),
        .o_pay_stopped     (pay_stopped[s]),
        .i_pm_tx           (dll_pm[s]),
        .o_pm_sent         (pm_sent[s]),
        .o_pm_rx_valid     (pm_rx_valid[s]),
        .o_pm_rx_init      (pm_rx_init[s]),
        .o_pm_rx           (pm_rx[s]),
        .o_tx_quiet        (tx_quiet[s]),
        .i_store_busy      (store_busy[s]),
        .i_rx_error        (rx_error_in[s]),
        .i_credit_overflow (credit_over_in[s]),
        .o_error           (error_reg[s]),
        .o_err_crc         (err_crc[s]),
        .o_err_nak         (err_nak[s]),
        .o_err_replay_limit(err_replay[s]),
        .o_err_link_down   (err_down[s]),
        .i_cfg             (cfg[s]),
        .o_events          (events_reg[s])
    );

    // The width tests take the power fields, payload hold and lanes from a power manager, the
    // other tests from the test sequence.
    assign dll_lanes_up[s] = (lpm_mode != 0) ? lpm_lanes_up[s] : lanes_up[s];
    assign dll_hold[s]     = (lpm_mode != 0) ? lpm_hold[s] : pay_hold[s];
    assign dll_pm[s]       = (lpm_mode != 0) ? lpm_pm[s] : pm_tx[s];

    acg_lpm u_lpm (
        .i_clk          (clk),
        .i_rst_n        (rst_n[s]),
        .i_link_enable  (cfg[s].link_enable),
        .i_link_up      (link_up[s]),
        .i_cfg          (cfg[s].pm),
        .o_pcs_lane_mask(lpm_mask[s]),
        .o_pcs_req      (lpm_req[s]),
        .i_pcs_ack      (pcs_ack[s]),
        .o_lanes_up     (lpm_lanes_up[s]),
        .o_pay_hold     (lpm_hold[s]),
        .i_pay_stopped  (pay_stopped[s]),
        .o_pm_tx        (lpm_pm[s]),
        .i_pm_sent      (pm_sent[s]),
        .i_pm_rx_valid  (pm_rx_valid[s]),
        .i_pm_rx_init   (pm_rx_init[s]),
        .i_pm_rx        (pm_rx[s]),
        .i_tx_quiet     (tx_quiet[s]),
        .i_tx_valid     (tx_valid[s]),
        .i_tx_ready     (tx_ready[s]),
        .i_rx_valid     (rx_valid[s]),
        .i_backlog      (8'd0),
        .o_width        (lpm_width[s])
    );

    // The report and the counter pulses leave through a register. The checks below follow
    // them at their source, and the outputs must repeat that a cycle later.
    csr_event_t  events_prev;
    err_report_t error_prev;
    logic        live_prev;

    assign events[s]    = u_dll.events_nxt;
    assign error_out[s] = u_dll.error_nxt;

    always @(negedge clk) begin
      if (live_prev && rst_n[s]) begin
        if (events_reg[s] !== events_prev) fail($sformatf("side %0d o_events not registered", s));
        if (error_reg[s].valid !== error_prev.valid ||
            (error_prev.valid && error_reg[s] !== error_prev)) begin
          fail($sformatf("side %0d o_error not registered", s));
        end
      end
      events_prev = events[s];
      error_prev  = error_out[s];
      live_prev   = rst_n[s];
    end
  end

  // link reset only when leaving link up, never from the block's own reset
  for (genvar s = 0; s < SIDES; s++) begin : g_link_reset
    logic pulse;
    logic up_before;
    assign pulse = link_reset[s];
    // register the previous cycle by hand, $past of it returned the current value in verilator
    always_ff @(posedge clk) up_before <= rst_n[s] && link_up[s];
    // registers hold random values until the first reset edge
    a_link_reset_leaves_up :
    assert property (@(posedge clk) disable iff (cycle < 2) pulse |-> rst_n[s] && up_before)
    else fail($sformatf("side %0d link reset while not leaving link up", s));
  end

  function automatic int chance(input int ppm);
    return ($urandom_range(999_999) < ppm) ? 1 : 0;
  endfunction

  function automatic pay_beat_t make_beat(input int side, input int unsigned number);
    pay_beat_t beat;
    for (int w = 0; w < PAY_W / 32; w++) beat.slots[w*32+:32] = $urandom;
    beat.slots[31:0]  = number;
    beat.slots[39:32] = 8'(side + 1);
    beat.map          = SLOT_MAP_W'($urandom);
    return beat;
  endfunction

  function automatic logic [20:0] hist_key(input int side, input logic [7:0] ep,
                                           input logic [SEQ_W-1:0] seq);
    return {1'(side), ep, seq};
  endfunction

  function automatic logic [8:0] session_key(input int side, input logic [7:0] ep);
    return {1'(side), ep};
  endfunction

  task automatic fail(input string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endtask

  // pcs pacing
  function automatic logic ready_pattern(input int side);
    if (lpm_mode != 0) begin
      if (pcs_training || (pcs_stopping && !tx_have0[side])) return 1'b0;
      case (pcs_lanes)
        4'b1111: return 1'b1;
        4'b0011: return (cycle % 2) == 0;
        4'b0001: return (cycle % 4) == 0;
        default: return 1'b0;
      endcase
    end
    case (pace)
      1: return (((cycle + side) % 4) == 0);
      2: return chance(600_000) != 0;
      3: return (((cycle + side) % 2) == 0);
      default: return 1'b1;
    endcase
  endfunction

  function automatic logic [LANES-1:0] lane_mask(input width_e width);
    case (width)
      WIDTH_X4: return 4'b1111;
      WIDTH_X2: return 4'b0011;
      WIDTH_X1: return 4'b0001;
      default:  return 4'b0000;
    endcase
  endfunction

  task automatic reset_side_models(input int side);
    credit_model[side] = '0;
    serial[side]       = serial[side] + 1000;
  endtask

  // transmitted flit check
  task automatic check_tx_flit(input int s, input logic [BEAT_W-1:0] beat0,
                               input logic [BEAT_W-1:0] beat1, input longint beat0_cycle);
    link_hdr_t hdr;
    link_trl_t trl;
    pay_beat_t first;
    pay_beat_t second;
    logic [31:0] expect_crc;
    logic [20:0] key;
    logic [8:0] own_key;
    logic [8:0] peer_key;
    int p;
    p          = 1 - s;
    hdr        = link_hdr_t'(beat0[SLOT_W-1:0]);
    trl        = link_trl_t'(beat1[BEAT_W-1-:SLOT_W]);
    expect_crc = acg_zlib_crc32({beat1[8*(FLIT_BYTES-BEAT_BYTES-4)-1:0], beat0});
    // a payload flit cut by the link going down leaves with its crc inverted
    if (trl.crc === ~expect_crc && hdr.kind == FLIT_PAYLOAD && !link_up[s]) begin
      cut_flits[s]++;
      return;
    end
    if (trl.crc !== expect_crc)
      fail($sformatf("side %0d crc %h expected %h", s, trl.crc, expect_crc));
    if (hdr.node !== cfg[s].node_id) fail($sformatf("side %0d node field %0d", s, hdr.node));
    if (hdr.rsvd !== '0 || trl.rsvd !== '0) fail($sformatf("side %0d reserved bits set", s));
    first.map    = hdr.slot_map;
    first.slots  = beat0[BEAT_W-1:SLOT_W];
    second.map   = trl.slot_map;
    second.slots = beat1[PAY_W-1:0];
    case (hdr.kind)
      FLIT_INIT: begin
        init_flits[s]++;
        payload_credit[s] = '0;
        if (hdr.credit !== cfg[s].grant) fail($sformatf("side %0d init grants", s));
        if (hdr.seq !== '0) fail($sformatf("side %0d init seq", s));
        if (first !== '0 || second !== '0) fail($sformatf("side %0d init flit with payload", s));
        // nothing received is used in the quiet time, and only good init flits are recorded
        if (beat0_cycle - release_cycle[s] < longint'(cfg[s].replay_timeout)) begin
          quiet_inits[s]++;
          if (hdr.peer_epoch !== '0)
            fail($sformatf(
                 "side %0d init flit in its quiet time with peer_epoch %0d", s, hdr.peer_epoch));
        end else if (hdr.peer_epoch !== '0 && !heard[s][hdr.peer_epoch]) begin
          fail($sformatf(
               "side %0d init flit with peer_epoch %0d, which no good init flit carried",
               s,
               hdr.peer_epoch
               ));
        end
        if (s == 1 && damage_flit == 1'b0 && cycle < damage_until) damage_inits++;
      end
      FLIT_CONTROL: begin
        control_flits[s]++;
        ctrl_port[s].push_back(beat0_cycle);
        control_starts[s][beat0_cycle] = 1'b1;
        ctrl_port_nak[s].push_back(hdr.nak);
        check_credit_field(s, hdr);
        check_ack_field(s, hdr);
        if (hdr.epoch == '0 || hdr.peer_epoch == '0) fail($sformatf("side %0d control epochs", s));
        if (first !== '0 || second !== '0) fail($sformatf("side %0d control flit with payload", s));
      end
      FLIT_PAYLOAD: begin
        check_credit_field(s, hdr);
        check_ack_field(s, hdr);
        if (hdr.epoch == '0 || hdr.peer_epoch == '0) fail($sformatf("side %0d payload epochs", s));
        key     = hist_key(s, hdr.epoch, hdr.seq);
        own_key = session_key(s, hdr.epoch);
        if (!fresh_next.exists(own_key)) fresh_next[own_key] = 0;
        // beats queued but never framed when a session closed are dropped
        while (tx_pending[s].size() != 0 && tx_pending_epoch[s][0] != hdr.epoch) begin
          begin
            void'(tx_pending[s].pop_front());
            void'(tx_pending_epoch[s].pop_front());
          end
          void'(tx_accept_cycle[s].pop_front());
        end
        if (tx_pending[s].size() != 0 && first === tx_pending[s][0]) begin
          // fresh flit
          begin
            void'(tx_pending[s].pop_front());
            void'(tx_pending_epoch[s].pop_front());
          end
          if (latency_mode != 0) begin
            longint acc;
            acc = tx_accept_cycle[s].pop_front();
            if (int'(beat0_cycle - acc) > max_tx_latency) max_tx_latency = int'(beat0_cycle - acc);
          end else begin
            void'(tx_accept_cycle[s].pop_front());
          end
          if (int'(hdr.seq) != (fresh_next[own_key] % (1 << SEQ_W))) begin
            fail($sformatf(
                 "side %0d fresh seq %0d expected %0d",
                 s,
                 hdr.seq,
                 fresh_next[own_key] % (1 << SEQ_W)
                 ));
          end
          fresh_next[own_key] = fresh_next[own_key] + 1;
          if (tx_pending[s].size() != 0 && second === tx_pending[s][0]) begin
            begin
              void'(tx_pending[s].pop_front());
              void'(tx_pending_epoch[s].pop_front());
            end
            void'(tx_accept_cycle[s].pop_front());
          end else if (second !== '0) begin
            fail($sformatf(
                 "side %0d beat 1 of seq %0d is neither the next beat nor empty", s, hdr.seq));
          end
          history0[key] = first;
          history1[key] = second;
          fresh_flits[s]++;
        end else if (first === '0 && second === '0 &&
                     int'(hdr.seq) == (fresh_next[own_key] % (1 << SEQ_W))) begin
          // blank flit of the link layer, only for a return no payload flit has carried
          if (hdr.credit === payload_credit[s])
            fail($sformatf("side %0d blank flit seq %0d without a new credit return", s, hdr.seq));
          fresh_next[own_key] = fresh_next[own_key] + 1;
          history0[key]       = first;
          history1[key]       = second;
          blank_flits[s]++;
        end else begin
          // replayed flit
          replay_flits[s]++;
          if (!history0.exists(key)) begin
            fail(
                $sformatf(
                "side %0d payload seq %0d epoch %0d matches no accepted beat", s, hdr.seq, hdr.epoch
                ));
          end else if (history0[key] !== first || history1[key] !== second) begin
            fail($sformatf("side %0d replay of seq %0d differs from the original", s, hdr.seq));
          end
        end
      end
      default: fail($sformatf("side %0d flit kind %0d", s, hdr.kind));
    endcase
    if (hdr.kind == FLIT_PAYLOAD) payload_credit[s] = hdr.credit;
    last_quiesced[s] = hdr.kind != FLIT_INIT && hdr.pm.quiesced &&
        hdr.pm.mask == lane_mask(width_e'(hdr.pm.target));
    if (last_quiesced[s] && quiesced_out[s] < 0) quiesced_out[s] = cycle;
    // nak field changes
    if (hdr.kind != FLIT_INIT && hdr.nak != nak_sent[s]) begin
      nak_moves[s].push_back(beat0_cycle);
      nak_sent[s] = hdr.nak;
    end

    // ack never ahead of what the peer has sent
    if (hdr.kind != FLIT_INIT) begin
      int sent;
      peer_key = session_key(p, hdr.peer_epoch);
      sent     = fresh_next.exists(peer_key) ? fresh_next[peer_key] : 0;
      if (((sent - (int'(hdr.ack) + 1)) & ((1 << SEQ_W) - 1)) >= HALF) begin
        fail($sformatf("side %0d ack %0d ahead of %0d flits sent by the peer", s, hdr.ack, sent));
      end
    end
  endtask

  // the credit field must be a value presented at i_credit_cum in the recent past
  task automatic check_credit_field(input int s, input link_hdr_t hdr);
    int hit;
    if (hdr.epoch != epoch[s]) return;
    hit = 0;
    foreach (credit_hist[s][i]) if (credit_hist[s][i] === hdr.credit) hit = 1;
    if (hit == 0) fail($sformatf("side %0d credit field %h was never presented", s, hdr.credit));
  endtask

  // The ack field must be a recent count of the flits this side delivered in the session, so a
  // replayed flit carries the ack of its resend and not of its first send.
  task automatic check_ack_field(input int s, input link_hdr_t hdr);
    int hit;
    if (hdr.epoch != epoch[s]) return;
    hit = 0;
    foreach (ack_hist[s][i]) if (ack_hist[s][i] === hdr.ack) hit = 1;
    if (hit == 0)
      fail($sformatf("side %0d ack field %0d is not a recent delivery count", s, hdr.ack));
  endtask

  // committed beat check: in order, once, losses only across a session change
  task automatic check_rx_beat(input int s, input pay_beat_t beat);
    int p;
    int found;
    p = 1 - s;
    if (beat === '0) begin
      empty_beats[s]++;
      return;
    end
    found = -1;
    foreach (accepted[p][i]) begin
      if (accepted[p][i].beat === beat) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf("side %0d delivered a beat that was never sent or was already delivered", s));
      return;
    end
    if (accepted[p][found].epoch == stale_epoch[s]) begin
      fail($sformatf(
           "side %0d delivered beat %0d of a session closed by its link reset",
           s,
           accepted[p][found].beat.slots[31:0]
           ));
    end
    last_rx_epoch[s] = accepted[p][found].epoch;
    if (accepted[p][found].cycle < deliver_floor[s]) begin
      fail($sformatf(
           "side %0d delivered beat %0d, accepted before the peer's reset",
           s,
           accepted[p][found].beat.slots[31:0]
           ));
    end
    for (int i = 0; i < found; i++) begin
      if (accepted[p][i].epoch == accepted[p][found].epoch) begin
        fail(
            $sformatf(
            "side %0d lost or reordered beat %0d of the session", s, accepted[p][i].beat.slots[31:0]
            ));
        break;
      end
    end
    for (int i = 0; i <= found; i++) void'(accepted[p].pop_front());
    delivered[s]++;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "default";
    if (!$value$plusargs("cycles=%d", traffic_cycles)) traffic_cycles = 20000;
    if (!$value$plusargs("delay=%d", delay)) delay = 20;
    if (!$value$plusargs("load_a=%d", load[0])) load[0] = 100;
    if (!$value$plusargs("load_b=%d", load[1])) load[1] = 100;
    if (!$value$plusargs("pace=%d", pace)) pace = 0;
    if (!$value$plusargs("flip_ppm=%d", flip_ppm)) flip_ppm = 0;
    if (!$value$plusargs("drop_ppm=%d", drop_ppm)) drop_ppm = 0;
    if (!$value$plusargs("fec_ppm=%d", fec_ppm)) fec_ppm = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("reset_len=%d", reset_len)) reset_len = 16;
    if (!$value$plusargs("hold_ppm=%d", hold_ppm)) hold_ppm = 0;
    if (!$value$plusargs("min_rate=%d", min_rate)) min_rate = 0;
    if (!$value$plusargs("latency=%d", latency_mode)) latency_mode = 0;
    if (!$value$plusargs("lanes_delay=%d", lanes_delay)) lanes_delay = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("err_side=%d", err_side)) err_side = 2;
    if (!$value$plusargs("expect_dups=%d", expect_dups)) expect_dups = 0;
    if (!$value$plusargs("expect_down=%d", expect_down)) expect_down = 0;
    if (!$value$plusargs("dup_ppm=%d", dup_ppm)) dup_ppm = 0;
    if (!$value$plusargs("dup_init=%d", dup_init)) dup_init = 0;
    if (!$value$plusargs("reset_side=%d", reset_side)) reset_side = 1;
    if (!$value$plusargs("busy_until=%d", busy_until)) busy_until = 0;
    duplicated_total = 0;
    if (!$value$plusargs("blackout_at=%d", blackout_at)) blackout_at = 0;
    if (!$value$plusargs("blackout_len=%d", blackout_len)) blackout_len = 0;
    if (!$value$plusargs("nak_repeat=%d", nak_test)) nak_test = 0;
    if (!$value$plusargs("credit_lost=%d", credit_lost)) credit_lost = 0;
    if (!$value$plusargs("stale_reset=%d", stale_reset)) stale_reset = 0;
    if (!$value$plusargs("dup_lag=%d", dup_lag)) dup_lag = 0;
    if (!$value$plusargs("nak_pause=%d", nak_pause)) nak_pause = 100;
    if (!$value$plusargs("proto_error_at=%d", proto_error_at)) proto_error_at = 0;
    if (!$value$plusargs("proto_side=%d", proto_side)) proto_side = 0;
    if (!$value$plusargs("busy_after_error=%d", busy_after_error)) busy_after_error = 0;
    if (!$value$plusargs("bad_epoch_at=%d", bad_epoch_at)) bad_epoch_at = 0;
    if (!$value$plusargs("timeout_pause=%d", pause_test)) pause_test = 0;
    if (!$value$plusargs("nak_once=%d", nak_once)) nak_once = 0;
    if (!$value$plusargs("ctrl_repeat=%d", ctrl_repeat)) ctrl_repeat = 0;
    if (!$value$plusargs("dup_payload_lag=%d", dup_payload_lag)) dup_payload_lag = 0;
    if (!$value$plusargs("check_dup_ack=%d", check_dup_ack)) check_dup_ack = 0;
    if (!$value$plusargs("crc_exact=%d", crc_exact)) crc_exact = 0;
    if (!$value$plusargs("proto_credit=%d", proto_credit)) proto_credit = 0;
    if (!$value$plusargs("expect_wrap=%d", expect_wrap)) expect_wrap = 0;
    if (!$value$plusargs("proto_mid_flit=%d", proto_mid_flit)) proto_mid_flit = 0;
    if (!$value$plusargs("lpm=%d", lpm_mode)) lpm_mode = 0;
    if (!$value$plusargs("width_test=%d", width_test)) width_test = 0;
    if (!$value$plusargs("lane_delay=%d", lane_delay)) lane_delay = 1000;
    // a flit framed before lane training leaves after it, with the fields of that time
    history_len = (lpm_mode != 0) ? lane_delay + 64 : 64;
    if (!$value$plusargs("init_damage=%d", init_damage)) init_damage = 0;
    if (!$value$plusargs("stale_hold=%d", stale_hold)) stale_hold = 0;
    if (!$value$plusargs("rx_cut=%s", rx_cut)) rx_cut = "";
    // a good init flit is checked two cycles after the flit before it at the earliest, so the
    // peer reset has one round
    cut_rounds  = (rx_cut == "") ? 0 : (rx_cut == "peer_init") ? 1 : 3;
    cuts_done   = 0;
    cut_offset  = 0;
    cut_predict = 1'b0;
    cut_clear();
    damage_armed     = init_damage != 0;
    damage_flit      = 1'b0;
    damage_until     = -1;
    damaged_epoch    = '0;
    damage_inits     = 0;
    stale_hold_armed = 1'b0;
    stale_hold_done  = 1'b0;
    pcs_lanes        = 4'b1111;
    pcs_training     = 1'b0;
    pcs_stopping     = 1'b0;
    joint_due        = 0;
    change_open      = 1'b0;
    requests_checked = 0;
    proto_pending    = 1'b0;
    bad_epoch_armed  = 1'b0;
    bad_epoch_flit   = 1'b0;
    header_reports   = 0;
    late_acks        = 0;
    max_cycles       = traffic_cycles + 40000;
    void'($urandom(seed));
  end

  // configuration
  initial begin
    if (!$value$plusargs("replay_timeout=%d", cfg_timeout)) cfg_timeout = 1024;
    if (!$value$plusargs("replay_limit=%d", cfg_limit)) cfg_limit = 16;
    if (!$value$plusargs("ack_delay=%d", cfg_ack_delay)) cfg_ack_delay = 16;
    if (!$value$plusargs("ctrl_interval=%d", cfg_interval)) cfg_interval = 64;
    for (int s = 0; s < SIDES; s++) begin
      duplicates_seen[s]        = 0;
      link_downs[s]             = 0;
      cfg[s]                    = '0;
      cfg[s].node_id            = NODE_W'(5 + 7 * s);
      cfg[s].link_enable        = 1'b1;
      cfg[s].grant[CR_REQ_HDR]  = GRANT_REQ_HDR + CREDIT_W'(s);
      cfg[s].grant[CR_REQ_DATA] = GRANT_REQ_DATA;
      cfg[s].grant[CR_RSP_HDR]  = GRANT_RSP_HDR - CREDIT_W'(s);
      cfg[s].grant[CR_RSP_DATA] = GRANT_RSP_DATA;
      cfg[s].replay_timeout     = 16'(cfg_timeout);
      cfg[s].replay_limit       = 8'(cfg_limit);
      cfg[s].ack_delay          = 8'(cfg_ack_delay);
      cfg[s].ctrl_interval      = 8'(cfg_interval);
      pm_tx[s]                  = '0;
      pm_tx[s].target           = WIDTH_X4;
      pm_tx[s].mask             = 4'b1111;
      pay_valid[s]              = 1'b0;
      pay[s]                    = '0;
      tx_ready[s]               = 1'b0;
      rx_valid[s]               = 1'b0;
      rx_data[s]                = '0;
      rx_last[s]                = 1'b0;
      rx_fec[s]                 = 1'b0;
      credit_cum[s]             = '0;
      credit_model[s]           = '0;
      lanes_up[s]               = 1'b0;
      pay_hold[s]               = 1'b0;
      rst_n[s]                  = 1'b0;
      store_busy[s]             = 1'b0;
      tx_have0[s]               = 1'b0;
      out_second[s]             = 1'b0;
      serial[s]                 = 1;
      last_peer[s]              = '0;
      delivered[s]              = 0;
      empty_beats[s]            = 0;
      fresh_flits[s]            = 0;
      replay_flits[s]           = 0;
      control_flits[s]          = 0;
      init_flits[s]             = 0;
      crc_seen[s]               = 0;
      replays[s]                = 0;
      resets_seen[s]            = 0;
      up_count[s]               = 0;
      window_accepts[s]         = 0;
      drop_flit[s]              = 1'b0;
      flip_beat[s]              = -1;
      flip_bit[s]               = 0;
      fec_flit[s]               = 1'b0;
      drop_next_payload[s]      = 1'b0;
      cut[s]                    = 1'b0;
      payload_sent[s]           = 0;
      nak_sent[s]               = '0;
      blank_flits[s]            = 0;
      cut_flits[s]              = 0;
      payload_credit[s]         = '0;
      corrupt_armed[s]          = 1'b0;
      corrupt_credit[s]         = '0;
      corrupted_kind[s]         = -1;
      reset_cycle[s]            = 0;
      deliver_floor[s]          = 0;
      proto_downs[s]            = 0;
      ack_deadline[s]           = -1;
      corrupt_seen[s]           = 0;
      crc_reports[s]            = 0;
      gap_naks[s]               = 0;
      timer_naks[s]             = 0;
      replay_reports[s]         = 0;
      nak_rx_events[s]          = 0;
      nak_model[s]              = '0;
      down_replay_prev[s]       = 1'b0;
      down_proto_prev[s]        = 1'b0;
      down_credit_prev[s]       = 1'b0;
      epoch_prev[s]             = '0;
      credit_over_in[s]         = 1'b0;
      foreach (down_reports[s][c]) down_reports[s][c] = 0;
      fec_beat[s]      = 0;
      wrap_replays[s]  = 0;
      replays_since[s] = 0;
      last_rx_epoch[s] = '0;
      stale_epoch[s]   = '0;
      session_flits[s] = 0;
      inject_beat[s]   = 1'b0;
      inject_cycle[s]  = -1;
      burst_beats[s]   = 0;
      cut_hold[s]      = 1'b0;
      ctrl_cycles[s].delete();
      rx_error_in[s]   = '0;
      pcs_ack[s]       = 1'b0;
      pcs_phase[s]     = PCS_IDLE;
      pcs_due[s]       = 0;
      req_prev[s]      = 1'b0;
      quiesced_out[s]  = -1;
      last_flit_out[s] = -1;
      last_quiesced[s] = 1'b0;
      release_cycle[s] = 0;
      quiet_inits[s]   = 0;
      rx_init_head[s]  = 1'b0;
      up_at[s]         = -1;
      foreach (heard[s][e]) heard[s][e] = 1'b0;
    end
    window_cycles   = 0;
    max_tx_latency  = 0;
    max_rx_latency  = 0;
    dropped_total   = 0;
    flipped_total   = 0;
    sources_on      = 1'b0;
    credits_on      = 1'b0;
    stale_armed     = 1'b0;
    second_reset_at = -1;
    stale_resets    = 0;
  end

  // main loop
  always @(posedge clk) begin
    cycle <= cycle + 1;

    // unpacker reports
    for (int s = 0; s < SIDES; s++) begin
      rx_error_in[s]    <= '0;
      credit_over_in[s] <= 1'b0;
    end
    // With proto_mid_flit at x1 pacing, the report waits for a payload flit half framed on that
    // side, with its pipeline full and the next pcs ready two cycles after the report, so the link
    // goes down before the second beat can be framed.
    if (proto_error_at != 0 && cycle == proto_error_at) proto_pending = 1'b1;
    if (proto_pending && (proto_mid_flit == 0 || ((((cycle + proto_side) % 4) == 2) &&
        (proto_side == 0 ? (g_side[0].u_dll.u_tx.u_frame.in_flit_r &&
                            g_side[0].u_dll.u_tx.u_frame.payload_open_r &&
                            g_side[0].u_dll.u_tx.u_frame.a_valid_r &&
                            g_side[0].u_dll.u_tx.u_crc.b_valid_r &&
                            g_side[0].u_dll.u_tx.u_out.out_valid_r) :
                           (g_side[1].u_dll.u_tx.u_frame.in_flit_r &&
                            g_side[1].u_dll.u_tx.u_frame.payload_open_r &&
                            g_side[1].u_dll.u_tx.u_frame.a_valid_r &&
                            g_side[1].u_dll.u_tx.u_crc.b_valid_r &&
                            g_side[1].u_dll.u_tx.u_out.out_valid_r))))) begin
      proto_pending      = 1'b0;
      proto_report.valid = 1'b1;
      proto_report.cause = CAUSE_HEADER_IN_TXN;
      proto_report.slot  = FLIT_SLOT_W'(9);
      proto_report.data  = {$urandom, $urandom, $urandom, $urandom};
      if (proto_credit != 0) credit_over_in[proto_side] <= 1'b1;
      else rx_error_in[proto_side] <= proto_report;
    end
    if (bad_epoch_at != 0 && cycle == bad_epoch_at) bad_epoch_armed = 1'b1;

    // reset sequence
    for (int s = 0; s < SIDES; s++) begin
      if (cycle == 4) rst_n[s] <= 1'b1;
      if (cycle == 4 + lanes_delay) lanes_up[s] <= 1'b1;
    end
    if (reset_at != 0 && cycle == reset_at) begin
      if (stale_reset != 0) old_epochs.push_back(epoch[reset_side]);
      rst_n[reset_side] <= 1'b0;
      reset_cycle[reset_side] = cycle;
      reset_side_models(reset_side);
    end
    if (reset_at != 0 && cycle == reset_at + reset_len) begin
      rst_n[reset_side] <= 1'b1;
      stale_armed      = stale_reset != 0;
      stale_hold_armed = stale_hold != 0;
    end
    if (cycle == second_reset_at) begin
      rst_n[reset_side] <= 1'b0;
      reset_cycle[reset_side] = cycle;
      reset_side_models(reset_side);
      stale_resets++;
    end
    if (second_reset_at > 0 && cycle == second_reset_at + reset_len) rst_n[reset_side] <= 1'b1;

    for (int s = 0; s < SIDES; s++) begin
      int p;
      p = 1 - s;

      credit_hist[s].push_back(credit_cum[s]);
      if (credit_hist[s].size() > history_len) void'(credit_hist[s].pop_front());

      // transmit side: channel entry and flit check
      if (rst_n[s] && tx_valid[s] && tx_ready[s]) begin
        wire_t item;
        link_hdr_t head;
        head = link_hdr_t'(tx_data[s][SLOT_W-1:0]);
        if (!tx_last[s]) begin
          if (tx_have0[s]) fail($sformatf("side %0d two beat 0 in a row", s));
          tx_have0[s]       = 1'b1;
          tx_beat0[s]       = tx_data[s];
          tx_beat0_cycle[s] = cycle;
          drop_flit[s]      = chance(drop_ppm) != 0;
          flip_beat[s]      = chance(flip_ppm) != 0 ? int'($urandom_range(1)) : -1;
          flip_bit[s]       = int'($urandom_range(BEAT_W - 1));
          fec_flit[s]       = chance(fec_ppm) != 0;
          fec_beat[s]       = int'($urandom_range(1));
          if (err_side != 2 && err_side != s) begin
            drop_flit[s] = 1'b0;
            flip_beat[s] = -1;
            fec_flit[s]  = 1'b0;
          end
          if (blackout_len != 0 && cycle >= blackout_at && cycle < blackout_at + blackout_len &&
              (err_side == 2 || err_side == s)) begin
            drop_flit[s] = 1'b1;
          end
          if (drop_next_payload[s] && head.kind == FLIT_PAYLOAD) begin
            drop_flit[s]         = 1'b1;
            drop_next_payload[s] = 1'b0;
          end else if (cut[s]) begin
            drop_flit[s] = 1'b1;
          end
          if (corrupt_armed[s] && head.kind != FLIT_INIT && head.credit === corrupt_credit[s]) begin
            corrupt_armed[s]  = 1'b0;
            corrupted_kind[s] = int'(head.kind);
            flip_beat[s]      = 0;
            flip_bit[s]       = SLOT_W + 3;
          end
          if (stale_armed && s == reset_side && head.kind == FLIT_INIT && head.epoch != '0 &&
              head.peer_epoch != '0) begin
            // reset again while this init flit and the peer's duplicated ones are in flight
            stale_armed     = 1'b0;
            second_reset_at = cycle + 1;
            old_epochs.push_back(head.epoch);
          end
          // The first init flit of side 0 with a known epoch that side 1 takes in initialization
          // has its epoch damaged, and the flits behind it are dropped for a while.
          if (s == 0 && damage_armed && head.kind == FLIT_INIT && head.epoch != '0 && rst_n[1] &&
              !link_up[1] && cycle - release_cycle[1] > longint'(cfg[1].replay_timeout) + 8) begin
            damage_armed = 1'b0;
            damage_flit  = 1'b1;
            damage_until = cycle + init_damage;
            flip_beat[s] = -1;
            fec_flit[s]  = 1'b0;
            drop_flit[s] = 1'b0;
          end else if (s == 0 && cycle < damage_until) begin
            drop_flit[s] = 1'b1;
          end
          // a payload flit of side 1 is given a wrong epoch and a good crc
          bad_epoch_flit = 1'b0;
          if (bad_epoch_armed && s == 1 && head.kind == FLIT_PAYLOAD && !drop_flit[s]) begin
            bad_epoch_armed = 1'b0;
            bad_epoch_flit  = 1'b1;
            flip_beat[s]    = -1;
            fec_flit[s]     = 1'b0;
          end
          if (!drop_flit[s] && head.kind == FLIT_PAYLOAD) payload_sent[s]++;
          if (drop_flit[s]) dropped_total++;
          if (flip_beat[s] >= 0 || fec_flit[s]) flipped_total++;
        end else begin
          if (!tx_have0[s]) fail($sformatf("side %0d beat 1 without beat 0", s));
          tx_have0[s]      = 1'b0;
          last_flit_out[s] = cycle;
          last_quiesced[s] = 1'b0;
          check_tx_flit(s, tx_beat0[s], tx_data[s], tx_beat0_cycle[s]);
        end
        if (!drop_flit[s]) begin
          item.due  = cycle + delay;
          item.data = tx_data[s];
          item.last = tx_last[s];
          item.fec  = fec_flit[s] && (fec_beat[s] == int'(tx_last[s]));
          item.bad  = fec_flit[s] || (flip_beat[s] >= 0) || (s == 0 && damage_flit);
          if (s == 0 && damage_flit) begin
            if (!tx_last[s]) begin
              link_hdr_t changed;
              changed               = link_hdr_t'(item.data[SLOT_W-1:0]);
              changed.epoch         = changed.epoch ^ 8'h80;
              damaged_epoch         = changed.epoch;
              item.data[SLOT_W-1:0] = changed;
            end else begin
              damage_flit = 1'b0;
            end
          end
          if (flip_beat[s] == int'(tx_last[s])) item.data[flip_bit[s]] = ~item.data[flip_bit[s]];
          if (bad_epoch_flit && s == 1) begin
            if (!tx_last[s]) begin
              link_hdr_t changed;
              changed               = link_hdr_t'(item.data[SLOT_W-1:0]);
              changed.epoch         = (changed.epoch ^ 8'h5A) == '0 ? 8'h01 : changed.epoch ^ 8'h5A;
              item.data[SLOT_W-1:0] = changed;
              bad_beat0             = item.data;
              bad_header            = changed;
            end else begin
              item.data[BEAT_W-1-:CRC_W] =
                  acg_zlib_crc32({item.data[8*(FLIT_BYTES-BEAT_BYTES-4)-1:0], bad_beat0});
              bad_epoch_flit = 1'b0;
            end
          end
          channel[s].push_back(item);
          // The channel may deliver a whole flit twice. It carries one beat a cycle, so an init
          // flit is repeated only while no queued beat is overdue. Init flits sent back to back
          // (CTRL_INTERVAL below 2) would otherwise grow its delay without bound.
          if (!tx_last[s]) begin
            last_beat0[s] = item;
          end else if (chance(
                  dup_ppm
              ) != 0 || (dup_init != 0 && last_beat0[s].data[1:0] == FLIT_INIT &&
                         channel[s][0].due >= cycle)) begin
            wire_t copy0;
            wire_t copy1;
            copy0 = last_beat0[s];
            copy1 = item;
            // a duplicated init flit may trail its original, holding up the flits behind it
            if (copy0.data[1:0] == FLIT_INIT) begin
              copy0.due = copy0.due + dup_lag;
              copy1.due = copy1.due + dup_lag;
            end else if (copy0.data[1:0] == FLIT_PAYLOAD) begin
              // a late copy arrives after its ack has gone, so only a new ack can answer it
              copy0.due = copy0.due + dup_payload_lag;
              copy1.due = copy1.due + dup_payload_lag;
            end
            channel[s].push_back(copy0);
            channel[s].push_back(copy1);
            duplicated_total++;
          end
        end
      end
      if (!rst_n[s]) tx_have0[s] = 1'b0;

      // channel delivery to the peer, held back while a cut is aimed
      if (cut_hold[s] && cut_release_at >= 0 && cycle >= cut_release_at) cut_hold[s] = 1'b0;
      if (!cut_hold[s] && channel[s].size() != 0 && channel[s][0].due <= cycle) begin
        wire_t item;
        link_hdr_t seen;
        item = channel[s].pop_front();
        seen = link_hdr_t'(item.data[SLOT_W-1:0]);
        if (item.last && item.bad && rst_n[p] &&
            (p == 0 ? !g_side[0].u_dll.quiet_r : !g_side[1].u_dll.quiet_r)) begin
          corrupt_seen[p]++;
          crc_expect[p].push_back('{cause: (rx_fec0_seen[p] || item.fec) ? 4'd2 : 4'd1,
                                  data: rx_beat0_seen[p][SLOT_W-1:0]});
        end
        if (!item.last) begin
          rx_beat0_seen[p] = item.data;
          rx_fec0_seen[p]  = item.fec;
        end else if (!item.bad) begin
          link_hdr_t first;
          first = link_hdr_t'(rx_beat0_seen[p][SLOT_W-1:0]);
          if (first.kind == FLIT_INIT && first.epoch != '0) heard[p][first.epoch] = 1'b1;
        end
        // the reset side is reset again with an init flit of a known epoch in its receive hold
        if (stale_hold_armed && p == reset_side && !item.last && seen.kind == FLIT_INIT &&
            seen.epoch != '0 && rst_n[p] &&
            cycle - release_cycle[p] > longint'(cfg[p].replay_timeout) + 8) begin
          stale_hold_armed = 1'b0;
          stale_hold_done  = 1'b1;
          second_reset_at  = cycle + 4;
        end
        rx_valid[p] <= 1'b1;
        rx_data[p]  <= item.data;
        rx_last[p]  <= item.last;
        rx_fec[p]   <= item.fec;
        if (!item.last && seen.kind == FLIT_PAYLOAD) begin
          rx_flit_cycle[p].push_back(cycle + 1);
        end
        if (s == 1 && item.last && !item.bad) cut_capture(item.data);
      end else begin
        rx_valid[p] <= 1'b0;
        rx_data[p]  <= {BEAT_W{1'bx}};
        rx_last[p]  <= 1'bx;
        rx_fec[p]   <= 1'bx;
      end

      tx_ready[s] <= ready_pattern(s);
      store_busy[s] <= ((s == 1) && (cycle < busy_until)) ||
          ((s == proto_side) && proto_error_at != 0 && cycle >= proto_error_at &&
           cycle < proto_error_at + busy_after_error);

      // source of payload beats
      if (rst_n[s] && pay_valid[s] && pay_ready[s]) begin
        sent_t entry;
        if (dll_hold[s] && pay_stopped[s]) fail($sformatf("side %0d took a beat while stopped", s));
        entry.beat  = pay[s];
        entry.epoch = epoch[s];
        entry.cycle = cycle;
        accepted[s].push_back(entry);
        tx_pending[s].push_back(pay[s]);
        tx_pending_epoch[s].push_back(epoch[s]);
        tx_accept_cycle[s].push_back(cycle);
        serial[s]++;
        inject_cycle[s] = cycle;
        if (sources_on && window_cycles > 0) window_accepts[s]++;
        pay_valid[s] <= 1'b0;
      end
      begin
        logic taken;
        logic offer;
        taken = rst_n[s] && pay_valid[s] && pay_ready[s];
        if (pay_valid[s] && !taken) begin
          // the packer may keep filling a beat it offers
          if (chance(100_000) != 0) pay[s] <= make_beat(s, serial[s]);
        end else begin
          if (latency_mode != 0) offer = sources_on && (s == 0) && ((cycle % 200) == 0);
          else offer = sources_on && ($urandom_range(99) < load[s]);
          if (inject_beat[s]) begin
            offer          = 1'b1;
            inject_beat[s] = 1'b0;
          end
          if (burst_beats[s] > 0) begin
            offer = 1'b1;
            burst_beats[s]--;
          end
          pay_valid[s] <= offer;
          if (offer) pay[s] <= make_beat(s, serial[s]);
        end
      end

      // payload hold from the power manager
      if (hold_ppm != 0 && chance(hold_ppm) != 0) pay_hold[s] <= !pay_hold[s];
      if (!sources_on) pay_hold[s] <= 1'b0;
      if (dll_hold[s] && pay_stopped[s] && pay_ready[s])
        fail($sformatf("side %0d ready while stopped", s));

      // own credit returns
      if (credits_on && chance(125_000) != 0) begin
        int ch;
        ch                  = int'($urandom_range(NUM_CREDITS - 1));
        credit_model[s][ch] = credit_model[s][ch] + 1'b1;
      end
      if ((rst_n[s] && link_reset[s]) || !rst_n[s]) credit_model[s] = '0;
      credit_cum[s] <= credit_model[s];

      // committed beats
      if (rst_n[s] && out_valid[s]) begin
        if (!out_second[s] && latency_mode != 0 && rx_flit_cycle[s].size() != 0) begin
          longint arrived;
          arrived = rx_flit_cycle[s].pop_front();
          if (int'(cycle - arrived) > max_rx_latency) max_rx_latency = int'(cycle - arrived);
        end
        if (!out_second[s]) session_flits[s]++;
        out_second[s] = !out_second[s];
        check_rx_beat(s, out_beat[s]);
      end else if (rst_n[s] && out_second[s]) begin
        fail($sformatf("side %0d beat 1 did not follow beat 0", s));
        out_second[s] = 1'b0;
      end

      // peer fields
      if (rst_n[s] && credit_init[s]) begin
        up_count[s]++;
        if (credit_grant[s] !== cfg[p].grant) fail($sformatf("side %0d grant mismatch", s));
        last_peer[s] = '0;
      end
      if (rst_n[s] && credit_update[s]) begin
        for (int ch = 0; ch < NUM_CREDITS; ch++) begin
          if (((credit_peer[s][ch] - last_peer[s][ch]) & 12'h800) != 0) begin
            fail($sformatf(
                 "side %0d credit %0d went back from %0d to %0d",
                 s,
                 ch,
                 last_peer[s][ch],
                 credit_peer[s][ch]
                 ));
          end
        end
        last_peer[s] = credit_peer[s];
      end
      if (rst_n[s] && credit_init[s] && proto_error_at != 0 && s == proto_side &&
          cycle > proto_error_at && cycle < proto_error_at + busy_after_error) begin
        fail($sformatf("side %0d came up while old granules were held", s));
      end
      check_reports(s);

      if (rst_n[s] && link_reset[s]) begin
        resets_seen[s]++;
        replays_since[s] = 0;
        stale_epoch[s]   = last_rx_epoch[s];
        session_flits[s] = 0;
        deliver_floor[s] = reset_cycle[p];
        // beats of the closed session that were never committed are lost
        rx_flit_cycle[s].delete();
      end
      if (rst_n[s] && events[s].crc_error) crc_seen[s]++;
      if (rst_n[s] && events[s].replay) begin
        replays[s]++;
        replays_since[s]++;
        if (s == 0 ? (g_side[0].u_dll.u_replay.tail_r + g_side[0].u_dll.u_replay.count_r >
                      REPLAY_FLITS) :
                     (g_side[1].u_dll.u_replay.tail_r + g_side[1].u_dll.u_replay.count_r >
                      REPLAY_FLITS)) begin
          wrap_replays[s]++;
        end
      end
      if (rst_n[s] && (s == 0 ? g_side[0].u_dll.u_replay.progress :
                                g_side[1].u_dll.u_replay.progress)) begin
        replays_since[s] = 0;
      end
      if (rst_n[s] && events[s].flit_tx_control) ctrl_cycles[s].push_back(cycle);
      if (rst_n[s] && events[s].malformed) begin
        if (error_out[s].valid !== 1'b1) fail($sformatf("side %0d malformed without a report", s));
        if (rx_error_in[s].valid && error_out[s] !== rx_error_in[s])
          fail($sformatf("side %0d unpacker report not passed on", s));
        if (rx_error_in[s].valid && !events[s].link_down && link_up[s])
          fail($sformatf("side %0d unpacker report did not take the link down", s));
        if (error_out[s].cause == CAUSE_LINK_HEADER) begin
          header_reports++;
          if (bad_epoch_at == 0 || s != 0 || error_out[s].slot !== '0 ||
              error_out[s].data !== bad_header) begin
            fail($sformatf("side %0d unexpected link header report", s));
          end
          if (events[s].link_down)
            fail($sformatf("side %0d link header report took the link down", s));
        end
      end
      if (rst_n[s] && error_out[s].valid && !events[s].malformed)
        fail($sformatf("side %0d report without the malformed event", s));
      if (rst_n[s] && (s == 0 ? g_side[0].u_dll.u_rx.ack_force_r : g_side[1].u_dll.u_rx.ack_force_r))
        duplicates_seen[s]++;
      if (rst_n[s] && events[s].link_down) begin
        link_downs[s]++;
        if (rx_error_in[s].valid || credit_over_in[s]) begin
          proto_downs[s]++;
        end else if (replays_since[s] != cfg_limit) begin
          fail($sformatf(
               "side %0d link down after %0d replays without progress, limit %0d",
               s,
               replays_since[s],
               cfg_limit
               ));
        end
        replays_since[s] = 0;
      end
      if (rst_n[s] && store_busy[s] && events[s].flit_tx_init)
        fail($sformatf("side %0d sent an init flit while old granules were held", s));

      // a dropped duplicate is acked within the ack delay
      if (check_dup_ack != 0 && rst_n[s]) begin
        if (events[s].flit_tx_payload || events[s].flit_tx_control) ack_deadline[s] = -1;
        else if (ack_deadline[s] >= 0 && cycle > ack_deadline[s]) begin
          late_acks++;
          fail($sformatf("side %0d dropped a duplicate and sent no ack in time", s));
          ack_deadline[s] = -1;
        end
        if (s == 0 ? g_side[0].u_dll.u_rx.ack_force_r : g_side[1].u_dll.u_rx.ack_force_r) begin
          if (ack_deadline[s] < 0) ack_deadline[s] = cycle + cfg_ack_delay + 4;
        end
      end

      // recent delivery counts for the ack field check
      ack_hist[s].push_back(SEQ_W'(session_flits[s] - 1));
      if (ack_hist[s].size() > history_len) void'(ack_hist[s].pop_front());

      // epochs heard since reset, init flit starts and answers
      if (!rst_n[s]) begin
        foreach (heard[s][e]) heard[s][e] = 1'b0;
        init_starts[s].delete();
      end else if (!rst_prev[s]) begin
        release_cycle[s] = cycle;
      end
      if (rst_n[s] && events[s].flit_tx_init && up_count[s] == 0) init_starts[s].push_back(cycle);
      // init flits that reach a side up for a while, which sends nothing else on a quiet link
      if (rst_n[s] && rx_valid[s]) begin
        if (!rx_last[s]) begin
          rx_init_head[s] = rx_data[s][1:0] == FLIT_INIT;
        end else if (rx_init_head[s] && link_up[s] && up_at[s] >= 0 && cycle > up_at[s] + 50) begin
          init_arrivals[s].push_back(cycle);
        end
      end
      if (rst_n[s] && credit_init[s]) up_at[s] = cycle;
      if (!rst_n[s] || link_reset[s]) up_at[s] = -1;

      // Lane requests of a width change follow a flit with the quiesced fields. Flits that the
      // side still sends behind it (acknowledges, repeats) carry the same fields, and the request
      // may wait until they too have been taken whole, but not longer.
      if (lpm_mode != 0 && rst_n[s]) begin
        if (lpm_req[s] && !req_prev[s] && change_open) begin
          requests_checked++;
          if (quiesced_out[s] < 0 || quiesced_out[s] >= cycle) begin
            fail($sformatf(
                 "side %0d requested lanes %b before a flit with the quiesced fields left",
                 s,
                 lpm_mask[s]
                 ));
          end else begin
            $display(
                "side %0d: lane request %b %0d cycles after the quiesced flit left, %0d after the last flit",
                s, lpm_mask[s], cycle - quiesced_out[s], cycle - last_flit_out[s]);
            if (!last_quiesced[s])
              fail($sformatf(
                   "side %0d requested lanes %b after a flit without the quiesced fields",
                   s,
                   lpm_mask[s]
                   ));
            if (cycle - last_flit_out[s] > REQUEST_SLACK)
              fail($sformatf(
                   "side %0d lane request %0d cycles after its last flit left",
                   s,
                   cycle - last_flit_out[s]
                   ));
          end
        end
        req_prev[s] = lpm_req[s];
      end

      // nothing is taken or offered while the link or the block is down
      if (cycle > 2 && !rst_n[s] && !rst_prev[s] && (pay_ready[s] || tx_valid[s] || out_valid[s]))
      begin
        fail($sformatf("side %0d active while in reset", s));
      end
      if (rst_n[s] && pay_ready[s] && !link_up[s])
        fail($sformatf("side %0d ready while link down", s));
      if (!rst_n[s]) begin
        out_second[s]    = 1'b0;
        session_flits[s] = 0;
        replays_since[s] = 0;
        rx_flit_cycle[s].delete();
        tx_pending[s].delete();
        tx_pending_epoch[s].delete();
        tx_accept_cycle[s].delete();
      end
    end
    if (sources_on && link_up[0] && link_up[1]) window_cycles++;
    if (rx_cut != "") cut_step();
    if (lpm_mode != 0) pcs_step();
    for (int s = 0; s < SIDES; s++) rst_prev[s] = rst_n[s];
  end

  // Lanes of the width tests. Beats are taken at the old width until both sides request the same
  // mask. Each side's current flit is then finished, no new flit is taken, and training starts
  // when neither side is inside a flit. A request for the lanes in use is acknowledged without
  // the peer.
  task automatic pcs_step();
    for (int s = 0; s < SIDES; s++) begin
      if (!rst_n[s]) begin
        if (pcs_phase[s] != PCS_JOINT) begin
          pcs_phase[s] = PCS_IDLE;
          pcs_ack[s] <= 1'b0;
        end
      end else begin
        case (pcs_phase[s])
          PCS_IDLE: begin
            if (lpm_req[s] && !pcs_ack[s]) begin
              pcs_want[s]  = lpm_mask[s];
              pcs_due[s]   = (lpm_mask[s] == pcs_lanes) ? cycle + SAME_DELAY : 0;
              pcs_phase[s] = PCS_WAIT;
            end
          end
          PCS_WAIT: begin
            if (pcs_due[s] != 0 && cycle >= pcs_due[s] && !tx_have0[s]) begin
              pcs_ack[s] <= 1'b1;
              pcs_phase[s] = PCS_ACKED;
            end
          end
          PCS_ACKED: begin
            if (!lpm_req[s]) begin
              pcs_ack[s] <= 1'b0;
              pcs_phase[s] = PCS_IDLE;
            end
          end
          default: ;
        endcase
      end
    end
    pcs_stopping = pcs_phase[0] == PCS_WAIT && pcs_phase[1] == PCS_WAIT && pcs_due[0] == 0 &&
        pcs_due[1] == 0 && pcs_want[0] == pcs_want[1];
    if (pcs_stopping && !tx_have0[0] && !tx_have0[1]) begin
      for (int s = 0; s < SIDES; s++) begin
        if (!dll_hold[s]) fail($sformatf("side %0d lane training starts with payload not held", s));
        pcs_phase[s] = PCS_JOINT;
      end
      pcs_training = 1'b1;
      joint_due    = cycle + lane_delay;
    end
    if (pcs_training && cycle >= joint_due) begin
      pcs_training = 1'b0;
      pcs_lanes    = pcs_want[0];
      for (int s = 0; s < SIDES; s++) begin
        pcs_phase[s] = PCS_IDLE;
        if (rst_n[s] && lpm_req[s] && lpm_mask[s] == pcs_lanes) begin
          pcs_ack[s] <= 1'b1;
          pcs_phase[s] = PCS_ACKED;
        end
      end
    end
    pcs_stopping = pcs_stopping && !pcs_training;
    for (int s = 0; s < SIDES; s++) tx_ready[s] <= ready_pattern(s);
  endtask

  // test sequence
  initial begin
    int s_up;
    longint start;
    wait (cycle == 8);
    // link up from random state
    start = cycle;
    while (!(link_up[0] && link_up[1]) && cycle < start + 5000) @(posedge clk);
    if (busy_until != 0 && cycle < busy_until) fail("link came up while old granules were held");
    if (!(link_up[0] && link_up[1])) begin
      fail("link did not come up");
    end else begin
      $display("link up after %0d cycles", cycle - start);
    end
    sources_on = 1'b1;
    credits_on = 1'b1;
    if (nak_test != 0) run_nak_repeat();
    else if (credit_lost != 0) run_credit_lost();
    else if (pause_test != 0) run_timeout_pause();
    else if (nak_once != 0) run_nak_once();
    else if (ctrl_repeat != 0) run_ctrl_repeat();
    else if (width_test != 0) run_width_changes();
    else if (rx_cut != "") run_rx_cut();
    else repeat (traffic_cycles) @(posedge clk);
    credits_on = 1'b0;
    sources_on = 1'b0;

    // drain
    start      = cycle;
    while (cycle < start + 20000) begin
      @(posedge clk);
      if (tx_quiet[0] && tx_quiet[1] && channel[0].size() == 0 && channel[1].size() == 0 &&
          cycle > start + 400 && link_up[0] && link_up[1] && !pay_valid[0] && !pay_valid[1])
        break;
    end
    begin
      int flits_before;
      flits_before = fresh_flits[0] + fresh_flits[1] + replay_flits[0] + replay_flits[1] +
          control_flits[0] + control_flits[1] + init_flits[0] + init_flits[1];
      repeat (300) @(posedge clk);
      if (!(tx_quiet[0] && tx_quiet[1])) fail("link did not drain to quiet");
      if (fresh_flits[0] + fresh_flits[1] + replay_flits[0] + replay_flits[1] +
          control_flits[0] + control_flits[1] + init_flits[0] + init_flits[1] != flits_before)
        fail("flits keep flowing on a quiet link");
    end
    finish_checks();
  end

  // nak repeat, one round per lane mask
  task automatic run_nak_repeat();
    base_load = load[1];
    nak_round(4'b1111, 0, 1'b0);
    nak_round(4'b0011, 0, 1'b0);
    nak_round(4'b0001, 0, 1'b0);
    nak_round(4'b1111, nak_pause, 1'b0);
    nak_round(4'b1111, 0, 1'b1);
  endtask

  // Side 1 loses one payload flit and the next one opens a gap at side 0. Every later flit is
  // then dropped both ways, side 1's own replays included, so the gap is never filled and side
  // 0 keeps repeating its nak. The spacing of the nak changes side 0 sends is measured.
  task automatic nak_round(input logic [LANES-1:0] mask, input int pause, input logic disabled);
    int scale;
    int want;
    int interval;
    int expected;
    int committed;
    int flits;
    longint start;
    case (mask)
      4'b0011: scale = 2;
      4'b0001: scale = 4;
      default: scale = 1;
    endcase
    for (int s = 0; s < SIDES; s++) begin
      pm_tx[s].mask   <= mask;
      pm_tx[s].target <= (mask == 4'b0001) ? WIDTH_X1 : (mask == 4'b0011) ? WIDTH_X2 : WIDTH_X4;
    end
    if (disabled) cfg[0].replay_timeout <= '0;
    repeat (200) @(posedge clk);

    // gap, then cut both directions
    nak_moves[0].delete();
    drop_next_payload[1] = 1'b1;
    wait (!drop_next_payload[1]);
    flits = payload_sent[1];
    wait (payload_sent[1] != flits);
    cut[0]  = 1'b1;
    cut[1]  = 1'b1;
    load[1] = 0;

    // nak changes, the lanes go down once for the pause round
    want    = cfg_timeout * scale;
    start   = cycle;
    while (nak_moves[0].size() < NAK_INTERVALS + 1 &&
           cycle < start + (NAK_INTERVALS + 2) * want + pause + delay) begin
      @(posedge clk);
      if (pause != 0 && nak_moves[0].size() >= 2) begin
        if (cycle == nak_moves[0][1] + PAUSE_AFTER) lanes_up[0] <= 1'b0;
        if (cycle == nak_moves[0][1] + PAUSE_AFTER + pause) lanes_up[0] <= 1'b1;
      end
      if (disabled && nak_moves[0].size() > 1) break;
    end
    lanes_up[0] <= 1'b1;

    if (disabled) begin
      $display("repeat disabled: %0d nak changes in %0d cycles", nak_moves[0].size(),
               cycle - start);
      if (nak_moves[0].size() != 1) begin
        fail($sformatf(
             "nak changed %0d times with the repeat disabled, expected once", nak_moves[0].size()));
      end
    end else begin
      for (int i = 1; i < nak_moves[0].size() && i <= NAK_INTERVALS; i++) begin
        interval = int'(nak_moves[0][i] - nak_moves[0][i-1]);
        expected = want + ((i == 2) ? pause : 0);
        $display("mask %b: nak repeat after %0d cycles, expected %0d", mask, interval, expected);
        if (interval < expected - NAK_SLACK || interval > expected + NAK_SLACK) begin
          fail($sformatf(
               "mask %b: nak repeat after %0d cycles, expected %0d +- %0d",
               mask,
               interval,
               expected,
               NAK_SLACK
               ));
        end
      end
      if (nak_moves[0].size() < NAK_INTERVALS + 1) begin
        fail($sformatf(
             "mask %b: %0d nak changes in %0d cycles, expected %0d",
             mask,
             nak_moves[0].size(),
             cycle - start,
             NAK_INTERVALS + 1
             ));
      end
    end

    // reopen and wait for the gap to fill
    if (disabled) cfg[0].replay_timeout <= 16'(cfg_timeout);
    cut[0]    = 1'b0;
    cut[1]    = 1'b0;
    load[1]   = base_load;
    committed = delivered[0];
    start     = cycle;
    while (delivered[0] == committed && cycle < start + 8 * want + 1000) @(posedge clk);
    if (delivered[0] == committed) fail($sformatf("mask %b: gap not filled after the cut", mask));
    repeat (500) @(posedge clk);
  endtask

  // Side 1 returns a burst of credits while neither side has payload to send, and the first
  // flit that carries the last of them is corrupted. Side 0 must still receive that return.
  task automatic run_credit_lost();
    credit_vec_t final_credit;
    longint start;
    credits_on = 1'b0;
    repeat (300) @(posedge clk);
    for (int i = 0; i < CREDIT_BURST; i++) begin
      credit_model[1][i%NUM_CREDITS] = credit_model[1][i%NUM_CREDITS] + 1'b1;
      repeat (CREDIT_SPACING) @(posedge clk);
    end
    final_credit      = credit_model[1];
    corrupt_credit[1] = final_credit;
    corrupt_armed[1]  = 1'b1;
    start             = cycle;
    while (corrupt_armed[1] && cycle < start + 2000) @(posedge clk);
    if (corrupt_armed[1]) begin
      fail("no flit carried the last credit return");
      corrupt_armed[1] = 1'b0;
    end
    start = cycle;
    while (credit_peer[0] !== final_credit && cycle < start + 3 * cfg_timeout + 8 * delay) begin
      @(posedge clk);
    end
    if (credit_peer[0] !== final_credit) begin
      fail($sformatf("credit return %h lost, side 0 holds %h", final_credit, credit_peer[0]));
    end else begin
      $display("credit return reached side 0 %0d cycles after the corrupted flit (kind %0d)",
               cycle - start, corrupted_kind[1]);
    end
    repeat (500) @(posedge clk);
  endtask

  // Side 0 sends one flit into a cut channel, so the replay timeout must fire. The lanes drop
  // for a while in the middle, and the timeout resumes where it paused.
  task automatic run_timeout_pause();
    longint accepted_at;
    longint start;
    int     replays_start;
    int     measured;
    int     expected;
    credits_on = 1'b0;
    load[0]    = 0;
    load[1]    = 0;
    repeat (600) @(posedge clk);
    cut[0]          = 1'b1;
    replays_start   = replays[0];
    inject_cycle[0] = -1;
    inject_beat[0]  = 1'b1;
    while (inject_cycle[0] < 0) @(posedge clk);
    accepted_at = inject_cycle[0];
    repeat (cfg_timeout / 2) @(posedge clk);
    lanes_up[0] <= 1'b0;
    repeat (pause_test) @(posedge clk);
    lanes_up[0] <= 1'b1;
    start = cycle;
    while (replays[0] == replays_start && cycle < start + 4 * cfg_timeout) @(posedge clk);
    cut[0]   = 1'b0;
    measured = int'(cycle - accepted_at);
    expected = cfg_timeout + pause_test;
    $display("replay %0d cycles after the flit was taken, expected %0d (timeout %0d, pause %0d)",
             measured, expected, cfg_timeout, pause_test);
    if (replays[0] == replays_start) fail("no replay after the timeout");
    else if (measured < expected - 4 || measured > expected + 12)
      fail("replay timeout did not pause while the lanes were down");
    repeat (2000) @(posedge clk);
  endtask

  // one lost flit, one nak change, one replay
  task automatic run_nak_once();
    int base;
    int replays_start;
    base       = load[0];
    credits_on = 1'b0;
    load[0]    = 0;
    load[1]    = 0;
    repeat (600) @(posedge clk);
    nak_moves[1].delete();
    replays_start = replays[0];
    load[0]       = base;
    repeat (300) @(posedge clk);
    drop_next_payload[0] = 1'b1;
    while (drop_next_payload[0]) @(posedge clk);
    repeat (3000) @(posedge clk);
    load[0] = 0;
    repeat (1000) @(posedge clk);
    $display("nak changes %0d, replays %0d", nak_moves[1].size(), replays[0] - replays_start);
    if (nak_moves[1].size() != 1) fail($sformatf("%0d nak changes", nak_moves[1].size()));
    if (replays[0] - replays_start != 1)
      fail($sformatf("%0d replays for one nak", replays[0] - replays_start));
  endtask

  // Unanswered levels are repeated on control flits every CTRL_INTERVAL: an open width
  // handshake on a quiet link, then an outstanding nak whose replay never arrives.
  task automatic run_ctrl_repeat();
    int gap;
    int gaps;
    int base;
    int spacing;
    longint start;
    credits_on = 1'b0;
    base       = load[1];
    load[0]    = 0;
    load[1]    = 0;
    repeat (600) @(posedge clk);
    spacing = (cfg_interval + 1 > DRAIN_X4) ? cfg_interval + 1 : DRAIN_X4;

    // init flits of the bring-up
    for (int s = 0; s < SIDES; s++) begin
      gaps = 0;
      for (int i = 1; i < init_starts[s].size(); i++) begin
        gap = int'(init_starts[s][i] - init_starts[s][i-1]);
        gaps++;
        if (gap != cfg_interval + 2)
          fail($sformatf("side %0d init flits %0d cycles apart, interval %0d", s, gap, cfg_interval
               ));
      end
      $display("side %0d: %0d init flit gaps of %0d cycles", s, gaps, cfg_interval + 2);
      if (gaps < 2) fail($sformatf("side %0d init flit spacing not measured", s));
    end

    // answers to repeated init flits of the peer
    if (dup_init != 0) begin
      gaps = 0;
      for (int s = 0; s < SIDES; s++) begin
        foreach (init_arrivals[s][i]) begin
          gaps++;
          if (!control_starts[s].exists(init_arrivals[s][i] + ANSWER_DELAY))
            fail($sformatf(
                 "side %0d init flit in at %0d not answered %0d cycles later",
                 s,
                 init_arrivals[s][i],
                 ANSWER_DELAY
                 ));
        end
      end
      $display("%0d init flits answered", gaps);
      if (gaps == 0) fail("no init flit answered");
    end

    // one payload flit from side 1, acknowledged on a control flit
    ctrl_port[0].delete();
    inject_beat[1] = 1'b1;
    start          = cycle;
    while (!(out_valid[0] && !out_second[0]) && cycle < start + 1000) @(posedge clk);
    start = cycle;
    while (ctrl_port[0].size() == 0 && cycle < start + 1000) @(posedge clk);
    if (ctrl_port[0].size() == 0) begin
      fail("no acknowledge sent");
    end else begin
      gap = int'(ctrl_port[0][0] - start);
      $display("acknowledge leaves %0d cycles after delivery, delay %0d", gap, cfg_ack_delay);
      if (gap != cfg_ack_delay + ACK_STAGES)
        fail($sformatf(
             "acknowledge leaves %0d cycles after delivery, expected %0d",
             gap,
             cfg_ack_delay + ACK_STAGES
             ));
    end
    repeat (600) @(posedge clk);

    ctrl_cycles[0].delete();
    pm_tx[0].target <= WIDTH_X2;
    repeat (10 * spacing + 20) @(posedge clk);
    gaps = 0;
    for (int i = 1; i < ctrl_cycles[0].size(); i++) begin
      gap = int'(ctrl_cycles[0][i] - ctrl_cycles[0][i-1]);
      gaps++;
      if (gap != spacing)
        fail($sformatf("handshake repeat after %0d cycles, expected %0d", gap, spacing));
    end
    $display("handshake repeated %0d times", gaps);
    if (gaps < 8) fail("handshake level not repeated");
    pm_tx[0].target <= WIDTH_X4;
    repeat (20) @(posedge clk);
    ctrl_cycles[0].delete();
    repeat (5 * spacing) @(posedge clk);
    if (ctrl_cycles[0].size() != 0) fail("control flits after the handshake closed");

    // a gap at side 0, then side 1's flits are cut, so the nak stays outstanding
    load[1] = base;
    repeat (200) @(posedge clk);
    drop_next_payload[1] = 1'b1;
    while (drop_next_payload[1]) @(posedge clk);
    begin
      int flits;
      flits = payload_sent[1];
      while (payload_sent[1] == flits) @(posedge clk);
    end
    cut[1]  = 1'b1;
    load[1] = 0;
    repeat (2 * spacing + 4 * delay) @(posedge clk);
    ctrl_port[0].delete();
    ctrl_port_nak[0].delete();
    repeat (8 * spacing) @(posedge clk);
    // a new nak count from the nak repeat timer goes at once, and is no level repeat
    gaps = 0;
    for (int i = 1; i < ctrl_port[0].size(); i++) begin
      if (ctrl_port_nak[0][i] != ctrl_port_nak[0][i-1]) continue;
      gap = int'(ctrl_port[0][i] - ctrl_port[0][i-1]);
      gaps++;
      if (gap != spacing)
        fail($sformatf("nak repeat after %0d cycles, expected %0d", gap, spacing));
    end
    $display("nak level repeated %0d times", gaps);
    if (gaps < 6) fail("nak level not repeated");
    cut[1] = 1'b0;
    repeat (4 * cfg_timeout) @(posedge clk);
  endtask

  // Width changes on a quiet link, each started by a width forced on one side: x4 to x2 from
  // side 0, back to x4 from side 1, x4 to x1 from side 1 and back to x4 from side 0. A change is
  // timed from the advertisement to the lanes up at the new width on both sides.
  task automatic run_width_changes();
    width_e widths  [4];
    int     starters[4];
    widths   = '{WIDTH_X2, WIDTH_X4, WIDTH_X1, WIDTH_X4};
    starters = '{0, 1, 1, 0};
    begin
      longint start;
      start = cycle;
      while (!(lpm_width[0] == WIDTH_X4 && lpm_width[1] == WIDTH_X4 && lpm_lanes_up[0] &&
               lpm_lanes_up[1]) && cycle < start + 5000) begin
        @(posedge clk);
      end
      if (!(lpm_lanes_up[0] && lpm_lanes_up[1])) begin
        fail("lanes not up at x4 after the link came up");
        return;
      end
    end
    for (int i = 0; i < 4; i++) begin
      int     side;
      width_e from;
      width_e width;
      longint start;
      longint advert;
      logic   done;
      side  = starters[i];
      width = widths[i];
      from  = lpm_width[0];
      repeat (500) @(posedge clk);
      for (int s = 0; s < SIDES; s++) quiesced_out[s] = -1;
      change_open = 1'b1;
      cfg[side].pm.force_width  <= width;
      cfg[side].pm.force_enable <= 1'b1;
      start  = cycle;
      advert = -1;
      done   = 1'b0;
      while (!done && cycle < start + CHANGE_WAIT) begin
        @(posedge clk);
        if (advert < 0 && width_e'(lpm_pm[side].target) == width) advert = cycle;
        done = lpm_width[0] == width && lpm_width[1] == width && lpm_lanes_up[0] && lpm_lanes_up[1];
      end
      cfg[side].pm.force_enable <= 1'b0;
      change_open = 1'b0;
      if (!done) begin
        fail($sformatf(
             "width change %0d to %0d started by side %0d not done after %0d cycles, requests %b %b",
             from,
             width,
             side,
             CHANGE_WAIT,
             lpm_req[0],
             lpm_req[1]
             ));
        return;
      end
      $display("width change %0d to %0d started by side %0d: %0d cycles", from, width, side,
               cycle - advert);
      if (cycle - advert > CHANGE_LIMIT)
        fail($sformatf("width change took %0d cycles, limit %0d", cycle - advert, CHANGE_LIMIT));
    end
    if (requests_checked != 8)
      fail($sformatf("%0d lane requests checked, expected 8", requests_checked));
    repeat (500) @(posedge clk);
  endtask

  // Side 0 takes the link down around the two output beats of a flit committed from side 1:
  // for a malformed transaction stream or at the replay limit, in the cycle in which the flit
  // is checked (offset 0) or one or two cycles later, or for side 1's init flit right behind it.
  // No beat of the flit may reach the unpacker after the link-reset cycle, and the first flit
  // of the new session must arrive whole.
  task automatic run_rx_cut();
    int base[SIDES];
    base = load;
    case (rx_cut)
      "malformed": for (int k = 0; k < cut_rounds; k++) cut_malformed_round(k);
      "replay": begin
        // side 1's flits go unacknowledged while side 0's are cut, and only side 0 may give up
        cfg[1].replay_limit <= '0;
        for (int k = 0; k < cut_rounds; k++) cut_replay_round(k);
      end
      "peer_init": cut_peer_init_round();
      default: fail($sformatf("unknown rx_cut %s", rx_cut));
    endcase
    load       = base;
    credits_on = 1'b1;
    repeat (1000) @(posedge clk);
  endtask

  // the unpacker reports a malformed stream in the chosen cycle
  task automatic cut_malformed_round(input int offset);
    repeat (500) @(posedge clk);
    cut_offset = offset;
    cut_armed  = 1'b1;
    cut_finish(offset);
  endtask

  // Side 0's one flit and its replays are lost. Once its last replay has run, side 1's flit
  // is held in the channel and released so that side 0 checks it the chosen number of cycles
  // before the replay limit takes the link down.
  task automatic cut_replay_round(input int offset);
    longint start;
    quiet_link();
    cut_offset     = offset;
    cut[0]         = 1'b1;
    cut_hold[1]    = 1'b1;
    inject_beat[0] = 1'b1;
    cut_predict    = 1'b1;
    start          = cycle;
    while (cut_reset < 0 && cycle < start + CUT_ROUND_LIMIT) @(posedge clk);
    cut[0]      = 1'b0;
    cut_hold[1] = 1'b0;
    cut_predict = 1'b0;
    wait_both_up();
    load[1] = 60;
    cut_finish(offset);
    load[1] = 0;
  endtask

  // Side 1 is reset with a flit held in the channel, and its first init flit is released right
  // behind that flit, which is as close as two good flits can be checked.
  task automatic cut_peer_init_round();
    longint start;
    int first;
    quiet_link();
    cut_offset     = 2;
    cut_hold[1]    = 1'b1;
    burst_beats[1] = 2;
    start          = cycle;
    first          = -1;
    while (first < 0 && cycle < start + 1000) begin
      @(posedge clk);
      first = queued_payload(1);
    end
    if (first < 0) begin
      fail("side 1 queued no payload flit");
      cut_hold[1] = 1'b0;
      return;
    end
    rst_n[1] <= 1'b0;
    reset_cycle[1] = cycle;
    reset_side_models(1);
    repeat (reset_len) @(posedge clk);
    rst_n[1] <= 1'b1;
    start = cycle;
    while (channel[1].size() < first + 4 && cycle < start + 1000) @(posedge clk);
    if (channel[1].size() < first + 4 || channel[1][first+2].last ||
        channel[1][first+2].data[1:0] != FLIT_INIT) begin
      fail("the payload flit held in the channel is not followed by an init flit");
    end
    // the four beats leave back to back once the last of them is due
    cut_armed      = 1'b1;
    cut_release_at = channel[1][first+3].due;
    wait_both_up();
    load[1] = 60;
    cut_finish(2);
    load[1] = 0;
  endtask

  task automatic quiet_link();
    longint start;
    load[0]    = 0;
    load[1]    = 0;
    credits_on = 1'b0;
    repeat (200) @(posedge clk);
    start = cycle;
    while (!(tx_quiet[0] && tx_quiet[1] && channel[0].size() == 0 && channel[1].size() == 0) &&
           cycle < start + 5000) begin
      @(posedge clk);
    end
    repeat (100) @(posedge clk);
  endtask

  task automatic wait_both_up();
    longint start;
    start = cycle;
    while (!(link_up[0] && link_up[1]) && cycle < start + CUT_ROUND_LIMIT) @(posedge clk);
    if (!(link_up[0] && link_up[1])) fail("link did not come up again after the cut");
  endtask

  // index of the first payload flit in a channel whose two beats are both queued, or -1
  function automatic int queued_payload(input int side);
    for (int i = 0; i + 1 < channel[side].size(); i++) begin
      if (!channel[side][i].last && channel[side][i].data[1:0] == FLIT_PAYLOAD) return i;
    end
    return -1;
  endfunction

  task automatic cut_finish(input int offset);
    longint start;
    start = cycle;
    while (fresh_step != 2 && cycle < start + CUT_ROUND_LIMIT) @(posedge clk);
    if (fresh_step != 2) begin
      fail($sformatf(
           "cut at offset %0d not completed: flit checked at %0d, link reset at %0d, new session's flit seen %0d",
           offset,
           cut_check,
           cut_reset,
           fresh_seen
           ));
    end else begin
      cuts_done++;
      $display("cut at offset %0d: flit checked at %0d, link reset at %0d", offset, cut_check,
               cut_reset);
    end
    cut_clear();
  endtask

  // cut state between rounds
  function automatic void cut_clear();
    cut_armed      = 1'b0;
    cut_check      = -1;
    cut_error_at   = -1;
    cut_reset      = -1;
    cut_give_up    = -1;
    cut_release_at = -1;
    fresh_seen     = 1'b0;
    fresh_step     = 0;
  endfunction

  // a good flit from side 1 reaches side 0: the target of the cut, or the first payload flit
  // of the session after it
  task automatic cut_capture(input logic [BEAT_W-1:0] last_beat);
    link_hdr_t hdr;
    link_trl_t trl;
    pay_beat_t beats[2];
    hdr = link_hdr_t'(rx_beat0_seen[0][SLOT_W-1:0]);
    trl = link_trl_t'(last_beat[BEAT_W-1-:SLOT_W]);
    if (hdr.kind != FLIT_PAYLOAD) return;
    beats[0].map   = hdr.slot_map;
    beats[0].slots = rx_beat0_seen[0][BEAT_W-1:SLOT_W];
    beats[1].map   = trl.slot_map;
    beats[1].slots = last_beat[PAY_W-1:0];
    if (cut_armed && (rx_cut != "malformed" || beats[1].map != '0)) begin
      cut_armed = 1'b0;
      cut_check = cycle + CHECK_DELAY;
      cut_beat  = beats;
      cut_epoch = hdr.epoch;
      if (beats[1].map == '0) fail("the flit aimed at carries nothing in beat 1");
      if (rx_cut == "malformed") cut_error_at = cut_check + cut_offset - 1;
    end else if (cut_reset >= 0 && !fresh_seen && hdr.epoch != cut_epoch) begin
      fresh_seen = 1'b1;
      fresh_beat = beats;
    end
  endtask

  // runs once per cycle in the main loop, on the values of the cycle that ends
  task automatic cut_step();
    // the replay limit is reached at the first timeout after the last replay
    if (cut_predict && g_side[0].u_dll.u_replay.attempts_r >= 8'(cfg_limit) &&
        g_side[0].u_dll.u_replay.timer_on && lanes_up[0]) begin
      cut_predict = 1'b0;
      cut_give_up    = cycle + longint'(g_side[0].u_dll.u_replay.timer_limit) -
          longint'(g_side[0].u_dll.u_replay.timer_r);
      burst_beats[1] = 2;
    end
    if (cut_give_up >= 0 && cut_hold[1] && cut_release_at < 0) begin
      int first;
      first = queued_payload(1);
      if (first >= 0) begin
        cut_release_at = cut_give_up - cut_offset - CHECK_DELAY - 1 - first;
        cut_armed      = 1'b1;
        if (cut_release_at <= cycle || channel[1][first+1].due > cut_release_at)
          fail("flit queued too late to aim it at the replay limit");
      end
    end

    if (cycle == cut_error_at) begin
      err_report_t report;
      report.valid = 1'b1;
      report.cause = CAUSE_HEADER_IN_TXN;
      report.slot  = FLIT_SLOT_W'(9);
      report.data  = {$urandom, $urandom, $urandom, $urandom};
      rx_error_in[0] <= report;
    end

    if (cut_check < 0) return;
    if (link_reset[0] && cut_reset < 0) cut_reset = cycle;
    if (cycle == cut_check + 1 || cycle == cut_check + 2) begin
      cut_out_valid[cycle-cut_check-1] = out_valid[0];
      cut_out[cycle-cut_check-1]       = out_beat[0];
    end

    // the link reset follows the cause by a cycle, and a flit checked before the cause has
    // both of its beats on the output by then
    if (cycle == cut_check + 3) begin
      if (cut_reset != cut_check + cut_offset + 1)
        fail($sformatf(
             "link reset %0d cycles after the flit was checked, expected %0d",
             cut_reset < 0 ? -1 : cut_reset - cut_check,
             cut_offset + 1
             ));
      if (cut_offset >= 1 && !(cut_out_valid[0] && cut_out[0] === cut_beat[0]))
        fail("beat 0 of the flit did not follow its check");
      if (cut_offset == 1 && !(cut_out_valid[1] && cut_out[1] === cut_beat[1]))
        fail("beat 1 of the flit did not follow its beat 0 in the link-reset cycle");
      if (cut_offset == 2 && !(cut_out_valid[1] && cut_out[1] === cut_beat[1]))
        fail("beat 1 of the flit did not follow its beat 0 before the link-reset cycle");
    end

    // after the link-reset cycle only the new session's flits, the first one whole
    if (cut_reset >= 0 && cycle > cut_reset) begin
      if (fresh_step == 1) begin
        if (!(out_valid[0] && out_beat[0] === fresh_beat[1]))
          fail("beat 1 of the first flit of the new session did not follow its beat 0");
        fresh_step = 2;
      end else if (fresh_step == 0 && out_valid[0]) begin
        if (!fresh_seen || !link_up[0])
          fail($sformatf(
               "side 0 passed on a beat %0d cycles after the link reset, before the new session",
               cycle - cut_reset
               ));
        else if (out_beat[0] !== fresh_beat[0])
          fail("the first beat after the link reset is not beat 0 of the new session's first flit");
        fresh_step = 1;
      end
    end
  endtask

  task automatic finish_checks();
    for (int s = 0; s < SIDES; s++) begin
      int p;
      p = 1 - s;
      foreach (accepted[s][i]) begin
        if (accepted[s][i].epoch == epoch[s]) begin
          fail($sformatf(
               "side %0d beat %0d was accepted and never delivered",
               s,
               accepted[s][i].beat.slots[31:0]
               ));
          break;
        end
      end
      foreach (tx_pending_epoch[s][i]) begin
        if (tx_pending_epoch[s][i] == epoch[s]) begin
          fail($sformatf("side %0d accepted beats never sent", s));
          break;
        end
      end
      if (credit_peer[s] !== credit_cum[p]) begin
        fail($sformatf(
             "side %0d peer credits %h, peer returned %h", s, credit_peer[s], credit_cum[p]));
      end
      if (pm_rx[s] !== dll_pm[p]) fail($sformatf("side %0d pm fields not forwarded", s));
      if (delivered[s] == 0 && (latency_mode != 0 ? p == 0 : load[p] != 0)) begin
        fail($sformatf("side %0d received nothing", s));
      end
      begin
        int ups;
        ups = (reset_at != 0 || expect_down != 0) ? 2 : 1;
        if (rx_cut != "") ups = 1 + cut_rounds;
        // the peer may come up once on the stale init flit, then must see the second reset
        if (stale_reset != 0 && s != reset_side) ups = 3;
        if (up_count[s] != ups)
          fail($sformatf("side %0d came up %0d times, expected %0d", s, up_count[s], ups));
      end
      $display(
          "side %0d: delivered %0d beats (%0d empty), fresh %0d, replayed %0d, control %0d, init %0d, crc errors %0d, replays %0d, link resets %0d, up %0d",
          s, delivered[s], empty_beats[s], fresh_flits[s], replay_flits[s], control_flits[s],
          init_flits[s], crc_seen[s], replays[s], resets_seen[s], up_count[s]);
      if (window_cycles > 0) begin
        $display("side %0d: accepted %0d beats in %0d cycles (%0d%%)", s, window_accepts[s],
                 window_cycles, 100 * window_accepts[s] / window_cycles);
        if (min_rate != 0 && load[s] == 100 && 100 * window_accepts[s] < min_rate * window_cycles) begin
          fail($sformatf(
               "side %0d accepted %0d%% of cycles, below %0d%%",
               s,
               100 * window_accepts[s] / window_cycles,
               min_rate
               ));
        end
      end
    end
    $display("channel: %0d flits dropped, %0d corrupted, %0d duplicated", dropped_total,
             flipped_total, duplicated_total);
    if (latency_mode != 0) begin
      $display("latency: packer beat to o_tx_valid %0d cycles, i_rx_valid to o_rx_valid %0d cycles",
               max_tx_latency, max_rx_latency);
      if (max_tx_latency > 4) fail("transmit latency above 4 cycles");
      if (max_rx_latency > 4) fail("receive latency above 4 cycles");
      if (max_tx_latency == 0 || max_rx_latency == 0) fail("latency not measured");
    end
    $display("duplicates dropped: %0d %0d, link downs: %0d %0d", duplicates_seen[0],
             duplicates_seen[1], link_downs[0], link_downs[1]);
    if (expect_down != 0 && link_downs[0] + link_downs[1] == 0)
      fail("blackout did not take the link down");
    if (expect_down == 0 && link_downs[0] + link_downs[1] != 0) fail("link went down");
    if (expect_dups != 0 && duplicates_seen[0] + duplicates_seen[1] == 0)
      fail("no duplicate was dropped");
    if ((flip_ppm != 0 || drop_ppm != 0 || fec_ppm != 0) && replays[0] + replays[1] == 0) begin
      fail("errors were injected but nothing was replayed");
    end
    if (reset_at != 0 && resets_seen[1-reset_side] == 0) fail("peer reset not seen");
    $display("blank flits: %0d %0d", blank_flits[0], blank_flits[1]);
    $display("flits cut by a link down: %0d %0d", cut_flits[0], cut_flits[1]);
    $display("replays across the buffer wrap: %0d %0d", wrap_replays[0], wrap_replays[1]);
    if (expect_wrap != 0 && wrap_replays[0] + wrap_replays[1] == 0)
      fail("no replay ran across the wrap of the replay buffer");
    if (crc_exact != 0) begin
      for (int s = 0; s < SIDES; s++) begin
        $display("side %0d: %0d damaged flits arrived, %0d crc errors", s, corrupt_seen[s],
                 crc_seen[s]);
        if (crc_seen[s] != corrupt_seen[s]) fail($sformatf("side %0d crc error count", s));
      end
    end
    if (proto_error_at != 0) begin
      $display("protocol error link downs: %0d %0d", proto_downs[0], proto_downs[1]);
      if (proto_downs[proto_side] != 1) fail("protocol error did not take the link down once");
      if (proto_mid_flit != 0 && cut_flits[proto_side] == 0)
        fail("no flit was cut by the link down");
      if (proto_mid_flit != 0 && crc_seen[1-proto_side] == 0)
        fail("the cut flit was not discarded");
    end
    for (int s = 0; s < SIDES; s++) begin
      $display(
          "side %0d reports: crc %0d, nak gap %0d timer %0d, replay limit %0d, link down by replay %0d malformed %0d credit %0d peer reset %0d",
          s, crc_reports[s], gap_naks[s], timer_naks[s], replay_reports[s], down_reports[s][1],
          down_reports[s][2], down_reports[s][3], down_reports[s][4]);
      if (crc_exact != 0 && crc_expect[s].size() != 0)
        fail($sformatf("side %0d %0d damaged flits never reported", s, crc_expect[s].size()));
      if (crc_reports[s] != crc_seen[s]) fail($sformatf("side %0d crc report count", s));
    end
    // every nak count change seen comes from at least one increment the peer reported
    for (int s = 0; s < SIDES; s++) begin
      $display("side %0d: %0d nak count changes received", s, nak_rx_events[s]);
      if (nak_rx_events[s] > gap_naks[1-s] + timer_naks[1-s])
        fail($sformatf(
             "side %0d saw %0d nak changes for %0d naks sent",
             s,
             nak_rx_events[s],
             gap_naks[1-s] + timer_naks[1-s]
             ));
      if (expect_down == 0 && reset_at == 0 && gap_naks[1-s] + timer_naks[1-s] != 0 &&
          nak_rx_events[s] == 0)
        fail($sformatf("side %0d saw no nak change", s));
    end
    if (crc_exact != 0 && crc_reports[0] + crc_reports[1] == 0) fail("no crc report");
    if (drop_ppm != 0 && gap_naks[0] + gap_naks[1] == 0) fail("no nak report for a gap");
    if (nak_test != 0 && timer_naks[0] + timer_naks[1] == 0) fail("no nak report for the timer");
    if (expect_down != 0 && proto_error_at == 0 && rx_cut != "malformed" &&
        replay_reports[0] + replay_reports[1] == 0)
      fail("no replay limit report");
    if (rx_cut != "") begin
      int cause;
      cause = (rx_cut == "replay") ? 1 : (rx_cut == "malformed") ? 2 : 4;
      $display("link cuts completed: %0d of %0d", cuts_done, cut_rounds);
      if (cuts_done != cut_rounds) fail("not every link cut completed");
      if (down_reports[0][cause] != cut_rounds)
        fail($sformatf(
             "side 0 reported %0d link downs of cause %0d, expected %0d",
             down_reports[0][cause],
             cause,
             cut_rounds
             ));
      if (rx_cut == "replay" && replay_reports[0] != cut_rounds)
        fail($sformatf("side 0 reported the replay limit %0d times", replay_reports[0]));
    end
    if (proto_error_at != 0 && down_reports[proto_side][proto_credit!=0?3 : 2] != 1)
      fail("no link down report for the protocol error");
    if (reset_at != 0 && down_reports[1-reset_side][4] == 0)
      fail("no link down report for the peer reset");
    if (bad_epoch_at != 0 && header_reports != 1)
      fail($sformatf("%0d link header reports, expected 1", header_reports));
    if (check_dup_ack != 0) $display("duplicates acked late: %0d", late_acks);
    if (stale_reset != 0) check_stale();
    if (init_damage != 0) begin
      $display(
          "damaged init epoch %0d, %0d init flits of side 1 behind it, crc errors at side 1 %0d",
          damaged_epoch, damage_inits, crc_seen[1]);
      if (damage_until < 0) fail("no init flit was damaged");
      if (damage_inits < 2) fail("too few init flits sent after the damaged one");
      if (crc_seen[1] == 0) fail("the damaged init flit was not discarded");
    end
    if (stale_hold != 0) begin
      $display("second reset with an init flit held: %0d, init flits in the quiet time %0d",
               stale_hold_done, quiet_inits[reset_side]);
      if (!stale_hold_done) fail("the reset side was not reset with an init flit held");
    end
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  endtask

  // error log reports against the channel model, the event pulses and the delivered beats
  task automatic check_reports(input int s);
    logic [ERR_CAUSE_W-1:0] cause;
    logic [SEQ_W-1:0] expected_seq;
    logic [SEQ_W-1:0] distance;
    if (!rst_n[s]) begin
      nak_model[s]        = '0;
      down_replay_prev[s] = 1'b0;
      down_proto_prev[s]  = 1'b0;
      down_credit_prev[s] = 1'b0;
      crc_expect[s].delete();
      return;
    end

    if (events[s].nak_rx) nak_rx_events[s]++;

    // crc
    if (err_crc[s].valid !== events[s].crc_error)
      fail($sformatf(
           "side %0d crc report %b with crc event %b", s, err_crc[s].valid, events[s].crc_error));
    if (err_crc[s].valid) begin
      crc_reports[s]++;
      if (!(err_crc[s].cause inside {4'd1, 4'd2, 4'd3}) || err_crc[s].slot !== '0)
        fail($sformatf(
             "side %0d crc report cause %0d slot %0d", s, err_crc[s].cause, err_crc[s].slot));
      if (crc_exact != 0) begin
        if (crc_expect[s].size() == 0) begin
          fail($sformatf("side %0d crc report for no damaged flit", s));
        end else begin
          report_t expected;
          expected = crc_expect[s].pop_front();
          if (err_crc[s].cause !== expected.cause || err_crc[s].data !== expected.data)
            fail($sformatf(
                 "side %0d crc report cause %0d data %h, expected cause %0d data %h",
                 s,
                 err_crc[s].cause,
                 err_crc[s].data,
                 expected.cause,
                 expected.data
                 ));
        end
      end
    end

    // nak: expected sequence is the count of flits delivered in this session
    if (err_nak[s].valid !== events[s].nak_tx)
      fail($sformatf(
           "side %0d nak report %b with nak event %b", s, err_nak[s].valid, events[s].nak_tx));
    if (err_nak[s].valid) begin
      nak_model[s] = nak_model[s] + 1'b1;
      expected_seq = SEQ_W'(session_flits[s]);
      if (err_nak[s].data[15:0] !== {4'd0, expected_seq})
        fail($sformatf(
             "side %0d nak report expects seq %0d, %0d delivered",
             s,
             err_nak[s].data[15:0],
             expected_seq
             ));
      if (err_nak[s].data[39:32] !== {6'd0, nak_model[s]})
        fail($sformatf(
             "side %0d nak report count %0d, expected %0d", s, err_nak[s].data[39:32], nak_model[s]
             ));
      if (err_nak[s].data[SLOT_W-1:40] !== '0 || err_nak[s].slot !== '0)
        fail($sformatf("side %0d nak report reserved bits set", s));
      distance = err_nak[s].data[27:16] - expected_seq;
      if (err_nak[s].cause == 4'd1) begin
        gap_naks[s]++;
        if (err_nak[s].data[31:28] !== '0 || distance == '0 || distance >= SEQ_W'(HALF))
          fail($sformatf(
               "side %0d gap nak received seq %0d, expected %0d",
               s,
               err_nak[s].data[31:16],
               expected_seq
               ));
      end else if (err_nak[s].cause == 4'd2) begin
        timer_naks[s]++;
        if (err_nak[s].data[31:16] !== '0)
          fail($sformatf("side %0d timer nak with a received seq", s));
      end else begin
        fail($sformatf("side %0d nak report cause %0d", s, err_nak[s].cause));
      end
    end

    // replay limit and link down, a cycle after the link left
    if (err_replay[s].valid !== down_replay_prev[s])
      fail($sformatf(
           "side %0d replay limit report %b, expected %b",
           s,
           err_replay[s].valid,
           down_replay_prev[s]
           ));
    if (err_replay[s].valid) begin
      replay_reports[s]++;
      if (err_replay[s].cause !== 4'd1) fail($sformatf("side %0d replay limit cause", s));
      check_link_record(s, err_replay[s].data);
    end
    if (err_down[s].valid !== link_reset[s])
      fail($sformatf(
           "side %0d link down report %b with link reset %b", s, err_down[s].valid, link_reset[s]));
    if (err_down[s].valid) begin
      cause = down_replay_prev[s] ? 4'd1 : down_proto_prev[s] ? 4'd2 :
          down_credit_prev[s] ? 4'd3 : 4'd4;
      if (err_down[s].cause !== cause)
        fail($sformatf("side %0d link down cause %0d, expected %0d", s, err_down[s].cause, cause));
      if (err_down[s].cause <= 4'd4) down_reports[s][err_down[s].cause]++;
      check_link_record(s, err_down[s].data);
    end
    if (err_down[s].valid) nak_model[s] = '0;

    down_replay_prev[s] = events[s].link_down && !rx_error_in[s].valid && !credit_over_in[s];
    down_proto_prev[s]  = events[s].link_down && rx_error_in[s].valid;
    down_credit_prev[s] = events[s].link_down && !rx_error_in[s].valid && credit_over_in[s];
    epoch_prev[s]       = epoch[s];
  endtask

  // link state record: own epoch and the last flit delivered in the session
  task automatic check_link_record(input int s, input logic [SLOT_W-1:0] data);
    if (data[71:64] !== epoch_prev[s])
      fail($sformatf("side %0d link record epoch %0d, expected %0d", s, data[71:64], epoch_prev[s]
           ));
    if (data[43:32] !== SEQ_W'(session_flits[s] - 1))
      fail($sformatf(
           "side %0d link record ack %0d, %0d flits delivered", s, data[43:32], session_flits[s]));
    if (data[SLOT_W-1:80] !== '0) fail($sformatf("side %0d link record reserved bits set", s));
  endtask

  // every restart of the reset side picks a new epoch, and the peer saw both resets
  task automatic check_stale();
    int p;
    p = 1 - reset_side;
    $display("stale test: epochs before the resets %p, final %0d, peer resets seen %0d",
             old_epochs, epoch[reset_side], resets_seen[p]);
    if (stale_resets != 1) fail("second reset not applied");
    if (resets_seen[p] != 2) fail($sformatf("peer saw %0d resets, expected 2", resets_seen[p]));
    foreach (old_epochs[i]) begin
      if (old_epochs[i] == epoch[reset_side])
        fail($sformatf("restarted side took epoch %0d of an earlier incarnation", old_epochs[i]));
    end
    if (reset_side == 0) begin
      if (g_side[1].u_dll.u_init.rec_r != epoch[0] || g_side[0].u_dll.u_init.rec_r != epoch[1])
        fail("final session epochs disagree");
    end else begin
      if (g_side[0].u_dll.u_init.rec_r != epoch[1] || g_side[1].u_dll.u_init.rec_r != epoch[0])
        fail("final session epochs disagree");
    end
  endtask

  // watchdog
  always @(posedge clk) begin
    if (cycle > max_cycles) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
  end

endmodule
