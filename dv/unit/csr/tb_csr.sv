module tb_csr;
  import acg_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  localparam int unsigned ADDR_SPACE = 4096;
  localparam int unsigned STATUS_ADDR = 'h008;
  localparam int unsigned IRQ_STATUS_ADDR = 'h040;
  localparam int unsigned IRQ_ENABLE_ADDR = 'h044;
  localparam int unsigned LOG_BASE = 'h800;
  localparam int unsigned LOG_STRIDE = 'h20;
  localparam int unsigned COUNTER_BASE = 'hA00;
  localparam int unsigned STALL_BASE = 'hB00;
  localparam int unsigned CLASSES = 11;
  localparam int unsigned COUNTERS = 18;
  localparam int unsigned SOURCES = 64;
  localparam int unsigned IRQ_BITS = 14;
  localparam logic [31:0] IRQ_ALL = 32'h3FFF;

  typedef enum {
    KIND_CONST,
    KIND_STATUS,
    KIND_RW,
    KIND_W1C,
    KIND_LOG_INFO,
    KIND_LOG_DATA,
    KIND_COUNTER,
    KIND_STALL
  } reg_kind_e;

  typedef struct {
    string       name;
    reg_kind_e   kind;
    logic [31:0] reset;
    logic [31:0] writable;
    int unsigned index;
    int unsigned word;
  } reg_desc_t;

  // counters in address order, as the register map lists them
  typedef enum int unsigned {
    CNT_FLIT_TX_PAYLOAD,
    CNT_FLIT_TX_CONTROL,
    CNT_FLIT_TX_INIT,
    CNT_FLIT_RX_PAYLOAD,
    CNT_FLIT_RX_CONTROL,
    CNT_FLIT_RX_INIT,
    CNT_REPLAYS,
    CNT_NAKS_SENT,
    CNT_NAKS_RECEIVED,
    CNT_CRC_ERRORS,
    CNT_TIMEOUTS,
    CNT_LATE_RESPONSES,
    CNT_WIDTH_CHANGES,
    CNT_CYCLES_X4,
    CNT_CYCLES_X2,
    CNT_CYCLES_X1,
    CNT_CYCLES_IDLE,
    CNT_RSP_DROPPED
  } counter_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  csr_cfg_t cfg;
  window_t [NUM_WINDOWS-1:0] windows;
  logic [NUM_SOURCES-1:0][ADMIT_W-1:0] admit_limit;
  dst_limit_t [NUM_NODES-1:0] dst_limit;
  hold_limit_t [NUM_SOURCES-1:0] hold_limit;
  csr_event_t events = '0;
  err_report_vec_t err_in = '0;
  logic [CLASSES-1:0] err_second = '0;
  logic [NUM_SOURCES-1:0] admit_stall = '0;
  width_e width = WIDTH_IDLE;
  logic link_up = 1'b0;
  logic lanes_up = 1'b0;
  logic irq;

  reg_desc_t regs[int unsigned];
  logic [31:0] expected[int unsigned];

  // model state
  logic [IRQ_BITS-1:0] model_irq;
  logic [3:0] log_cause[CLASSES];
  logic [3:0] log_slot[CLASSES];
  logic [15:0] log_count[CLASSES];
  logic [127:0] log_data[CLASSES];
  logic [31:0] model_count[COUNTERS];
  logic [31:0] model_stall[SOURCES];

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  string test_name;
  bit transfer_aborted = 1'b0;
  bit stop_traffic = 1'b0;

  always #5 clk = ~clk;

  acg_csr u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_apb_psel   (psel),
      .i_apb_penable(penable),
      .i_apb_pwrite (pwrite),
      .i_apb_paddr  (paddr),
      .i_apb_pwdata (pwdata),
      .i_apb_pstrb  (pstrb),
      .i_apb_pprot  (pprot),
      .o_apb_prdata (prdata),
      .o_apb_pready (pready),
      .o_apb_pslverr(pslverr),
      .o_cfg        (cfg),
      .o_windows    (windows),
      .o_admit_limit(admit_limit),
      .o_dst_limit  (dst_limit),
      .o_hold_limit (hold_limit),
      .i_events     (events),
      .i_err        (err_in),
      .i_err_second (err_second),
      .i_admit_stall(admit_stall),
      .i_width      (width),
      .i_link_up    (link_up),
      .i_lanes_up   (lanes_up),
      .o_irq        (irq)
  );

  // no transfer is accepted once reset has been seen at an edge
  logic rst_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n && rst_seen && pready) fail("PREADY high while in reset");
    rst_seen <= !rst_n && cycle > 0;
  end

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test %s did not finish", test_name);
  end

  // register table
  function automatic void add_reg(int unsigned addr, string name, reg_kind_e kind,
                                  logic [31:0] reset, logic [31:0] writable,
                                  int unsigned index = 0, int unsigned word = 0);
    regs[addr] = '{
        name: name,
        kind: kind,
        reset: reset,
        writable: writable,
        index: index,
        word: word
    };
  endfunction

  function automatic string counter_name(int unsigned index);
    counter_e counter = counter_e'(index);
    return counter.name();
  endfunction

  function automatic void build_table();
    add_reg('h000, "ID", KIND_CONST, 32'h4143_0100, 32'h0);
    add_reg('h004, "CTRL", KIND_RW, 32'h0, 32'h0000_3F01);
    add_reg(STATUS_ADDR, "STATUS", KIND_STATUS, 32'h0, 32'h0);
    add_reg('h010, "GRANT_REQ_HDR", KIND_RW, 32'd512, 32'h0000_0FFF);
    add_reg('h014, "GRANT_REQ_DATA", KIND_RW, 32'd128, 32'h0000_0FFF);
    add_reg('h018, "GRANT_RSP_HDR", KIND_RW, 32'd512, 32'h0000_0FFF);
    add_reg('h01C, "GRANT_RSP_DATA", KIND_RW, 32'd256, 32'h0000_0FFF);
    add_reg('h020, "TAG_TIMEOUT", KIND_RW, 32'd0, 32'h0000_FFFF);
    add_reg('h024, "REPLAY_TIMEOUT", KIND_RW, 32'd1024, 32'h0000_FFFF);
    add_reg('h028, "REPLAY_LIMIT", KIND_RW, 32'd16, 32'h0000_00FF);
    add_reg('h02C, "ACK_DELAY", KIND_RW, 32'd16, 32'h0000_00FF);
    add_reg('h030, "CTRL_INTERVAL", KIND_RW, 32'd64, 32'h0000_00FF);
    add_reg('h034, "RSP_GRANT_LIMIT", KIND_RW, 32'd8, 32'h0000_00FF);
    add_reg('h038, "ATOMIC_RETRY_LIMIT", KIND_RW, 32'd4, 32'h0000_000F);
    add_reg(IRQ_STATUS_ADDR, "IRQ_STATUS", KIND_W1C, 32'd0, IRQ_ALL);
    add_reg(IRQ_ENABLE_ADDR, "IRQ_ENABLE", KIND_RW, 32'd0, IRQ_ALL);
    add_reg('h048, "PM_CTRL", KIND_RW, 32'h2, 32'h0000_0073);
    add_reg('h04C, "PM_WINDOW", KIND_RW, 32'd1024, 32'h0000_FFFF);
    add_reg('h050, "PM_THRESHOLD", KIND_RW, 32'h01C0_00E0, 32'hFFFF_FFFF);
    add_reg('h054, "PM_BACKLOG", KIND_RW, 32'd128, 32'h0000_00FF);
    add_reg('h058, "PM_DWELL", KIND_RW, 32'd2048, 32'h0000_FFFF);
    add_reg('h05C, "PM_IDLE", KIND_RW, 32'd4, 32'h0000_00FF);
    for (int unsigned s = 0; s < 64; s++) begin
      add_reg('h100 + 4 * s, $sformatf("ADMIT_LIMIT[%0d]", s), KIND_RW, 32'd128, 32'h0000_00FF);
      add_reg('h200 + 4 * s, $sformatf("DST_LIMIT[%0d]", s), KIND_RW, 32'h0080_0100,
              32'h00FF_03FF);
      add_reg('h300 + 4 * s, $sformatf("HOLD_LIMIT[%0d]", s), KIND_RW, 32'h0080_0200,
              32'h00FF_03FF);
    end
    for (int unsigned i = 0; i < 64; i++) begin
      add_reg('h400 + 16 * i, $sformatf("WIN_BASE_LO[%0d]", i), KIND_RW, 32'h0, 32'hFFFF_FFFF);
      add_reg('h404 + 16 * i, $sformatf("WIN_BASE_HI[%0d]", i), KIND_RW, 32'h0, 32'h8000_3F0F);
      add_reg('h408 + 16 * i, $sformatf("WIN_MASK_LO[%0d]", i), KIND_RW, 32'h0, 32'hFFFF_FFFF);
      add_reg('h40C + 16 * i, $sformatf("WIN_MASK_HI[%0d]", i), KIND_RW, 32'h0, 32'h0000_000F);
    end
    for (int unsigned c = 0; c < CLASSES; c++) begin
      add_reg(log_addr(c, 0), $sformatf("ERR_INFO[%0d]", c), KIND_LOG_INFO, 32'h0, 32'h0, c);
      for (int unsigned w = 0; w < 4; w++) begin
        add_reg(log_addr(c, w + 1), $sformatf("ERR_DATA%0d[%0d]", w, c), KIND_LOG_DATA, 32'h0,
                32'h0, c, w);
      end
    end
    for (int unsigned k = 0; k < COUNTERS; k++) begin
      add_reg(COUNTER_BASE + 4 * k, counter_name(k), KIND_COUNTER, 32'h0, 32'h0, k);
    end
    for (int unsigned s = 0; s < SOURCES; s++) begin
      add_reg(STALL_BASE + 4 * s, $sformatf("ADMIT_STALL[%0d]", s), KIND_STALL, 32'h0, 32'h0, s);
    end
  endfunction

  function automatic int unsigned log_addr(int unsigned class_index, int unsigned word);
    return LOG_BASE + LOG_STRIDE * class_index + 4 * word;
  endfunction

  function automatic void reset_model();
    foreach (regs[addr]) expected[addr] = regs[addr].reset;
  endfunction

  // the credit grants refuse writes while the link is enabled
  function automatic bit grant_locked(int unsigned word);
    return expected['h004][0] && word >= 'h010 && word <= 'h01C;
  endfunction

  // pool behind each grant, as the register map gives it; 0 for every other register
  function automatic int unsigned grant_pool(int unsigned word);
    case (word)
      'h010: return 512;
      'h014: return 128;
      'h018: return 512;
      'h01C: return 256;
      default: return 0;
    endcase
  endfunction

  // a grant write stores its value held between 1 and the pool
  function automatic logic [31:0] grant_stored(int unsigned word, logic [31:0] value);
    if (value > grant_pool(word)) return grant_pool(word);
    if (value == 0) return 1;
    return value;
  endfunction

  function automatic logic [31:0] byte_mask(logic [3:0] strobe);
    logic [31:0] mask;
    for (int unsigned lane = 0; lane < 4; lane++) mask[lane*8+:8] = {8{strobe[lane]}};
    return mask;
  endfunction

  function automatic logic [31:0] status_word();
    return {28'h0, lanes_up, width, link_up};
  endfunction

  task automatic fail(string message);
    errors++;
    $error("%s: %s", test_name, message);
  endtask

  // interrupt bit of each event, as the register map gives them
  function automatic logic [IRQ_BITS-1:0] irq_events(csr_event_t pulse);
    return {
      pulse.rsp_dropped,
      pulse.axi_protocol,
      pulse.credit_overflow,
      pulse.slverr_tx,
      pulse.decerr_tx,
      pulse.replay_limit,
      pulse.nak_tx,
      pulse.hold_excess,
      pulse.malformed,
      pulse.late_response,
      pulse.tag_timeout,
      pulse.peer_reset,
      pulse.link_down,
      pulse.crc_error
    };
  endfunction

  // what each counter counts in one cycle
  function automatic logic counter_event(int unsigned index);
    case (counter_e'(index))
      CNT_FLIT_TX_PAYLOAD: return events.flit_tx_payload;
      CNT_FLIT_TX_CONTROL: return events.flit_tx_control;
      CNT_FLIT_TX_INIT: return events.flit_tx_init;
      CNT_FLIT_RX_PAYLOAD: return events.flit_rx_payload;
      CNT_FLIT_RX_CONTROL: return events.flit_rx_control;
      CNT_FLIT_RX_INIT: return events.flit_rx_init;
      CNT_REPLAYS: return events.replay;
      CNT_NAKS_SENT: return events.nak_tx;
      CNT_NAKS_RECEIVED: return events.nak_rx;
      CNT_CRC_ERRORS: return events.crc_error;
      CNT_TIMEOUTS: return events.tag_timeout;
      CNT_LATE_RESPONSES: return events.late_response;
      CNT_WIDTH_CHANGES: return events.width_change;
      CNT_CYCLES_X4: return link_up && width == WIDTH_X4;
      CNT_CYCLES_X2: return link_up && width == WIDTH_X2;
      CNT_CYCLES_X1: return link_up && width == WIDTH_X1;
      CNT_CYCLES_IDLE: return link_up && width == WIDTH_IDLE;
      default: return events.rsp_dropped;
    endcase
  endfunction

  // the model follows the bus and the inputs at each rising edge
  always @(posedge clk) begin
    bit write_now;
    int unsigned word;
    reg_kind_e kind;
    int unsigned index;
    write_now = psel && penable && pwrite && pready && rst_n;
    word      = int'(paddr) & ~3;
    kind      = KIND_CONST;
    index     = 0;
    if (write_now && regs.exists(word)) begin
      kind  = regs[word].kind;
      index = regs[word].index;
    end
    if (!rst_n) begin
      model_irq <= '0;
      for (int unsigned c = 0; c < CLASSES; c++) begin
        log_cause[c] <= '0;
        log_slot[c]  <= '0;
        log_count[c] <= '0;
        log_data[c]  <= '0;
      end
      for (int unsigned k = 0; k < COUNTERS; k++) model_count[k] <= '0;
      for (int unsigned s = 0; s < SOURCES; s++) model_stall[s] <= '0;
    end else begin
      // an event in the cycle of its clear stays set
      model_irq <= (model_irq & ~((write_now && kind == KIND_W1C) ?
          IRQ_BITS'(pwdata & byte_mask(pstrb)) : '0)) | irq_events(events);

      // a log is empty while its count is zero; a report in the cycle of a clear starts it again
      for (int unsigned c = 0; c < CLASSES; c++) begin
        bit clear;
        bit empty;
        logic [16:0] step;
        clear = write_now && kind == KIND_LOG_INFO && index == c;
        empty = log_count[c] == 16'd0;
        if (err_in[c].valid && (empty || clear)) begin
          log_cause[c] <= err_in[c].cause;
          log_slot[c]  <= err_in[c].slot;
          log_data[c]  <= err_in[c].data;
        end else if (clear) begin
          log_cause[c] <= '0;
          log_slot[c]  <= '0;
          log_data[c]  <= '0;
        end
        // a second report of the class in the same cycle counts too
        step = 17'(err_in[c].valid) + 17'(err_in[c].valid && err_second[c]);
        if (clear) log_count[c] <= 16'(step);
        else if (17'(log_count[c]) + step > 17'hFFFF) log_count[c] <= 16'hFFFF;
        else log_count[c] <= log_count[c] + 16'(step);
      end

      // a write clears one counter, and an event in that cycle counts in the new run
      for (int unsigned k = 0; k < COUNTERS; k++) begin
        if (write_now && kind == KIND_COUNTER && index == k) begin
          model_count[k] <= 32'(counter_event(k));
        end else begin
          model_count[k] <= model_count[k] + 32'(counter_event(k));
        end
      end
      for (int unsigned s = 0; s < SOURCES; s++) begin
        if (write_now && kind == KIND_STALL && index == s) model_stall[s] <= 32'(admit_stall[s]);
        else model_stall[s] <= model_stall[s] + 32'(admit_stall[s]);
      end
    end
  end

  // model value of a register now, which is what a setup phase now reads
  function automatic logic [31:0] model_word(int unsigned addr);
    reg_desc_t desc = regs[addr];
    case (desc.kind)
      KIND_STATUS: return status_word();
      KIND_W1C: return 32'(model_irq);
      KIND_LOG_INFO: begin
        return {log_count[desc.index], 4'h0, log_slot[desc.index], 4'h0, log_cause[desc.index]};
      end
      KIND_LOG_DATA: return log_data[desc.index][32*desc.word+:32];
      KIND_COUNTER: return model_count[desc.index];
      KIND_STALL: return model_stall[desc.index];
      default: return expected[addr];
    endcase
  endfunction

  // apb manager, driven and sampled on the falling edge
  task automatic apb_transfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strobe, output logic [31:0] rdata,
                              output logic error, output logic [31:0] at_setup);
    int unsigned waits = 0;
    int unsigned word = int'(addr) & ~3;
    transfer_aborted = 1'b0;
    psel             = 1'b1;
    penable          = 1'b0;
    pwrite           = write;
    paddr            = addr;
    pwdata           = data;
    pstrb            = write ? strobe : 4'h0;
    pprot            = 3'($urandom);
    at_setup         = regs.exists(word) ? model_word(word) : 32'h0;
    @(negedge clk);
    penable = 1'b1;
    while (!pready && rst_n) begin
      waits++;
      @(negedge clk);
    end
    // a reset ends the transfer where it stands
    if (!rst_n) begin
      psel             = 1'b0;
      penable          = 1'b0;
      transfer_aborted = 1'b1;
      return;
    end
    if (waits != 0) fail($sformatf("%0d wait states at 0x%03x", waits, addr));
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic do_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe = 4'hF);
    logic [31:0] rdata;
    logic error;
    logic [31:0] at_setup;
    int unsigned word = int'(addr) & ~3;
    bit refused = grant_locked(word);
    apb_transfer(1'b1, addr, data, strobe, rdata, error, at_setup);
    if (transfer_aborted) return;
    checks++;
    if (!regs.exists(word)) begin
      if (!error) fail($sformatf("write to unmapped 0x%03x without PSLVERR", addr));
      return;
    end
    if (refused) begin
      if (!error) fail($sformatf("write to %s with LINK_EN set without PSLVERR", regs[word].name));
      return;
    end
    if (error) fail($sformatf("write to %s answered PSLVERR", regs[word].name));
    if (regs[word].kind == KIND_RW) begin
      expected[word] = (expected[word] & ~(byte_mask(strobe) & regs[word].writable)) |
          (data & byte_mask(strobe) & regs[word].writable);
      if (grant_pool(word) != 0) expected[word] = grant_stored(word, expected[word]);
    end
  endtask

  task automatic do_read(logic [11:0] addr, output logic [31:0] rdata);
    logic error;
    logic [31:0] want;
    int unsigned word = int'(addr) & ~3;
    apb_transfer(1'b0, addr, 32'h0, 4'h0, rdata, error, want);
    if (transfer_aborted) return;
    checks++;
    if (!regs.exists(word)) begin
      if (!error) fail($sformatf("read of unmapped 0x%03x without PSLVERR", addr));
      if (rdata !== 32'h0) fail($sformatf("read of unmapped 0x%03x returned 0x%08x", addr, rdata));
      return;
    end
    if (error) fail($sformatf("read of %s answered PSLVERR", regs[word].name));
    if (rdata !== want) begin
      fail($sformatf("%s read 0x%08x, expected 0x%08x", regs[word].name, rdata, want));
    end
  endtask

  task automatic check_read(logic [11:0] addr);
    logic [31:0] rdata;
    do_read(addr, rdata);
  endtask

  // outputs against the register model
  task automatic check_outputs();
    logic [35:0] base;
    logic [35:0] mask;
    checks++;
    if (cfg.link_enable !== expected['h004][0]) fail("cfg.link_enable");
    if (cfg.node_id !== expected['h004][13:8]) fail("cfg.node_id");
    if (cfg.grant[0] !== expected['h010][11:0]) fail("cfg.grant request header");
    if (cfg.grant[1] !== expected['h014][11:0]) fail("cfg.grant request data");
    if (cfg.grant[2] !== expected['h018][11:0]) fail("cfg.grant response header");
    if (cfg.grant[3] !== expected['h01C][11:0]) fail("cfg.grant response data");
    if (cfg.tag_timeout !== expected['h020][15:0]) fail("cfg.tag_timeout");
    if (cfg.replay_timeout !== expected['h024][15:0]) fail("cfg.replay_timeout");
    if (cfg.replay_limit !== expected['h028][7:0]) fail("cfg.replay_limit");
    if (cfg.ack_delay !== expected['h02C][7:0]) fail("cfg.ack_delay");
    if (cfg.ctrl_interval !== expected['h030][7:0]) fail("cfg.ctrl_interval");
    if (cfg.rsp_grant_limit !== expected['h034][7:0]) fail("cfg.rsp_grant_limit");
    if (cfg.atomic_retry_limit !== expected['h038][3:0]) fail("cfg.atomic_retry_limit");
    for (int unsigned s = 0; s < 64; s++) begin
      if (admit_limit[s] !== expected['h100+4*s][7:0]) fail($sformatf("admit limit %0d", s));
      if (dst_limit[s].req !== expected['h200+4*s][9:0]) fail($sformatf("request limit %0d", s));
      if (dst_limit[s].write !== expected['h200+4*s][23:16]) begin
        fail($sformatf("write limit %0d", s));
      end
      if (hold_limit[s].hdr !== expected['h300+4*s][9:0]) fail($sformatf("hold limit %0d", s));
      if (hold_limit[s].granule !== expected['h300+4*s][23:16]) begin
        fail($sformatf("granule hold limit %0d", s));
      end
    end
    for (int unsigned i = 0; i < 64; i++) begin
      base = {expected['h404+16*i][3:0], expected['h400+16*i]};
      mask = {expected['h40C+16*i][3:0], expected['h408+16*i]};
      if (windows[i].base !== base) fail($sformatf("window %0d base", i));
      if (windows[i].mask !== mask) fail($sformatf("window %0d mask", i));
      if (windows[i].dst !== expected['h404+16*i][13:8]) fail($sformatf("window %0d dst", i));
      if (windows[i].enable !== expected['h404+16*i][31]) fail($sformatf("window %0d enable", i));
    end
    if (cfg.pm.predict_enable !== expected['h048][0]) fail("cfg.pm.predict_enable");
    if (cfg.pm.idle_enable !== expected['h048][1]) fail("cfg.pm.idle_enable");
    if (cfg.pm.force_enable !== expected['h048][4]) fail("cfg.pm.force_enable");
    if (cfg.pm.force_width !== expected['h048][6:5]) fail("cfg.pm.force_width");
    if (cfg.pm.window !== expected['h04C][15:0]) fail("cfg.pm.window");
    if (cfg.pm.lower !== expected['h050][15:0]) fail("cfg.pm.lower");
    if (cfg.pm.upper !== expected['h050][31:16]) fail("cfg.pm.upper");
    if (cfg.pm.backlog !== expected['h054][7:0]) fail("cfg.pm.backlog");
    if (cfg.pm.dwell !== expected['h058][15:0]) fail("cfg.pm.dwell");
    if (cfg.pm.idle_windows !== expected['h05C][7:0]) fail("cfg.pm.idle_windows");
    if (irq !== |(model_irq & expected[IRQ_ENABLE_ADDR][IRQ_BITS-1:0])) fail("o_irq");
  endtask

  task automatic check_all_registers();
    foreach (regs[addr]) check_read(12'(addr));
    check_outputs();
  endtask

  task automatic check_kind(reg_kind_e kind);
    foreach (regs[addr]) if (regs[addr].kind == kind) check_read(12'(addr));
  endtask

  task automatic quiet_inputs();
    events      = '0;
    err_in      = '0;
    err_second  = '0;
    admit_stall = '0;
  endtask

  task automatic apply_reset(int unsigned cycles);
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    quiet_inputs();
    repeat (cycles) @(negedge clk);
    reset_model();
    rst_n = 1'b1;
  endtask

  task automatic pulse_event(csr_event_t pulse);
    events = pulse;
    @(negedge clk);
    events = '0;
  endtask

  // one event per interrupt bit
  function automatic csr_event_t event_bit(int unsigned index);
    csr_event_t pulse = '0;
    case (index)
      0: pulse.crc_error = 1'b1;
      1: pulse.link_down = 1'b1;
      2: pulse.peer_reset = 1'b1;
      3: pulse.tag_timeout = 1'b1;
      4: pulse.late_response = 1'b1;
      5: pulse.malformed = 1'b1;
      6: pulse.hold_excess = 1'b1;
      7: pulse.nak_tx = 1'b1;
      8: pulse.replay_limit = 1'b1;
      9: pulse.decerr_tx = 1'b1;
      10: pulse.slverr_tx = 1'b1;
      11: pulse.credit_overflow = 1'b1;
      12: pulse.axi_protocol = 1'b1;
      default: pulse.rsp_dropped = 1'b1;
    endcase
    return pulse;
  endfunction

  function automatic err_report_t random_report();
    err_report_t report;
    report.valid = 1'b1;
    report.cause = 4'($urandom);
    report.slot  = 4'($urandom);
    report.data  = {$urandom, $urandom, $urandom, $urandom};
    return report;
  endfunction

  task automatic pulse_error(int unsigned class_index, err_report_t report);
    err_in[class_index] = report;
    @(negedge clk);
    err_in[class_index] = '0;
  endtask

  task automatic check_log(int unsigned class_index);
    for (int unsigned w = 0; w < 5; w++) check_read(12'(log_addr(class_index, w)));
  endtask

  task automatic check_logs();
    for (int unsigned c = 0; c < CLASSES; c++) check_log(c);
  endtask

  // tests
  task automatic test_reset_values();
    check_all_registers();
  endtask

  task automatic test_access();
    logic [31:0] value;
    foreach (regs[addr]) begin
      if (regs[addr].kind != KIND_RW) continue;
      do_write(12'(addr), 32'hFFFF_FFFF);
      check_read(12'(addr));
      do_write(12'(addr), 32'h0);
      check_read(12'(addr));
      value = $urandom;
      do_write(12'(addr), value);
      check_read(12'(addr));
    end
    // read-only registers ignore writes
    do_write(12'h000, 32'hDEAD_BEEF);
    do_write(12'(STATUS_ADDR), 32'hFFFF_FFFF);
    check_all_registers();
  endtask

  task automatic test_unmapped();
    logic [31:0] rdata;
    for (int unsigned addr = 0; addr < ADDR_SPACE; addr += 4) begin
      if (regs.exists(addr)) continue;
      do_write(12'(addr), $urandom, 4'hF);
      do_read(12'(addr), rdata);
    end
    // unused byte offsets within a mapped word select that word
    do_read(12'h005, rdata);
    do_read(12'hA07, rdata);
    check_all_registers();
  endtask

  task automatic test_strobes();
    int unsigned addresses[$];
    foreach (regs[addr]) if (regs[addr].kind == KIND_RW) addresses.push_back(addr);
    repeat (2000) begin
      int unsigned addr = addresses[$urandom_range(addresses.size()-1)];
      do_write(12'(addr), $urandom, 4'($urandom));
      check_read(12'(addr));
    end
    check_all_registers();
  endtask

  task automatic test_irq();
    logic [31:0] rdata;
    csr_event_t counting;
    // status sets without an enable, and the line stays low
    for (int unsigned bit_index = 0; bit_index < IRQ_BITS; bit_index++) begin
      pulse_event(event_bit(bit_index));
      check_read(12'(IRQ_STATUS_ADDR));
      if (model_irq != IRQ_BITS'((1 << (bit_index + 1)) - 1)) fail("event did not set its bit");
      if (irq !== 1'b0) fail("irq raised while disabled");
    end
    // events that only count leave the status alone
    do_write(12'(IRQ_STATUS_ADDR), IRQ_ALL);
    counting                 = '0;
    counting.flit_tx_payload = 1'b1;
    counting.flit_tx_control = 1'b1;
    counting.flit_tx_init    = 1'b1;
    counting.flit_rx_payload = 1'b1;
    counting.flit_rx_control = 1'b1;
    counting.flit_rx_init    = 1'b1;
    counting.replay          = 1'b1;
    counting.nak_rx          = 1'b1;
    counting.width_change    = 1'b1;
    pulse_event(counting);
    do_read(12'(IRQ_STATUS_ADDR), rdata);
    if (rdata !== 32'h0) fail("counter events set interrupt status");
    // enable one bit at a time
    for (int unsigned bit_index = 0; bit_index < IRQ_BITS; bit_index++) begin
      do_write(12'(IRQ_ENABLE_ADDR), 32'(1 << bit_index));
      pulse_event(event_bit((bit_index + 1) % IRQ_BITS));
      @(negedge clk);
      if (irq !== 1'b0) fail($sformatf("irq from a disabled bit %0d", (bit_index + 1) % IRQ_BITS));
      pulse_event(event_bit(bit_index));
      @(negedge clk);
      if (irq !== 1'b1) fail($sformatf("irq missing for bit %0d", bit_index));
      check_outputs();
      // writing zero clears nothing, a one clears its bit only
      do_write(12'(IRQ_STATUS_ADDR), 32'h0);
      if (irq !== 1'b1) fail("write of zero cleared the status");
      do_write(12'(IRQ_STATUS_ADDR), 32'(1 << bit_index), 4'(1 << (bit_index / 8)));
      @(negedge clk);
      if (irq !== 1'b0) fail($sformatf("irq stuck after clearing bit %0d", bit_index));
      check_read(12'(IRQ_STATUS_ADDR));
      // a one in a byte whose strobe is low clears nothing
      do_write(12'(IRQ_STATUS_ADDR), IRQ_ALL, (bit_index < 8) ? 4'h2 : 4'h1);
      check_read(12'(IRQ_STATUS_ADDR));
      do_write(12'(IRQ_STATUS_ADDR), IRQ_ALL);
      check_read(12'(IRQ_STATUS_ADDR));
    end
    // an event in the cycle of its clear survives
    do_write(12'(IRQ_ENABLE_ADDR), IRQ_ALL);
    for (int unsigned bit_index = 0; bit_index < IRQ_BITS; bit_index++) begin
      pulse_event(event_bit(bit_index));
      fork
        do_write(12'(IRQ_STATUS_ADDR), IRQ_ALL);
        begin
          @(negedge clk);
          pulse_event(event_bit(bit_index));
        end
      join
      @(negedge clk);
      if (model_irq !== IRQ_BITS'(1 << bit_index)) fail("model lost the racing event");
      check_read(12'(IRQ_STATUS_ADDR));
      if (irq !== 1'b1) fail($sformatf("event %0d racing its clear was lost", bit_index));
      check_outputs();
      do_write(12'(IRQ_STATUS_ADDR), IRQ_ALL);
    end
  endtask

  task automatic test_status();
    for (int unsigned value = 0; value < 16; value++) begin
      link_up  = value[0];
      width    = width_e'(value[2:1]);
      lanes_up = value[3];
      check_read(12'(STATUS_ADDR));
    end
  endtask

  // an access in the first cycle after reset, to each kind of register
  task automatic test_first_access();
    for (int unsigned round = 0; round < 8; round++) begin
      do_write(12'h004, 32'h0000_2A01);
      do_write(12'h400, 32'h1234_5678);
      do_write(12'(IRQ_ENABLE_ADDR), IRQ_ALL);
      pulse_event(event_bit(round));
      pulse_error(round, random_report());
      link_up = 1'b1;
      width   = WIDTH_X4;
      idle(3);
      apply_reset(1 + round % 4);
      // setup phase in the first cycle after reset
      case (round)
        0: check_read(12'h004);
        1: do_write(12'h024, 32'h0000_0ABC);
        2: check_read(12'(log_addr(2, 0)));
        3: do_write(12'(log_addr(3, 0)), 32'h0);
        4: check_read(12'(COUNTER_BASE + 4 * CNT_CYCLES_X4));
        5: do_write(12'(COUNTER_BASE + 4 * CNT_CYCLES_X4), 32'h0);
        6: check_read(12'(IRQ_STATUS_ADDR));
        default: check_read(12'h7F0);
      endcase
      link_up = 1'b0;
      check_all_registers();
    end
  endtask

  // first report kept, later ones counted, cleared by a write, a report racing the clear kept
  task automatic test_err_log();
    err_report_t first;
    err_report_t racing;
    err_report_t report;
    check_logs();
    for (int unsigned c = 0; c < CLASSES; c++) begin
      // a cause of zero is a report like any other
      first       = random_report();
      first.cause = (c % 2 == 0) ? 4'd0 : first.cause;
      pulse_error(c, first);
      if (log_count[c] !== 16'd1 || log_data[c] !== first.data) fail("model missed the report");
      check_logs();
      repeat (5) pulse_error(c, random_report());
      check_log(c);
      if (log_count[c] !== 16'd6 || log_cause[c] !== first.cause) fail("model count");
      // data words are read-only
      for (int unsigned w = 1; w < 5; w++) do_write(12'(log_addr(c, w)), $urandom);
      check_logs();
      // any write empties the log, whatever its data and strobes
      do_write(12'(log_addr(c, 0)), $urandom, 4'($urandom));
      check_logs();
      if (log_count[c] !== 16'd0) fail("model did not clear");
      pulse_error(c, random_report());
      racing = random_report();
      fork
        do_write(12'(log_addr(c, 0)), 32'hFFFF_FFFF, 4'h1);
        begin
          @(negedge clk);
          pulse_error(c, racing);
        end
      join
      if (log_data[c] !== racing.data || log_count[c] !== 16'd1) begin
        fail("model lost the racing report");
      end
      check_logs();
      // a report in the cycle after the clear is the first one
      pulse_error(c, random_report());
      fork
        do_write(12'(log_addr(c, 0)), 32'h0);
        begin
          idle(2);
          pulse_error(c, random_report());
        end
      join
      check_log(c);
      if (log_count[c] !== 16'd1) fail("model count after clear");
    end
    // two reports of one class in one cycle: the first is kept and both are counted
    for (int unsigned c = 0; c < CLASSES; c++) begin
      do_write(12'(log_addr(c, 0)), 32'h0);
      first = random_report();
      err_in[c] = first;
      err_second[c] = 1'b1;
      @(negedge clk);
      err_in[c] = '0;
      err_second[c] = 1'b0;
      if (log_count[c] !== 16'd2 || log_data[c] !== first.data) fail("model missed the pair");
      check_log(c);
      pulse_error(c, random_report());
      check_log(c);
      if (log_count[c] !== 16'd3) fail("model count after the pair");
    end
    // every class at once
    repeat (200) begin
      for (int unsigned c = 0; c < CLASSES; c++) begin
        err_in[c] = ($urandom_range(2) == 0) ? random_report() : '0;
        err_second[c] = err_in[c].valid && ($urandom_range(1) == 0);
      end
      @(negedge clk);
    end
    err_in = '0;
    check_logs();
    // the counts saturate
    for (int unsigned c = 0; c < CLASSES; c++) err_in[c] = random_report();
    repeat (70000) @(negedge clk);
    err_in = '0;
    check_logs();
    for (int unsigned c = 0; c < CLASSES; c++) begin
      if (log_count[c] !== 16'hFFFF) fail("model count did not saturate");
    end
    pulse_error(4, random_report());
    check_log(4);
    do_write(12'(log_addr(4, 0)), 32'h0);
    check_logs();
    check_all_registers();
    apply_reset(2);
    check_logs();
  endtask

  // each event counts in its own counter and in no other
  task automatic test_counters();
    csr_event_t pulse;
    for (int unsigned field = 0; field < $bits(csr_event_t); field++) begin
      pulse = csr_event_t'(1 << field);
      repeat (field % 3 + 1) pulse_event(pulse);
      check_kind(KIND_COUNTER);
      check_read(12'(IRQ_STATUS_ADDR));
    end
    // every event in every cycle
    events = '1;
    idle(37);
    events = '0;
    check_kind(KIND_COUNTER);
    // a write clears its own counter only, whatever its data and strobes
    for (int unsigned k = 0; k < COUNTERS; k++) begin
      do_write(12'(COUNTER_BASE + 4 * k), $urandom, 4'(k));
      check_kind(KIND_COUNTER);
    end
    // an event in the cycle of the clear is counted in the new run
    events = '1;
    idle(5);
    events = '0;
    for (int unsigned k = 0; k < COUNTERS; k++) begin
      fork
        do_write(12'(COUNTER_BASE + 4 * k), 32'h0);
        begin
          @(negedge clk);
          events = '1;
          @(negedge clk);
          events = '0;
        end
      join
      if (k != CNT_CYCLES_X2 && k != CNT_CYCLES_X1 && k != CNT_CYCLES_IDLE &&
          k != CNT_CYCLES_X4 && model_count[k] !== 32'd1) begin
        fail($sformatf("model count of %s after a racing clear", counter_name(k)));
      end
      check_kind(KIND_COUNTER);
    end
    // random events while counters are read and cleared
    fork
      repeat (1500) begin
        int unsigned k = $urandom_range(COUNTERS - 1);
        if ($urandom_range(3) == 0) do_write(12'(COUNTER_BASE + 4 * k), $urandom);
        else check_read(12'(COUNTER_BASE + 4 * k));
      end
      repeat (4000) begin
        events = ($urandom_range(1) == 0) ? csr_event_t'($urandom) : '0;
        @(negedge clk);
      end
    join
    events = '0;
    check_all_registers();
  endtask

  // The counters are preset through the hierarchy, because 2^32 events do not fit a simulation.
  task automatic test_counter_wrap();
    logic [COUNTERS-1:0][31:0] count_preset;
    logic [SOURCES-1:0][31:0] stall_preset;
    for (int unsigned k = 0; k < COUNTERS; k++) count_preset[k] = 32'hFFFF_FFF0 + 32'(k % 8);
    for (int unsigned s = 0; s < SOURCES; s++) stall_preset[s] = 32'hFFFF_FFF8 - 32'(s % 16);
    force u_dut.u_count.count_r = count_preset;
    force u_dut.u_stall.count_r = stall_preset;
    @(negedge clk);
    release u_dut.u_count.count_r;
    release u_dut.u_stall.count_r;
    for (int unsigned k = 0; k < COUNTERS; k++) model_count[k] = count_preset[k];
    for (int unsigned s = 0; s < SOURCES; s++) model_stall[s] = stall_preset[s];
    check_kind(KIND_COUNTER);
    check_kind(KIND_STALL);
    link_up     = 1'b1;
    width       = WIDTH_X2;
    events      = '1;
    admit_stall = '1;
    idle(20);
    events      = '0;
    admit_stall = '0;
    link_up     = 1'b0;
    check_kind(KIND_COUNTER);
    check_kind(KIND_STALL);
    for (int unsigned k = 0; k < COUNTERS; k++) begin
      if (k != CNT_CYCLES_X4 && k != CNT_CYCLES_X1 && k != CNT_CYCLES_IDLE &&
          model_count[k] >= 32'h8000_0000) begin
        fail($sformatf("model count of %s did not wrap", counter_name(k)));
      end
    end
    check_all_registers();
  endtask

  // grants refuse writes while LINK_EN is set and stay readable, other registers do not
  task automatic test_grant_lock();
    logic [31:0] held[4];
    logic [31:0] rdata;
    for (int unsigned g = 0; g < 4; g++) do_write(12'('h010 + 4 * g), $urandom);
    check_all_registers();
    do_write(12'h004, 32'h0000_1501);
    for (int unsigned round = 0; round < 40; round++) begin
      for (int unsigned g = 0; g < 4; g++) held[g] = expected['h010+4*g];
      for (int unsigned g = 0; g < 4; g++) begin
        do_write(12'('h010 + 4 * g + round % 4), $urandom, 4'($urandom));
        do_read(12'('h010 + 4 * g), rdata);
        if (rdata !== held[g]) fail($sformatf("grant %0d changed while LINK_EN was set", g));
      end
      check_outputs();
      // neighbours of the grants are still written
      do_write(12'h020, $urandom);
      do_write(12'h004, ($urandom & 32'h0000_3F00) | 32'h0000_0001);
      check_all_registers();
    end
    // a grant write right after LINK_EN clears takes effect, one right after it sets does not
    repeat (20) begin
      do_write(12'h004, 32'h0000_0000);
      do_write(12'h018, $urandom);
      do_write(12'h004, 32'h0000_0001);
      do_write(12'h01C, $urandom);
      check_read(12'h018);
      check_read(12'h01C);
      check_outputs();
    end
    // a CTRL write without byte 0 leaves the grants locked
    do_write(12'h004, 32'h0000_0000, 4'hE);
    do_write(12'h010, 32'h0000_0ABC);
    do_write(12'h004, 32'h0000_0000);
    do_write(12'h010, 32'h0000_01AB);
    if (expected['h010] !== 32'h0000_01AB) fail("model missed the unlocked grant write");
    check_all_registers();
  endtask

  // a grant write is held to its pool and to at least 1, and the grant in effect is read back
  task automatic test_grant_bounds();
    logic [31:0] values[$];
    logic [31:0] rdata;
    do_write(12'h004, 32'h0000_0000);
    for (int unsigned g = 0; g < 4; g++) begin
      int unsigned word;
      int unsigned pool;
      word   = 'h010 + 4 * g;
      pool   = grant_pool(word);
      values = '{1000, 200, pool + 1, 2 * pool, 32'hFFF, 32'hFFFF_FFFF, 0, 1, 2, pool - 1, pool};
      foreach (values[i]) begin
        logic [31:0] want;
        want = (values[i][11:0] > pool) ? pool : (values[i][11:0] == 0) ? 1 : values[i][11:0];
        do_write(12'(word), values[i]);
        do_read(12'(word), rdata);
        if (rdata !== want) begin
          fail($sformatf("grant 0x%03x written 0x%08x read 0x%08x, expected 0x%08x", word,
                         values[i], rdata, want));
        end
        check_outputs();
      end
      // a byte write merges with the grant in effect and is held again
      do_write(12'(word), 32'h0000_0005);
      do_write(12'(word), 32'h0000_0F00, 4'b0010);
      do_read(12'(word), rdata);
      if (rdata !== pool) begin
        fail($sformatf("grant 0x%03x after a high byte write read 0x%08x", word, rdata));
      end
      do_write(12'(word), 32'h0000_0000, 4'b0011);
      do_read(12'(word), rdata);
      if (rdata !== 1) fail($sformatf("grant 0x%03x after a zero write read 0x%08x", word, rdata));
      check_outputs();
    end
    // random writes and strobes, each checked through the model
    repeat (400) begin
      int unsigned word;
      word = 'h010 + 4 * $urandom_range(3);
      do_write(12'(word), $urandom_range(1) ? $urandom : $urandom_range(600), 4'($urandom));
      check_read(12'(word));
      check_outputs();
    end
  endtask

  // width cycle counters follow STATUS.WIDTH while the link is up
  task automatic test_width_cycles();
    repeat (400) begin
      link_up  = ($urandom_range(4) != 0);
      width    = width_e'($urandom);
      lanes_up = 1'($urandom);
      if ($urandom_range(3) == 0) check_read(12'(COUNTER_BASE + 4 * $urandom_range(13, 16)));
      else idle($urandom_range(20, 1));
      if ($urandom_range(20) == 0) do_write(12'(COUNTER_BASE + 4 * $urandom_range(13, 16)), 32'h0);
    end
    link_up = 1'b0;
    check_kind(KIND_COUNTER);
    check_read(12'(STATUS_ADDR));
  endtask

  // admission stall cycles per source
  task automatic test_admit_stall();
    for (int unsigned s = 0; s < SOURCES; s++) begin
      admit_stall[s] = 1'b1;
      idle(s % 5 + 1);
      admit_stall[s] = 1'b0;
    end
    check_kind(KIND_STALL);
    fork
      repeat (1200) begin
        int unsigned s = $urandom_range(SOURCES - 1);
        if ($urandom_range(4) == 0) do_write(12'(STALL_BASE + 4 * s), $urandom, 4'($urandom));
        else check_read(12'(STALL_BASE + 4 * s));
      end
      repeat (3000) begin
        admit_stall = {$urandom, $urandom} & {$urandom, $urandom};
        @(negedge clk);
      end
    join
    admit_stall = '0;
    check_kind(KIND_STALL);
    check_all_registers();
  endtask

  task automatic random_traffic(int unsigned transfers);
    int unsigned addresses[$];
    foreach (regs[addr]) addresses.push_back(addr);
    repeat (transfers) begin
      int unsigned addr;
      logic [31:0] rdata;
      if (stop_traffic) break;
      if ($urandom_range(9) == 0) addr = $urandom_range(ADDR_SPACE - 1) & ~3;
      else addr = addresses[$urandom_range(addresses.size()-1)];
      if ($urandom_range(3) == 0) begin
        link_up  = 1'($urandom);
        width    = width_e'($urandom);
        lanes_up = 1'($urandom);
      end
      if ($urandom_range(1)) do_write(12'(addr), $urandom, 4'($urandom));
      else do_read(12'(addr), rdata);
      if ($urandom_range(3) == 0) idle($urandom_range(3));
    end
  endtask

  task automatic random_inputs(int unsigned cycles);
    repeat (cycles) begin
      if (stop_traffic) break;
      events = ($urandom_range(15) == 0) ? csr_event_t'($urandom) : '0;
      for (int unsigned c = 0; c < CLASSES; c++) begin
        err_in[c] = ($urandom_range(63) == 0) ? random_report() : '0;
        err_second[c] = err_in[c].valid && ($urandom_range(3) == 0);
      end
      admit_stall = ($urandom_range(7) == 0) ? {$urandom, $urandom} : '0;
      @(negedge clk);
    end
    quiet_inputs();
  endtask

  task automatic test_random();
    fork
      random_traffic(8000);
      random_inputs(6000);
    join
    quiet_inputs();
    @(negedge clk);
    check_all_registers();
  endtask

  // reset lands in the middle of traffic, then the first access follows at once
  task automatic test_reset_traffic();
    for (int unsigned round = 0; round < 8; round++) begin
      stop_traffic = 1'b0;
      fork
        random_traffic(100_000);
        random_inputs(100_000);
        begin
          idle($urandom_range(400, 20));
          rst_n        = 1'b0;
          stop_traffic = 1'b1;
        end
      join
      psel    = 1'b0;
      penable = 1'b0;
      quiet_inputs();
      repeat ($urandom_range(3, 1)) @(negedge clk);
      reset_model();
      rst_n = 1'b1;
      random_traffic(20);
      check_all_registers();
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset_values";
    build_table();
    reset_model();
    apply_reset(3);
    case (test_name)
      "reset_values": test_reset_values();
      "access": test_access();
      "unmapped": test_unmapped();
      "strobes": test_strobes();
      "irq": test_irq();
      "status": test_status();
      "first_access": test_first_access();
      "random": test_random();
      "reset_traffic": test_reset_traffic();
      "err_log": test_err_log();
      "counters": test_counters();
      "counter_wrap": test_counter_wrap();
      "width_cycles": test_width_cycles();
      "admit_stall": test_admit_stall();
      "grant_lock": test_grant_lock();
      "grant_bounds": test_grant_bounds();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    idle(4);
    if (checks == 0) $fatal(1, "%s checked nothing", test_name);
    if (errors != 0) $fatal(1, "%s: %0d errors", test_name, errors);
    $display("%0d checks, %0d cycles", checks, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
