module tb_lpm;
  import acg_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;

  typedef enum {
    PCS_IDLE,
    PCS_TRAIN,
    PCS_ACKED,
    PCS_RELEASE
  } pcs_state_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic pcs_rst_n = 1'b0;
  logic link_enable = 1'b0;
  logic [LANES-1:0] lane_mask;
  logic pcs_req;
  logic pcs_ack;
  logic lanes_up;
  logic pay_hold;
  pm_fields_t pm_tx;
  pm_fields_t pm_rx;
  logic pm_rx_valid;
  logic tx_beat;
  logic rx_beat;
  logic [7:0] backlog;
  logic tx_quiet;
  logic pay_stopped;
  width_e width;

  int unsigned ack_delay = 1000;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  string test_name;

  always #5 clk = ~clk;

  acg_lpm u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_link_enable  (link_enable),
      .o_pcs_lane_mask(lane_mask),
      .o_pcs_req      (pcs_req),
      .i_pcs_ack      (pcs_ack),
      .o_lanes_up     (lanes_up),
      .o_pay_hold     (pay_hold),
      .i_pay_stopped  (pay_stopped),
      .o_pm_tx        (pm_tx),
      .i_pm_rx_valid  (pm_rx_valid),
      .i_pm_rx        (pm_rx),
      .i_tx_beat      (tx_beat),
      .i_rx_beat      (rx_beat),
      .i_backlog      (backlog),
      .i_tx_quiet     (tx_quiet),
      .o_width        (width)
  );

  // inputs the handshake must ignore
  always @(negedge clk) begin
    pm_rx_valid <= 1'($urandom);
    pm_rx       <= pm_fields_t'($urandom);
    tx_beat     <= 1'($urandom);
    rx_beat     <= 1'($urandom);
    backlog     <= 8'($urandom);
    tx_quiet    <= 1'($urandom);
    pay_stopped <= 1'($urandom);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test %s did not finish", test_name);
  end

  task automatic fail(string message);
    errors++;
    $error("cycle %0d %s: %s", cycle, test_name, message);
  endtask

  // pcs model: joint training takes ack_delay cycles each way and is never cut short
  pcs_state_e pcs_state = PCS_IDLE;
  int unsigned pcs_started = 0;
  bit reset_since_request = 1'b0;

  initial pcs_ack = 1'b0;

  // Acknowledge changes are seen exactly ack_delay edges after the request change. The model has
  // its own reset at power-on only, so later resets hit the block alone.
  always @(posedge clk) begin
    if (!rst_n) reset_since_request <= 1'b1;
    if (!pcs_rst_n) begin
      pcs_state <= PCS_IDLE;
      pcs_ack   <= 1'b0;
    end else
      case (pcs_state)
        PCS_IDLE: begin
          if (pcs_req) begin
            pcs_state           <= PCS_TRAIN;
            pcs_started         <= cycle;
            reset_since_request <= !rst_n;
          end
        end
        PCS_TRAIN: begin
          if (!pcs_req && rst_n && !reset_since_request) fail("request dropped before acknowledge");
          if (cycle + 1 - pcs_started == ack_delay) begin
            pcs_state <= PCS_ACKED;
            pcs_ack   <= 1'b1;
          end
        end
        PCS_ACKED: begin
          if (!pcs_req) begin
            pcs_state   <= PCS_RELEASE;
            pcs_started <= cycle;
          end
        end
        default: begin
          if (pcs_req) fail("request raised again before acknowledge fell");
          if (cycle + 1 - pcs_started == ack_delay) begin
            pcs_state <= PCS_IDLE;
            pcs_ack   <= 1'b0;
          end
        end
      endcase
  end

  // protocol and output checks, sampled at the clock edge
  logic req_q = 1'b0;
  logic ack_q = 1'b0;
  logic lanes_up_q = 1'b0;
  logic rst_n_q = 1'b1;
  logic [LANES-1:0] mask_q = '0;
  int unsigned enable_seen = 0;
  int unsigned req_rise = 0;
  int unsigned ack_rise = 0;
  int unsigned req_fall = 0;
  int unsigned ack_fall = 0;
  int unsigned up_at = 0;
  int unsigned handshakes = 0;

  always @(posedge clk) begin
    if (rst_n && rst_n_q) begin
      checks++;
      if (pcs_req && !req_q) begin
        req_rise = cycle;
        if (ack_q) fail("request raised while acknowledge high");
        if (lane_mask !== 4'b1111) fail($sformatf("requested mask %b", lane_mask));
      end
      if (pcs_req && req_q && lane_mask !== mask_q) fail("mask changed while requesting");
      if (!pcs_req && req_q) begin
        req_fall = cycle;
        if (!ack_q) fail("request dropped without acknowledge");
        if (cycle != ack_rise + 1) fail("request not dropped in the cycle after acknowledge");
      end
      if (lanes_up && !lanes_up_q) begin
        up_at = cycle;
        handshakes++;
        if (pcs_req || ack_q) fail("lanes up before the handshake ended");
        if (cycle != ack_fall + 1) fail("lanes up not in the cycle after acknowledge fell");
      end
      if (!lanes_up && lanes_up_q) fail("lanes went down without reset");
      if (width !== (lanes_up ? WIDTH_X4 : WIDTH_IDLE)) fail($sformatf("width %0d", width));
      if (pay_hold !== 1'b0) fail("payload held");
      if (pm_tx !==
          '{target: WIDTH_X4, agree: 1'b0, quiesced: 1'b0, mask: 4'b1111, id: 2'd0}
          ) begin
        fail("power fields");
      end
    end
    if (pcs_ack && !ack_q) ack_rise = cycle;
    if (!pcs_ack && ack_q) ack_fall = cycle;
    if (link_enable && rst_n && enable_seen == 0) enable_seen = cycle;
    if (!rst_n) begin
      if (lanes_up !== 1'b0 && rst_n_q === 1'b0) fail("lanes up in reset");
    end
    req_q      = pcs_req;
    ack_q      = pcs_ack;
    lanes_up_q = lanes_up;
    rst_n_q    = rst_n;
    mask_q     = lane_mask;
  end

  task automatic release_reset();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic hold_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_up(int unsigned limit);
    int unsigned start = cycle;
    while (!lanes_up) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("lanes not up within %0d cycles", limit));
        return;
      end
    end
    // let the checker sample the rising edge
    @(negedge clk);
  endtask

  // the full handshake from an enable seen with acknowledge low
  task automatic check_timing(int unsigned enable_cycle);
    checks++;
    if (req_rise != enable_cycle + 1) begin
      fail($sformatf("request at %0d, enable at %0d", req_rise, enable_cycle));
    end
    if (ack_rise != req_rise + ack_delay)
      fail($sformatf(
           "pcs model acknowledge timing %0d %0d %0d %0d", enable_cycle, req_rise, ack_rise, up_at
           ));
    if (up_at != enable_cycle + 2 * ack_delay + 3) begin
      fail($sformatf(
           "lanes up after %0d cycles, expected %0d", up_at - enable_cycle, 2 * ack_delay + 3));
    end
  endtask

  task automatic hold_up(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      if (!lanes_up || pcs_req) fail("link did not stay up");
    end
  endtask

  // tests
  task automatic test_bringup();
    repeat (50) @(negedge clk);
    if (pcs_req || lanes_up) fail("handshake before enable");
    link_enable = 1'b1;
    wait_up(2 * ack_delay + 10);
    check_timing(enable_seen);
    hold_up(3000);
  endtask

  task automatic test_enable_at_reset();
    link_enable = 1'b1;
    hold_reset(3);
    wait_up(2 * ack_delay + 10);
    check_timing(enable_seen);
    hold_up(500);
  endtask

  task automatic test_disabled();
    repeat (5000) begin
      @(negedge clk);
      if (pcs_req || lanes_up || width != WIDTH_IDLE) fail("handshake while disabled");
    end
    link_enable = 1'b1;
    wait_up(2 * ack_delay + 10);
    check_timing(enable_seen);
  endtask

  // reset at a chosen point of the handshake, then the whole handshake once more
  task automatic reset_at(int unsigned offset, int unsigned length);
    link_enable = 1'b1;
    repeat (offset) @(negedge clk);
    hold_reset(length);
    wait_up(4 * ack_delay + 20);
    hold_up(100);
  endtask

  task automatic test_reset_request();
    reset_at(ack_delay / 2, 2);
    if (handshakes != 1) fail("expected one completed handshake");
  endtask

  task automatic test_reset_release();
    int unsigned fall_wait;
    link_enable = 1'b1;
    wait (pcs_ack);
    @(negedge clk);
    repeat (ack_delay / 3) @(negedge clk);
    hold_reset(3);
    wait (!pcs_ack);
    @(posedge clk);
    @(negedge clk);
    fall_wait = ack_fall;
    wait_up(2 * ack_delay + 10);
    checks++;
    if (up_at != fall_wait + 2 * ack_delay + 3) begin
      fail($sformatf("lanes up %0d cycles after acknowledge fell", up_at - fall_wait));
    end
    hold_up(100);
  endtask

  task automatic test_reset_up();
    link_enable = 1'b1;
    wait_up(2 * ack_delay + 10);
    hold_up(200);
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    if (lanes_up || width != WIDTH_IDLE) fail("lanes up after reset");
    rst_n       = 1'b1;
    enable_seen = 0;
    @(posedge clk);
    enable_seen = cycle;
    wait_up(2 * ack_delay + 10);
    check_timing(enable_seen);
  endtask

  task automatic test_reset_random();
    for (int unsigned round = 0; round < 40; round++) begin
      link_enable = 1'b1;
      repeat ($urandom_range(2 * ack_delay + 6)) @(negedge clk);
      hold_reset($urandom_range(3, 1));
      link_enable = 1'($urandom_range(3) != 0);
      repeat ($urandom_range(5)) @(negedge clk);
    end
    link_enable = 1'b1;
    wait_up(4 * ack_delay + 20);
    hold_up(100);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "bringup";
    void'($value$plusargs("ack_delay=%d", ack_delay));
    repeat (3) @(negedge clk);
    pcs_rst_n = 1'b1;
    case (test_name)
      "bringup": begin
        release_reset();
        test_bringup();
      end
      "enable_at_reset": test_enable_at_reset();
      "disabled": begin
        release_reset();
        test_disabled();
      end
      "reset_request": begin
        release_reset();
        test_reset_request();
      end
      "reset_release": begin
        release_reset();
        test_reset_release();
      end
      "reset_up": begin
        release_reset();
        test_reset_up();
      end
      "reset_random", "reset_random_short": begin
        release_reset();
        test_reset_random();
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (4) @(negedge clk);
    if (checks == 0 || handshakes == 0) $fatal(1, "%s checked nothing", test_name);
    if (errors != 0) $fatal(1, "%s: %0d errors", test_name, errors);
    $display("%0d checks, %0d handshakes, %0d cycles", checks, handshakes, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
